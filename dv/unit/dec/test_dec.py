"""Unit tests of the weight decoder."""

import os
import random
from collections import deque

import cocotb
from cocotb.triggers import ClockCycles, Event, ReadOnly, RisingEdge, Timer

from bench_clock import start_clock_in_reset
import dec_model as dm

BUILD_R = int(os.environ.get("BUILD_R", "1"))
SEED = int(os.environ.get("SEED", "1"))
LANES = int(os.environ.get("LANES", "96"))
SUBS = 96 // LANES  # sub-beats a weight beat takes
META_DEPTH = 2 if SUBS == 1 else 1
CLOCK_PS = 2000


# DRIVE POINT
# Inputs change at a random time after each rising edge, in the high phase or
# the low phase, as flop outputs and the logic after them would. The clock gate
# model is a latch, so a change on an edge would hide a race that silicon has.
def drive_delay(rng):
    """Picoseconds from the rising edge to the drive point, never on an edge."""
    delay = rng.randrange(1, CLOCK_PS - 1)
    return delay + 1 if delay >= CLOCK_PS // 2 else delay


class Harness:
    """Drives tile commands and beats, sinks every output stream, records statuses."""

    def __init__(self, dut, rng, drive_rng, tc_rate=0.9, wf_rate=0.9, ready_rate=0.8):
        self.dut = dut
        self.rng = rng
        self.drive_rng = drive_rng
        self.tc_rate = tc_rate
        self.wf_rate = wf_rate
        self.ready_rate = {"lr": ready_rate, "sc": ready_rate, "of": ready_rate, "rs": ready_rate}
        self.tc_q = deque()
        self.wf_q = deque()
        self.got = {"lr": [], "sc": [], "of": [], "rs": []}
        self.st = []
        self.job_info = [0, 0]
        self.pending = deque()     # jobs waiting for their slot
        self.running = [None, None]
        self.wf_stall = 0          # cycles with a beat offered and not taken, after the first
        self.wf_wait = 0           # the same before the first beat is taken
        self.wf_taken = 0
        self.cycle = 0
        self.halt_drivers = False
        self.flush_cycles = 0      # cycles left with the flush driven high
        self.flushed = Event()

    async def reset(self):
        dut = self.dut
        start_clock_in_reset(dut, CLOCK_PS, "ps")
        dut.rst_n.value = 0
        dut.prs_seq_flush.value = 0
        dut.prs_seq_tc_dec_valid.value = 0
        dut.prs_seq_tc_dec.value = 0
        dut.prs_wf_valid.value = 0
        dut.prs_wf_data.value = 0
        dut.prs_wf_resp.value = 0
        dut.prs_wf_last.value = 0
        dut.prs_wf_slot.value = 0
        dut.prs_lut_lr_ready.value = 0
        dut.prs_dq_sc_ready.value = 0
        dut.prs_cor_of_ready.value = 0
        dut.prs_cor_rs_ready.value = 0
        dut.prs_seq_job_info.value = 0
        await ClockCycles(dut.clk, 4)
        await ReadOnly()
        assert int(dut.prs_dec_wf_ready.value) == 0
        assert int(dut.prs_dec_tc_ready.value) == 0
        await self.later_in_cycle()
        dut.rst_n.value = 1

    async def later_in_cycle(self):
        """Move from the rising edge just passed to a random drive point of the same cycle."""
        await Timer(drive_delay(self.drive_rng), unit="ps")

    async def sample_point(self):
        """The next rising edge, once it has settled and before any input changes."""
        await RisingEdge(self.dut.clk)
        await ReadOnly()

    def add_job(self, job):
        self.pending.append(job)

    def _start_jobs(self):
        while self.pending:
            job = self.pending[0]
            if self.running[job.slot] is not None:
                return
            self.pending.popleft()
            self.running[job.slot] = job
            job.st_seen = 0
            self.job_info[job.slot] = dm.job_info_word(job.w_addr, job.w_len)
            self.dut.prs_seq_job_info.value = self.job_info[0] | (self.job_info[1] << dm.JI_W)
            for t in job.tiles:
                self.tc_q.append(t.tc)
            for data, resp, last in job.stream():
                self.wf_q.append((data, resp, last, job.slot))

    async def run(self):
        dut = self.dut
        rng = self.rng
        self.tc_cur = None
        self.wf_cur = None
        while True:
            await RisingEdge(dut.clk)
            await self.later_in_cycle()
            self.cycle += 1
            if os.environ.get("DEC_TRACE"):
                dut._log.info("c%d tcv%d tcr%d wfv%d wfr%d slot%d cur%d curv%d last%d st%d",
                              self.cycle, int(dut.prs_seq_tc_dec_valid.value),
                              int(dut.prs_dec_tc_ready.value), int(dut.prs_wf_valid.value),
                              int(dut.prs_dec_wf_ready.value), int(dut.prs_wf_slot.value),
                              int(dut.cur_slot.value), int(dut.cur_valid.value),
                              int(dut.prs_wf_last.value), int(dut.prs_dec_st_valid.value))

            # statuses sampled from the last rising edge
            if int(dut.prs_dec_st_valid.value):
                rec = (int(dut.prs_dec_st_slot.value), int(dut.prs_dec_st_code.value),
                       int(dut.prs_dec_st_loc.value))
                self.st.append(rec)
                job = self.running[rec[0]]
                if job is not None:
                    job.st_seen += 1
                    if rec[1] != 0 or job.st_seen == len(job.tiles):
                        self.running[rec[0]] = None
            self._start_jobs()

            # flush pulse
            if self.flush_cycles:
                self.flush_cycles -= 1
                dut.prs_seq_flush.value = 1
            else:
                dut.prs_seq_flush.value = 0
                self.flushed.set()

            tc_cur = self.tc_cur
            wf_cur = self.wf_cur

            # tile commands
            if tc_cur is None and self.tc_q and not self.halt_drivers and rng.random() < self.tc_rate:
                tc_cur = self.tc_q.popleft()
            dut.prs_seq_tc_dec_valid.value = int(tc_cur is not None)
            dut.prs_seq_tc_dec.value = tc_cur if tc_cur is not None else 0

            # beats
            if wf_cur is None and self.wf_q and not self.halt_drivers and rng.random() < self.wf_rate:
                wf_cur = self.wf_q.popleft()
            dut.prs_wf_valid.value = int(wf_cur is not None)
            if wf_cur is not None:
                dut.prs_wf_data.value = wf_cur[0]
                dut.prs_wf_resp.value = wf_cur[1]
                dut.prs_wf_last.value = wf_cur[2]
                dut.prs_wf_slot.value = wf_cur[3]

            # sinks
            sinks = (
                ("lr", dut.prs_dec_lr_valid, dut.prs_lut_lr_ready, dut.prs_dec_lr_data),
                ("sc", dut.prs_dec_sc_valid, dut.prs_dq_sc_ready, dut.prs_dec_sc_data),
                ("of", dut.prs_dec_of_valid, dut.prs_cor_of_ready, dut.prs_dec_of_data),
                ("rs", dut.prs_dec_rs_valid, dut.prs_cor_rs_ready, dut.prs_dec_rs_data),
            )
            takes = []
            for name, valid, ready, data in sinks:
                take = rng.random() < self.ready_rate[name]
                ready.value = int(take)
                takes.append(take)

            # The beat ready may follow the lane-row ready within the cycle,
            # so every handshake is read once the inputs have settled.
            await ReadOnly()
            if tc_cur is not None and int(dut.prs_dec_tc_ready.value):
                tc_cur = None
            if wf_cur is not None:
                if int(dut.prs_dec_wf_ready.value):
                    wf_cur = None
                    self.wf_taken += 1
                elif self.wf_taken:
                    self.wf_stall += 1
                else:
                    self.wf_wait += 1
            for (name, valid, ready, data), take in zip(sinks, takes):
                if take and int(valid.value):
                    self.got[name].append(int(data.value))

            self.tc_cur = tc_cur
            self.wf_cur = wf_cur

    def idle(self):
        return (not self.pending and not self.tc_q and not self.wf_q and self.wf_cur is None
                and self.running == [None, None])

    async def wait_idle(self, limit=100_000, clean=True):
        start = self.cycle
        await self.sample_point()
        quiet = 0
        dut = self.dut
        while quiet < 100:
            await self.sample_point()
            assert self.cycle - start < limit, \
                (f"decoder hung: {len(self.got['lr'])} lane rows, {self.wf_taken} beats taken, "
                 f"{len(self.wf_q)} beats queued")
            if clean:
                assert all(code == 0 for _, code, _ in self.st), f"unexpected error status {self.st[-1]}"
            busy = ((clean and not self.idle()) or int(dut.prs_dec_lr_valid.value) or int(dut.prs_dec_sc_valid.value)
                    or int(dut.prs_dec_of_valid.value) or int(dut.prs_dec_rs_valid.value))
            quiet = 0 if busy else quiet + 1

    async def flush(self):
        # Withdraw what is offered, then pulse the flush for one cycle. A beat
        # stays offered up to the flush, as the fetch holds it.
        self.halt_drivers = True
        self.tc_q.clear()
        self.wf_q.clear()
        self.pending.clear()
        self.running = [None, None]
        self.tc_cur = None
        # The flush is driven by the drivers' own loop, at the same point of
        # the cycle as the beat it withdraws.
        await ClockCycles(self.dut.clk, 2)
        self.wf_cur = None
        self.flushed.clear()
        self.flush_cycles = 1
        await self.flushed.wait()
        self.halt_drivers = False

    def clear_results(self):
        for v in self.got.values():
            v.clear()
        self.st.clear()


def expected_of(jobs):
    exp = {"lr": [], "sc": [], "of": [], "rs": []}
    st = []
    for job in jobs:
        lr, sc, of, rs, s = job.expected()
        exp["lr"] += lr
        exp["sc"] += sc
        exp["of"] += of
        exp["rs"] += rs
        st += s
    return exp, st


def compare(h, jobs, label):
    exp, st = expected_of(jobs)
    for name in ("sc", "of", "rs", "lr"):
        got = h.got[name]
        want = exp[name]
        assert len(got) == len(want), f"{label}: {len(got)} {name} items, expected {len(want)}"
        for i, (a, b) in enumerate(zip(got, want)):
            assert a == b, f"{label}: {name} item {i} differs\n got  {a:x}\n want {b:x}"
    assert h.st == st, f"{label}: statuses {h.st[:8]}... expected {st[:8]}..."


async def start(dut, **kw):
    rng = random.Random(SEED)
    # A separate generator keeps the stimulus of a seed the same at any drive point
    drive_seed = cocotb.RANDOM_SEED
    dut._log.info("drive points from seed %d, stimulus from SEED=%d", drive_seed, SEED)
    h = Harness(dut, rng, random.Random(drive_seed), **kw)
    await h.reset()
    cocotb.start_soon(h.run())
    return h, rng


def random_flags(rng):
    if not BUILD_R:
        return False, False
    return rng.random() < 0.5, rng.random() < 0.5


async def run_jobs(h, jobs, label):
    h.clear_results()
    for job in jobs:
        h.add_job(job)
    await h.wait_idle()
    compare(h, jobs, label)


# SHAPE SWEEP

async def sweep(dut, pack):
    h, rng = await start(dut, tc_rate=0.7, wf_rate=0.8, ready_rate=0.7)
    jobs = []
    slot = 0
    for k in (128, 129, 383, 384, 385, 2000, 2048):
        for n in (1, 2, 3, 4, 255, 256):
            affine, residuals = random_flags(rng)
            smode = rng.randrange(3)
            jobs.append(dm.Job(rng, n, k, pack, smode, affine, residuals, BUILD_R, slot))
            slot ^= 1
    await run_jobs(h, jobs, f"sweep pack {pack}")
    dut._log.info("pack %d: %d jobs, %d lane rows, %d beats", pack, len(jobs), len(h.got["lr"]), h.wf_taken)


@cocotb.test()
async def sweep_two_bit(dut):
    """K and N at their edges in two-bit packing, random backpressure on every stream."""
    await sweep(dut, dm.PACK_2BIT)


@cocotb.test()
async def sweep_five_trit(dut):
    """K and N at their edges in five-trit packing, random backpressure on every stream."""
    await sweep(dut, dm.PACK_5T)


@cocotb.test()
async def sweep_three_of_four(dut):
    """K and N at their edges in three-of-four packing, random backpressure on every stream."""
    await sweep(dut, dm.PACK_3OF4)


@cocotb.test()
async def heavy_backpressure(dut):
    """Every output ready one cycle in four, mixed packings and scale modes."""
    h, rng = await start(dut, tc_rate=0.5, wf_rate=0.5, ready_rate=0.25)
    jobs = []
    for i in range(12):
        affine, residuals = random_flags(rng)
        jobs.append(dm.Job(rng, rng.choice([1, 5, 40, 256]), rng.choice([128, 300, 500, 800]),
                           rng.randrange(3), rng.randrange(3), affine, residuals, BUILD_R, i & 1))
    await run_jobs(h, jobs, "heavy backpressure")


# THROUGHPUT

def refused_cycles(job):
    """Cycles a beat must wait with every consumer ready: one per further sub-beat of a
    weight beat, and with a one-entry metadata buffer one per metadata beat."""
    cycles = 0
    for ti, part, index in job.kind:
        t = job.tiles[ti]
        if part == "weight":
            gpb = dm.GPB[t.pack]
            valid = min(gpb, t.rows * t.g - index * gpb)
            cycles += dm.ceil_div(valid, gpb // SUBS) - 1
        elif META_DEPTH == 1:
            cycles += 1
    return cycles


@cocotb.test()
async def full_rate(dut):
    """One beat per cycle wherever a beat yields at most one lane row, no backpressure.
    With LANES below 96 a weight beat takes one cycle per sub-beat it holds."""
    h, rng = await start(dut, tc_rate=1.0, wf_rate=1.0, ready_rate=1.0)
    shapes = []
    for pack in (dm.PACK_2BIT, dm.PACK_5T, dm.PACK_3OF4):
        shapes += [(pack, 256, 384), (pack, 256, 128), (pack, 512, 2048)]
    # rows of 70 and 85 groups span three two-bit or five-trit beats
    shapes += [(dm.PACK_2BIT, 256, 280), (dm.PACK_5T, 256, 340)]
    # 96 groups a beat against 85 a row yields two lane rows from some beats, so the input must wait
    shapes += [(dm.PACK_3OF4, 256, 340)]
    for pack, n, k in shapes:
        job = dm.Job(rng, n, k, pack, dm.SCALE_ROW, False, False, BUILD_R, 0)
        h.wf_stall = 0
        h.wf_wait = 0
        h.wf_taken = 0
        await run_jobs(h, [job], f"full rate pack {pack} N {n} K {k}")
        dut._log.info("pack %d N %d K %d: %d beats, %d cycles to the first beat, %d stalled after it",
                      pack, n, k, h.wf_taken, h.wf_wait, h.wf_stall)
        lane_row_groups = [3 * t.g if t.packed else t.g for t in job.tiles]
        if min(lane_row_groups) >= dm.GPB[pack]:
            allowed = refused_cycles(job)
            assert h.wf_stall <= allowed, \
                f"pack {pack} N {n} K {k}: {h.wf_stall} cycles with a beat refused, {allowed} expected"


# CODE INVARIANT

def groups_from_codes(codes_to_trits, codes):
    trits = []
    for c in codes:
        trits += codes_to_trits(c)
    return lambda i: trits[4 * i:4 * i + 4]


@cocotb.test()
async def invariant_codes(dut):
    """Every legal code decodes to the trits the specification gives, every illegal one is reported."""
    h, rng = await start(dut, ready_rate=0.9)

    # five-trit, all 243 legal bytes in ascending order, then random legal bytes
    for b in range(243):
        assert dm.enc_5t(dm.spec_decode_5t(b)) == b
    byte_seq = list(range(243)) + [rng.randrange(243) for _ in range(320 - 243)]
    trit_seq = [t for b in byte_seq for t in dm.spec_decode_5t(b)]
    job = dm.Job(rng, 4, 384, dm.PACK_5T, dm.SCALE_ROW, build_r=BUILD_R, slot=0,
                 group_source=lambda i: trit_seq[4 * i:4 * i + 4])
    weight_beats = job.beats_of("weight")
    stream = b"".join(bytes(job.beats[i]) for i in weight_beats)
    assert list(stream[:243]) == list(range(243))
    await run_jobs(h, [job], "all legal five-trit bytes")

    # three-of-four, all 32 codes
    for c in range(32):
        assert dm.enc_3of4(dm.spec_decode_3of4(c)) == c
    codes = [i % 32 for i in range(384)]
    job = dm.Job(rng, 4, 384, dm.PACK_3OF4, dm.SCALE_ROW, build_r=BUILD_R, slot=1,
                 group_source=groups_from_codes(dm.spec_decode_3of4, codes))
    await run_jobs(h, [job], "all three-of-four codes")

    # two-bit, the three legal codes in every trit position
    legal = [dm.spec_decode_2bit(c) for c in range(3)]
    assert dm.spec_decode_2bit(3) is None
    job = dm.Job(rng, 4, 384, dm.PACK_2BIT, dm.SCALE_ROW, build_r=BUILD_R, slot=0,
                 group_source=lambda i: [legal[(i + j) % 3] for j in range(4)])
    await run_jobs(h, [job], "legal two-bit codes")

    # each of the 13 illegal bytes, and code 3 of two-bit
    slot = 1
    for bad in list(range(243, 256)) + [None]:
        pack = dm.PACK_5T if bad is not None else dm.PACK_2BIT
        job = dm.Job(rng, 4, 384, pack, dm.SCALE_ROW, build_r=BUILD_R, slot=slot)
        beat = rng.choice(job.beats_of("weight"))
        q = job.inject_code(beat)
        if bad is not None:
            job.beats[beat][q] = bad
        await run_errored(h, job, f"illegal byte {bad}")
        slot ^= 1


# ERRORS

async def run_errored(h, job, label):
    h.clear_results()
    h.add_job(job)
    start = h.cycle
    while not h.st or h.st[-1][1] == 0:
        await RisingEdge(h.dut.clk)
        assert h.cycle - start < 100_000, f"{label}: no error status"
    await h.wait_idle(clean=False)
    compare(h, [job], label)
    if job.error[1] == dm.ERR_LONG:
        assert not h.wf_q and h.wf_cur is None, f"{label}: extra beats not drained"
    await h.flush()


async def recover(h, rng, label):
    job = dm.Job(rng, 7, 500, rng.randrange(3), dm.SCALE_GROUP, *random_flags(rng), BUILD_R, 0)
    await run_jobs(h, [job], f"{label}, recovery")


@cocotb.test()
async def error_codes(dut):
    """Each error the decoder reports, with its location, then a clean job after the flush."""
    h, rng = await start(dut, ready_rate=0.8)
    cases = ["read", "code2", "code5", "scale", "short", "short_tile_end", "long", "read_and_code",
             "two_codes", "read_on_weight"]
    if BUILD_R:
        cases += ["res_index", "res_nan"]
    for case in cases:
        for trial in range(3):
            pack = {"code2": dm.PACK_2BIT, "code5": dm.PACK_5T, "two_codes": dm.PACK_2BIT,
                    "read_and_code": dm.PACK_5T}.get(case, rng.randrange(3))
            residuals = case.startswith("res")
            # a stream cut after a tile's last beat needs a job of several tiles
            k = 1000 if case == "short_tile_end" else rng.choice([128, 400, 1000])
            job = dm.Job(rng, rng.choice([3, 20, 300]), k, pack,
                         dm.SCALE_GROUP, BUILD_R and rng.random() < 0.5, residuals, BUILD_R,
                         trial & 1)
            n = len(job.beats)
            if case == "read":
                job.inject_resp(rng.randrange(n))
            elif case in ("code2", "code5"):
                job.inject_code(rng.choice(job.beats_of("weight")))
            elif case == "scale":
                job.inject_scale(rng.choice(job.beats_of("scale")))
            elif case == "short":
                job.make_short(rng.randrange(1, n))
            elif case == "short_tile_end":
                end = rng.choice(job.tile_last_beat[:-1])
                job.make_short(n - 1 - end)
            elif case == "long":
                job.make_long(rng.randrange(1, 5))
            elif case == "read_and_code":
                beat = rng.choice(job.beats_of("weight"))
                job.inject_code(beat)
                job.inject_resp(beat)
                job.error = (beat, dm.ERR_READ, job.addr(beat))
            elif case == "two_codes":
                beat = rng.choice(job.beats_of("weight"))
                valid, _ = job.valid_groups(beat)
                if valid < 2:
                    continue
                p1, p0 = sorted(rng.sample(range(valid), 2), reverse=True)
                job.inject_code(beat, p1)
                job.inject_code(beat, p0)
                job.error = (beat, dm.ERR_CODE, job.addr(beat) + p0)
            elif case == "read_on_weight":
                beat = rng.choice(job.beats_of("weight"))
                job.inject_resp(beat)
            elif case == "res_index":
                job.inject_residual(rng.choice(job.beats_of("resid")), nan=False)
            elif case == "res_nan":
                job.inject_residual(rng.choice(job.beats_of("resid")), nan=True)
            await run_errored(h, job, f"{case} trial {trial}")
            await recover(h, rng, f"{case} trial {trial}")


# FLUSH AND RESET UNDER TRAFFIC

@cocotb.test()
async def flush_midstream(dut):
    """A flush at a random point of a running job clears everything, and the next job is exact."""
    h, rng = await start(dut, ready_rate=0.7)
    for trial in range(6):
        job = dm.Job(rng, 256, 1000, rng.randrange(3), rng.randrange(3), *random_flags(rng),
                     BUILD_R, trial & 1)
        h.add_job(job)
        await ClockCycles(dut.clk, rng.randrange(5, 600))
        await h.flush()
        await recover(h, rng, f"flush trial {trial}")


@cocotb.test()
async def reset_midstream(dut):
    """Reset in the middle of a job, readies low during reset, and a job straight after it."""
    h, rng = await start(dut, ready_rate=0.7)
    for trial in range(4):
        job = dm.Job(rng, 256, 1000, rng.randrange(3), rng.randrange(3), *random_flags(rng),
                     BUILD_R, 0)
        h.add_job(job)
        await ClockCycles(dut.clk, rng.randrange(5, 600))
        h.halt_drivers = True
        h.tc_q.clear()
        h.wf_q.clear()
        h.pending.clear()
        h.running = [None, None]
        h.tc_cur = None
        h.wf_cur = None
        await RisingEdge(dut.clk)
        await h.later_in_cycle()
        dut.rst_n.value = 0
        for _ in range(3):
            await h.sample_point()
            for name in ("prs_dec_wf_ready", "prs_dec_tc_ready", "prs_dec_lr_valid",
                         "prs_dec_sc_valid", "prs_dec_of_valid", "prs_dec_rs_valid",
                         "prs_dec_st_valid"):
                assert int(getattr(dut, name).value) == 0, f"{name} high in reset"
        await h.later_in_cycle()
        dut.rst_n.value = 1
        h.halt_drivers = False
        await recover(h, rng, f"reset trial {trial}")
