import hashlib
import os
import random

import cocotb
from cocotb.triggers import ClockCycles, Event, ReadOnly, RisingEdge, Timer

from bench_clock import start_clock_in_reset

BEAT_BYTES = 64
BURST_BEATS = 16
BOUNDARY = BURST_BEATS * BEAT_BYTES
FLIGHT = 16
IDS = 4
JI_W = 309
JI_W_ADDR = 45
JI_W_LEN = 85
OKAY = 0
EXOKAY = 1
SLVERR = 2
DECERR = 3
SEED = int(os.environ.get("RANDOM_SEED", "1"))
CLOCK_PS = 2000


# DRIVE POINT
# Inputs change at a random time after each rising edge, in the high phase or
# the low phase, as flop outputs and the logic after them would. The clock gate
# model is a latch, so a change on an edge would hide a race that silicon has.
def drive_delay(rng):
    """Picoseconds from the rising edge to the drive point, never on an edge."""
    delay = rng.randrange(1, CLOCK_PS - 1)
    return delay + 1 if delay >= CLOCK_PS // 2 else delay


async def sample_point(dut):
    """The next rising edge, once it has settled and before any input changes."""
    await RisingEdge(dut.clk)
    await ReadOnly()


def beat_data(addr):
    digest = hashlib.blake2b(addr.to_bytes(8, "little"), digest_size=64).digest()
    return int.from_bytes(digest, "little")


class Burst:
    def __init__(self, number, arid, addr, length, ready_at):
        self.number = number
        self.arid = arid
        self.addr = addr
        self.length = length
        self.ready_at = ready_at
        self.next = 0


class Env:
    """AXI read memory, command driver and beat checker, stepped once per cycle."""

    def __init__(self, dut, seed, latency=180, withhold=0.0, ar_stall=0.0,
                 drain_stall=0.0, order="interleave", spread=0):
        self.dut = dut
        self.rng = random.Random(seed)
        # A separate generator keeps the stimulus of a seed the same at any drive point
        self.drive_rng = random.Random(cocotb.RANDOM_SEED)
        self.driven = Event()
        self.latency = latency
        self.spread = spread
        self.withhold = withhold
        self.ar_stall = ar_stall
        self.drain_stall = drain_stall
        self.order = order
        self.errors = []
        self.rresp = {}
        self.cycle = 0
        self.in_reset = True
        self.flush_req = 0
        self.flush_pulse = False
        self.job_info = 0
        self.clear_traffic()
        self.r_cycles = []
        self.starved = []
        self.ar_log = []

    # STATE SHARED WITH RESET AND FLUSH
    def clear_traffic(self):
        self.queues = {i: [] for i in range(IDS)}
        self.current = None
        self.last_parity = 0
        self.outstanding = 0
        self.ar_count = 0
        self.commands = []
        self.expected = []
        self.prev_arvalid = 0

    def mark(self, addr, rng):
        self.rresp[addr] = rng.choice((SLVERR, SLVERR, DECERR, EXOKAY))

    def clear_fetch_side(self):
        self.commands = []
        self.expected = []
        self.ar_count = 0

    def error(self, text):
        if len(self.errors) < 20:
            self.errors.append(f"cycle {self.cycle}: {text}")

    # JOBS
    def set_job(self, slot, addr, length):
        base = slot * JI_W
        mask = ((1 << 40) - 1) << (base + JI_W_ADDR) | ((1 << 32) - 1) << (base + JI_W_LEN)
        self.job_info &= ~mask
        self.job_info |= addr << (base + JI_W_ADDR) | length << (base + JI_W_LEN)
        self.dut.prs_seq_job_info.value = self.job_info

    def push_job(self, slot, addr, length):
        self.set_job(slot, addr, length)
        self.commands.append((slot, addr, length))

    def slot_busy(self, slot):
        return any(c[0] == slot for c in self.commands) or any(e[3] == slot for e in self.expected)

    # PORT DRIVERS
    def drive_idle_inputs(self):
        d = self.dut
        d.m_axi_w_arready.value = 0
        d.m_axi_w_rvalid.value = 0
        d.m_axi_w_rid.value = 0
        d.m_axi_w_rdata.value = 0
        d.m_axi_w_rresp.value = 0
        d.m_axi_w_rlast.value = 0
        d.prs_seq_wf_valid.value = 0
        d.prs_seq_wf_slot.value = 0
        d.prs_dec_wf_ready.value = 0
        d.prs_seq_flush_req.value = 0
        d.prs_seq_flush.value = 0
        d.prs_seq_job_info.value = self.job_info

    async def reset(self, cycles=4):
        # Called at a drive point. The inputs go idle at once, so a beat driven
        # in the last cycle is not offered twice. The reset ends at the drive
        # point of the last cycle, after the drivers, so the first step comes a
        # cycle later.
        self.in_reset = True
        self.dut.rst_n.value = 0
        self.drive_idle_inputs()
        self.clear_traffic()
        for _ in range(cycles):
            await sample_point(self.dut)
            for name in ("m_axi_w_arvalid", "m_axi_w_rready", "prs_wf_valid", "prs_wf_cmd_ready"):
                if str(getattr(self.dut, name).value) != "0":
                    self.error(f"{name} not low in reset")
        await self.drive_point()
        self.dut.rst_n.value = 1
        self.in_reset = False

    # Outputs are read at the drive point, before any input of the cycle changes.
    async def run(self):
        while True:
            await RisingEdge(self.dut.clk)
            await Timer(drive_delay(self.drive_rng), unit="ps")
            if not self.in_reset:
                self.step()
            self.cycle += 1
            self.driven.set()

    async def drive_point(self):
        """The drive point of the next cycle, just after the drivers of this bench."""
        self.driven.clear()
        await self.driven.wait()

    # ONE CYCLE
    def step(self):
        d = self.dut
        arvalid = int(d.m_axi_w_arvalid.value)
        rready = int(d.m_axi_w_rready.value)
        out_valid = int(d.prs_wf_valid.value)
        cmd_ready = int(d.prs_wf_cmd_ready.value)
        idle = int(d.prs_wf_idle.value)

        if idle and (self.outstanding or arvalid):
            self.error("idle while a burst is outstanding")
        if self.flush_req and arvalid and not self.prev_arvalid:
            self.error("new AR during a flush request")
        self.prev_arvalid = arvalid

        # READ ADDRESS
        arready = int(self.rng.random() >= self.ar_stall)
        d.m_axi_w_arready.value = arready
        if arvalid and arready:
            self.take_ar()

        # READ DATA
        self.drive_r(rready)

        # COMMANDS
        if self.commands and not self.flush_pulse:
            slot, addr, length = self.commands[0]
            d.prs_seq_wf_valid.value = 1
            d.prs_seq_wf_slot.value = slot
            if cmd_ready:
                self.commands.pop(0)
                beats = length // BEAT_BYTES
                for i in range(beats):
                    a = addr + i * BEAT_BYTES
                    # Only the error bit of RRESP reaches the decoder, as SLVERR
                    resp = SLVERR if self.rresp.get(a, OKAY) & 2 else OKAY
                    self.expected.append((beat_data(a), resp, int(i == beats - 1), slot, a))
        else:
            d.prs_seq_wf_valid.value = 0

        # BEAT STREAM
        ready = int(self.rng.random() >= self.drain_stall)
        d.prs_dec_wf_ready.value = ready
        if out_valid and ready and not self.flush_pulse:
            self.check_beat()

        # FLUSH
        d.prs_seq_flush_req.value = self.flush_req
        d.prs_seq_flush.value = int(self.flush_pulse)
        if self.flush_pulse:
            self.flush_pulse = False
            self.clear_fetch_side()

    def take_ar(self):
        d = self.dut
        arid = int(d.m_axi_w_arid.value)
        addr = int(d.m_axi_w_araddr.value)
        arlen = int(d.m_axi_w_arlen.value)
        if int(d.m_axi_w_arsize.value) != 6 or int(d.m_axi_w_arburst.value) != 1:
            self.error("AR size or burst type")
        if addr % BEAT_BYTES:
            self.error(f"AR address {addr:#x} not beat aligned")
        if arlen >= BURST_BEATS:
            self.error(f"AR length {arlen + 1} beats")
        if (addr % BOUNDARY) // BEAT_BYTES + arlen >= BURST_BEATS:
            self.error(f"AR at {addr:#x} of {arlen + 1} beats crosses 1 KiB")
        if arid != self.ar_count % IDS:
            self.error(f"AR ID {arid}, round robin expects {self.ar_count % IDS}")
        self.outstanding += 1
        if self.outstanding > FLIGHT:
            self.error(f"{self.outstanding} bursts outstanding")
        # ID i answers spread * i cycles later than ID 0, so bursts come back out of order
        ready_at = self.cycle + self.latency + self.spread * arid
        burst = Burst(self.ar_count, arid, addr, arlen + 1, ready_at)
        self.queues[arid].append(burst)
        self.ar_log.append((self.cycle, addr, arlen + 1))
        self.ar_count += 1

    def drive_r(self, rready):
        d = self.dut
        heads = [q[0] for q in self.queues.values() if q]
        ready_heads = [b for b in heads if b.ready_at <= self.cycle]
        if not ready_heads and self.r_cycles:
            self.starved.append(self.cycle)
        burst = None
        if ready_heads and self.rng.random() >= self.withhold:
            if self.order == "interleave":
                burst = self.rng.choice(ready_heads)
            elif self.order == "same_bank":
                # Beats for the bank whose skid holds most, so that skid fills and presses
                rob = self.dut.u_rob
                counts = [bin(int(rob.g_bank[bank].skid_held.value)).count("1") for bank in (0, 1)]
                want = int(counts[1] > counts[0]) if any(counts) else self.last_parity
                same = [b for b in ready_heads if (b.next % 2) == want]
                burst = self.rng.choice(same or ready_heads)
            elif self.order == "burst":
                if self.current is not None and self.current in ready_heads:
                    burst = self.current
                else:
                    burst = self.rng.choice(ready_heads)
            else:
                oldest = min(heads, key=lambda b: b.number)
                burst = oldest if oldest in ready_heads else None
        if burst is None:
            d.m_axi_w_rvalid.value = 0
            return
        if not rready:
            self.error("RREADY low with a burst outstanding")
            d.m_axi_w_rvalid.value = 0
            return
        addr = burst.addr + burst.next * BEAT_BYTES
        last = burst.next == burst.length - 1
        d.m_axi_w_rvalid.value = 1
        d.m_axi_w_rid.value = burst.arid
        d.m_axi_w_rdata.value = beat_data(addr)
        d.m_axi_w_rresp.value = self.rresp.get(addr, OKAY)
        d.m_axi_w_rlast.value = int(last)
        self.last_parity = burst.next % 2
        self.r_cycles.append(self.cycle)
        burst.next += 1
        self.current = None if last else burst
        if last:
            self.queues[burst.arid].pop(0)
            self.outstanding -= 1

    def check_beat(self):
        d = self.dut
        if not self.expected:
            self.error("beat with none expected")
            return
        data, resp, last, slot, addr = self.expected.pop(0)
        got = (int(d.prs_wf_data.value), int(d.prs_wf_resp.value),
               int(d.prs_wf_last.value), int(d.prs_wf_slot.value))
        if got[0] != data:
            self.error(f"data of beat {addr:#x} wrong")
        if got[1:] != (resp, last, slot):
            self.error(f"beat {addr:#x}: resp/last/slot {got[1:]}, expected {(resp, last, slot)}")

    def done(self):
        return not self.commands and not self.expected and self.outstanding == 0


async def count_bank_events(dut, counts):
    """Counts bank conflicts won by the drain and by a pressing skid."""
    rob = dut.u_rob
    while True:
        await sample_point(dut)
        if str(dut.rst_n.value) != "1":
            continue
        block = int(rob.prs_wf_bank_block.value)
        if block:
            counts["press"] += 1
        elif int(rob.prs_wf_drain_go.value) and int(rob.prs_wf_w_valid_s2.value):
            if (int(rob.prs_wf_w_entry_s2.value) & 1) == (int(rob.prs_wf_drain_beat.value) & 1):
                counts["deferred"] += 1


async def start(dut, **kwargs):
    env = Env(dut, kwargs.pop("seed", SEED), **kwargs)
    dut._log.info("drive points from seed %d, traffic from RANDOM_SEED=%d", cocotb.RANDOM_SEED, SEED)

    start_clock_in_reset(dut, CLOCK_PS, "ps")
    env.drive_idle_inputs()
    dut.rst_n.value = 0
    cocotb.start_soon(env.run())
    await env.reset()
    return env


async def finish(env, limit=200000):
    for _ in range(limit):
        await env.drive_point()
        if env.done() or len(env.errors) >= 20:
            break
    else:
        env.error("time-out waiting for the beat stream")
    await ClockCycles(env.dut.clk, 8)
    await ReadOnly()
    if not int(env.dut.prs_wf_idle.value):
        env.error("not idle after the last beat")
    assert not env.errors, "\n".join(env.errors)


def random_job(rng, max_beats):
    addr = (rng.randrange(1 << 30) * BOUNDARY + rng.randrange(BURST_BEATS) * BEAT_BYTES)
    return addr, rng.randint(1, max_beats) * BEAT_BYTES


async def run_jobs(env, jobs):
    """Queues jobs on alternating slots, reusing a slot only when its job has drained."""
    for index, (addr, length) in enumerate(jobs):
        slot = index % 2
        while env.slot_busy(slot):
            await env.drive_point()
        env.push_job(slot, addr, length)


@cocotb.test()
async def test_single_job_in_order(dut):
    env = await start(dut, latency=12, order="in_order")
    await run_jobs(env, [(0x1000, 40 * BEAT_BYTES)])
    await finish(env)


@cocotb.test()
async def test_unaligned_start_and_short_jobs(dut):
    env = await start(dut, latency=20, order="interleave", drain_stall=0.3)
    jobs = [(0x3FC0, 1 * BEAT_BYTES), (0x43C0, 3 * BEAT_BYTES), (0x8040, 17 * BEAT_BYTES),
            (0x9000, 2 * BEAT_BYTES), (0xA3C0, 33 * BEAT_BYTES), (0xB000, 1 * BEAT_BYTES)]
    await run_jobs(env, jobs)
    await finish(env)


@cocotb.test()
async def test_back_to_back_jobs(dut):
    env = await start(dut, latency=30, order="in_order")
    env.push_job(0, 0x10000, 3 * BOUNDARY)
    env.push_job(1, 0x20000, 3 * BOUNDARY)
    await finish(env)
    cycles = [entry[0] for entry in env.ar_log]
    gaps = [b - a for a, b in zip(cycles, cycles[1:])]
    assert len(cycles) == 6 and gaps == [1] * 5, f"AR cycles {cycles}"


@cocotb.test()
async def test_random_interleave_stalls_errors(dut):
    rng = random.Random(SEED + 11)
    env = await start(dut, latency=180, order="interleave", withhold=0.2,
                      ar_stall=0.3, drain_stall=0.3)
    jobs = [random_job(rng, 200) for _ in range(10)]
    for addr, length in jobs:
        for _ in range(3):
            env.mark(addr + rng.randrange(length // BEAT_BYTES) * BEAT_BYTES, rng)
    counts = {"press": 0, "deferred": 0}
    cocotb.start_soon(count_bank_events(dut, counts))
    await run_jobs(env, jobs)
    await finish(env)
    dut._log.info(f"bank conflicts: {counts['deferred']} beats deferred to the skid, "
                  f"{counts['press']} drain reads held by a pressing skid")
    assert counts["deferred"] > 0, f"no beat deferred to a skid {counts}"


@cocotb.test()
async def test_skid_press(dut):
    rng = random.Random(SEED + 17)
    env = await start(dut, latency=60, order="same_bank", spread=8)
    jobs = [random_job(rng, 300) for _ in range(16)]
    for addr, length in jobs:
        env.mark(addr + rng.randrange(length // BEAT_BYTES) * BEAT_BYTES, rng)
    counts = {"press": 0, "deferred": 0}
    cocotb.start_soon(count_bank_events(dut, counts))
    await run_jobs(env, jobs)
    await finish(env)
    dut._log.info(f"same-bank runs: {counts['deferred']} beats deferred to the skid, "
                  f"{counts['press']} drain reads held by a pressing skid")
    assert counts["press"] > 0, f"no skid pressed {counts}"


@cocotb.test()
async def test_burst_reorder_drain_blocked(dut):
    rng = random.Random(SEED + 23)
    env = await start(dut, latency=40, order="burst", withhold=0.1, drain_stall=0.8)
    jobs = [random_job(rng, 120) for _ in range(6)]
    await run_jobs(env, jobs)
    await finish(env)


@cocotb.test()
async def test_slverr_with_fifteen_in_flight(dut):
    env = await start(dut, latency=180, order="interleave")
    base = 0x400000
    for beat in range(BURST_BEATS):
        env.rresp[base + 5 * BOUNDARY + beat * BEAT_BYTES] = SLVERR
    env.push_job(0, base, 20 * BOUNDARY)
    peak = 0
    while not env.done():
        await env.drive_point()
        peak = max(peak, env.outstanding)
    assert peak == FLIGHT, f"peak outstanding {peak}"
    await finish(env)


@cocotb.test()
async def test_reset_with_bursts_outstanding(dut):
    rng = random.Random(SEED + 37)
    env = await start(dut, latency=60, order="interleave", withhold=0.2, drain_stall=0.3)
    env.push_job(0, 0x100000, 40 * BOUNDARY)
    env.push_job(1, 0x200000, 10 * BOUNDARY)
    for _ in range(150):
        await env.drive_point()
    assert env.outstanding > 0, "no burst outstanding at reset"
    await env.reset(cycles=3)
    # A command is offered in the first cycle after reset.
    jobs = [random_job(rng, 80) for _ in range(4)]
    await run_jobs(env, jobs)
    await finish(env)


@cocotb.test()
async def test_flush_with_bursts_outstanding(dut):
    rng = random.Random(SEED + 41)
    env = await start(dut, latency=90, order="interleave", withhold=0.2, drain_stall=0.5)
    env.push_job(0, 0x300000, 30 * BOUNDARY)
    for _ in range(120):
        await env.drive_point()
    assert env.outstanding > 0, "no burst outstanding at the flush request"
    # The decoder stops taking beats after an error, so beats are left in the
    # reorder buffer when the flush clears it.
    env.flush_req = 1
    env.drain_stall = 1.0
    waited = 0
    await sample_point(dut)
    while not int(dut.prs_wf_idle.value):
        await sample_point(dut)
        waited += 1
        assert waited < 5000, "idle never rose"
    assert env.outstanding == 0, "idle before every burst returned"
    env.flush_pulse = True
    await env.drive_point()
    env.flush_req = 0
    env.drain_stall = 0.5
    await sample_point(dut)
    if int(dut.prs_wf_valid.value):
        env.error("beat stream valid after the flush")
    await env.drive_point()
    jobs = [random_job(rng, 60) for _ in range(3)]
    await run_jobs(env, jobs)
    await finish(env)


@cocotb.test()
async def test_port_occupancy_latency_180(dut):
    env = await start(dut, latency=180, order="in_order")
    beats = 2048
    env.push_job(0, 0x800000, beats * BEAT_BYTES)
    await finish(env)
    dut._log.info(f"in order, no stalls: {occupancy(env)}")
    assert engine_idle(env) == 0, f"{engine_idle(env)} engine-caused idle cycles"


def engine_idle(env):
    """Cycles between the first and last R beat on which no burst was due."""
    return sum(1 for cycle in env.starved if cycle < env.r_cycles[-1])


def occupancy(env):
    first, last = env.r_cycles[0], env.r_cycles[-1]
    span = last - first + 1
    return (f"R busy {len(env.r_cycles)} of {span} cycles ({100 * len(env.r_cycles) / span:.2f}%), "
            f"{engine_idle(env)} cycles with no burst due")


@cocotb.test()
async def test_port_occupancy_withheld(dut):
    env = await start(dut, latency=180, order="in_order", withhold=0.1)
    env.push_job(0, 0x900000, 2048 * BEAT_BYTES)
    await finish(env)
    dut._log.info(f"in order, RVALID withheld on 10% of cycles: {occupancy(env)}")
    assert engine_idle(env) == 0, f"{engine_idle(env)} engine-caused idle cycles"


@cocotb.test()
async def test_port_occupancy_interleaved(dut):
    env = await start(dut, latency=180, order="interleave", withhold=0.1)
    env.push_job(0, 0xA00000, 2048 * BEAT_BYTES)
    await finish(env)
    dut._log.info(f"interleaved, RVALID withheld on 10% of cycles: {occupancy(env)}")
    assert engine_idle(env) == 0, f"{engine_idle(env)} engine-caused idle cycles"


async def watch_slots(dut, peak):
    rob = dut.u_rob
    while True:
        await sample_point(dut)
        if str(dut.rst_n.value) == "1":
            peak[0] = max(peak[0], bin(int(rob.prs_wf_slot_busy.value)).count("1"))


@cocotb.test()
async def test_port_idle_reordered(dut):
    # The port case of the top-level test: ID i answers 8 * i cycles late,
    # beats of ready IDs interleave at random and RVALID is withheld on 10% of
    # cycles. Beats that wait behind an older burst must not stop the next AR.
    env = await start(dut, latency=180, order="interleave", withhold=0.1, spread=8)
    peak = [0]
    cocotb.start_soon(watch_slots(dut, peak))
    env.push_job(0, 0xB00000, 13108 * BEAT_BYTES)
    await finish(env, limit=400000)
    dut._log.info(f"reordered, ID spread 8, RVALID withheld on 10% of cycles: {occupancy(env)}, "
                  f"peak {peak[0]} slots busy")
    assert engine_idle(env) == 0, f"{engine_idle(env)} engine-caused idle cycles"
    assert peak[0] > FLIGHT, f"no beats waited beyond the bursts in flight (peak {peak[0]} slots)"
