from fractions import Fraction

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, RisingEdge, Timer

from env import CLOCK_NS, ArrayMonitor, LiteDriver, Testbench, now_cycle
from prs_model import job as jb
from prs_model import numerics as nm
from prs_model import packing as pk
from prs_model import stream as st

RING_BASE = 0x00_1000_0000
RING_SLOTS = 64


async def start(dut, seed, slots=RING_SLOTS, base=RING_BASE, **kwargs):
    tb = Testbench(dut, seed, **kwargs)
    await tb.reset()
    await tb.setup_ring(base, slots)
    return tb


def expect_codes(outcomes, codes):
    seen = [(o.index, o.code) for o in outcomes]
    assert [o.code for o in outcomes] == codes, f"model outcomes {seen}, test expects {codes}"


def report_target(name, figure, requirement):
    print(f"TARGET {name} {figure} requirement {requirement}", flush=True)


def output_writes(tb, first=0):
    return [(address, length) for rid, address, length in tb.monitor.writes[first:] if rid == 1]


async def first_cycle(dut, condition, limit):
    """Edge number of the first edge at which condition() holds, or None."""
    for _ in range(limit):
        await RisingEdge(dut.clk)
        if condition():
            return now_cycle()
    return None


# REGISTERS

@cocotb.test()
async def test_registers(dut):
    """Reset values, read-only and unmapped offsets, strobes and ring writes."""
    tb = Testbench(dut, 11)
    await tb.reset()
    await tb.check_registers()

    for offset in (0x00C, 0x018, 0x03C, 0x060, 0xFFC):
        value, resp = await tb.read_reg(offset)
        assert resp == jb.RESP_SLVERR, f"read of unmapped {offset:#x} answered {resp}"
        await tb.write_reg(offset, 0xFFFFFFFF, expect=jb.RESP_SLVERR)
    for offset in jb.READ_ONLY:
        await tb.write_reg(offset, 0xFFFFFFFF, expect=jb.RESP_SLVERR)
    await tb.check_registers()

    await tb.write_reg(jb.REG_RING_BASE_LO, 0x1234567F)
    await tb.write_reg(jb.REG_RING_BASE_HI, 0xFFFFFFFF)
    await tb.write_reg(jb.REG_RING_SIZE, 0xAB00, strobe=0b0010)
    await tb.write_reg(jb.REG_IRQ_ENABLE, 0xFF, strobe=0b0001)
    await tb.write_reg(jb.REG_RING_HEAD, 0xAB00, expect=jb.RESP_SLVERR)
    await tb.write_reg(jb.REG_RING_HEAD, 0x0005)
    await tb.check_registers()

    await tb.write_reg(jb.REG_CTRL, 0x2)
    await tb.write_reg(jb.REG_RING_SIZE, 0)
    await tb.write_reg(jb.REG_RING_HEAD, 0xFFFF)
    await tb.check_registers()
    await tb.write_reg(jb.REG_RING_HEAD, 0)
    await tb.write_reg(jb.REG_IRQ_ENABLE, 0)
    await tb.check_registers()


@cocotb.test()
async def test_registers_same_cycle(dut):
    """A read and a write of one register accepted together: the read returns the new value."""
    tb = Testbench(dut, 12)
    await tb.reset()
    lite = LiteDriver(tb)
    cases = [(jb.REG_IRQ_ENABLE, 0x2), (jb.REG_RING_BASE_LO, 0x12345640), (jb.REG_RING_SIZE, 0x40),
             (jb.REG_RING_HEAD, 0x21), (jb.REG_RING_HEAD, 0x0), (jb.REG_CTRL, 0x1), (jb.REG_IRQ_ENABLE, 0x1)]
    for offset, value in cases:
        await RisingEdge(dut.clk)
        lite.drive_write(offset, value)
        lite.drive_read(offset)
        result = await lite.finish(write=True, read=True)
        want_resp = tb.model.write(offset, value)
        want = tb.model.read(offset)
        tb.log.info("register %#05x: write and read accepted at %s", offset, result["accepted"])
        assert result["write"] == want_resp, f"write {offset:#x}: resp {result['write']}, model {want_resp}"
        assert result["read"] == want, f"read {offset:#x} with a write beside it: {result['read']}, model {want}"
    await tb.check_registers()


READ_WHILE_B_HELD_CYCLES = 8  # from ARVALID to the R handshake
B_HOLD_CYCLES = 60


async def hold_until_accepted(dut, channels, accepted, limit=200):
    """Drop each driven VALID at the edge that takes it, and note that edge."""
    pending = set(channels)
    for _ in range(limit):
        if not pending:
            return
        await RisingEdge(dut.clk)
        for channel in sorted(pending):
            if int(getattr(dut, f"s_axil_{channel}ready").value):
                getattr(dut, f"s_axil_{channel}valid").value = 0
                accepted[channel] = now_cycle()
                pending.discard(channel)
    assert not pending, f"AXI-Lite {sorted(pending)} not accepted within {limit} cycles"


async def read_response(tb, offset, driven, limit):
    """Wait for the R of a read whose ARVALID rose at edge driven: (cycles since then, data, resp)."""
    r_sink = tb.axil.read_if.r_channel
    for _ in range(limit):
        if r_sink.count():
            break
        await RisingEdge(tb.dut.clk)
    assert r_sink.count(), f"no R for the read of {offset:#x} within {limit} cycles of its ARVALID"
    response = r_sink.recv_nowait()
    return now_cycle() - driven, int(response.rdata), int(response.rresp)


def b_handshake(dut):
    return int(dut.s_axil_bvalid.value), int(dut.s_axil_bready.value)


async def read_while_b_held(tb, lite, first, second, same_cycle):
    """A write whose response is held by BREADY low, then a write of IRQ_ENABLE and a read of IRQ_ENABLE.

    first is the (offset, value) of the held write and second the value for
    IRQ_ENABLE. The read is driven in the same cycle as the second write, or
    one cycle after it.
    """
    dut = tb.dut
    b_sink, r_sink = tb.axil.write_if.b_channel, tb.axil.read_if.r_channel
    case = f"write {first[0]:#x}={first[1]:#x} held, IRQ_ENABLE={second:#x} and its read " \
           f"{'in one cycle' if same_cycle else 'a cycle apart'}"

    # first write, its response held
    b_sink.pause = True
    for _ in range(5):
        await RisingEdge(dut.clk)
        if not int(dut.s_axil_bready.value):
            break
    assert not int(dut.s_axil_bready.value), "BREADY still high five cycles after the B sink was paused"
    await RisingEdge(dut.clk)
    lite.drive_write(*first)
    await hold_until_accepted(dut, ["aw", "w"], {})
    want = [tb.model.write(*first)]
    for _ in range(50):
        if int(dut.s_axil_bvalid.value):
            break
        await RisingEdge(dut.clk)
    assert int(dut.s_axil_bvalid.value), f"{case}: no BVALID within 50 cycles of the first write"
    b_raised = now_cycle()

    # second write and the read
    old = tb.model.read(jb.REG_IRQ_ENABLE)
    accepted = {}
    await RisingEdge(dut.clk)
    lite.drive_write(jb.REG_IRQ_ENABLE, second)
    writer = cocotb.start_soon(hold_until_accepted(dut, ["aw", "w"], accepted, B_HOLD_CYCLES + 100))
    if not same_cycle:
        await RisingEdge(dut.clk)
    lite.drive_read(jb.REG_IRQ_ENABLE)
    driven = now_cycle()
    cocotb.start_soon(hold_until_accepted(dut, ["ar"], {}, B_HOLD_CYCLES))
    cycles, value, resp = await read_response(tb, jb.REG_IRQ_ENABLE, driven, B_HOLD_CYCLES)
    handshake = b_handshake(dut)
    tb.log.info("%s: BVALID from edge %d, ARVALID at %d, R after %d cycles, second write accepted at %s", case,
                b_raised, driven, cycles, accepted)
    assert cycles <= READ_WHILE_B_HELD_CYCLES, \
        f"{case}: R came {cycles} cycles after ARVALID, limit {READ_WHILE_B_HELD_CYCLES}"
    assert handshake == (1, 0), f"{case}: BVALID, BREADY were {handshake} at the R, expected the response held"
    assert (value, resp) == old, f"{case}: IRQ_ENABLE read {value:#x} resp {resp}, expected {old[0]:#x} resp " \
        f"{old[1]}, the value before the held write"

    await ClockCycles(dut.clk, B_HOLD_CYCLES)
    assert b_handshake(dut) == (1, 0) and b_sink.count() == 0, f"{case}: the first response left with BREADY low"

    # release
    b_sink.pause = False
    await writer
    written, _ = await lite.responses(writes=2)
    want.append(tb.model.write(jb.REG_IRQ_ENABLE, second))
    assert written == want, f"{case}: write responses {written}, model {want}"
    assert r_sink.count() == 0 and b_sink.count() == 0, f"{case}: more AXI-Lite responses than requests"
    value, resp = await tb.read_reg(jb.REG_IRQ_ENABLE)
    assert (value, resp) == (second, jb.RESP_OKAY), \
        f"{case}: IRQ_ENABLE read {value:#x} resp {resp} after the responses, expected {second:#x}"


@cocotb.test()
async def test_register_read_while_b_held(dut):
    """Register reads answered while a write response waits on BREADY low, with the next write held.

    A read of IRQ_ENABLE behind a second write of IRQ_ENABLE must return the
    value before that write, within READ_WHILE_B_HELD_CYCLES of its ARVALID
    and while BVALID is still high. The read is driven a cycle after the
    write, then in the same cycle, where the held write wins over the rule
    that a write beside a read is served first. In the second round the held
    response belongs to a write of IRQ_ENABLE too, so the read shows that
    write applied.
    """
    tb = Testbench(dut, 13)
    await tb.reset()
    lite = LiteDriver(tb)
    await tb.write_reg(jb.REG_IRQ_ENABLE, 0x1)
    await read_while_b_held(tb, lite, (jb.REG_RING_BASE_LO, 0x00ABCD40), 0x2, same_cycle=False)
    await read_while_b_held(tb, lite, (jb.REG_IRQ_ENABLE, 0x3), 0x0, same_cycle=True)
    await tb.check_registers()


async def doorbell_now(tb, lite, head):
    """Write RING_HEAD on an exact cycle and return the edge at which it was accepted."""
    await RisingEdge(tb.dut.clk)
    lite.drive_write(jb.REG_RING_HEAD, head)
    result = await lite.finish(write=True)
    want = tb.model.write(jb.REG_RING_HEAD, head)
    assert result["write"] == want, f"doorbell resp {result['write']}, model {want}"
    return max(result["accepted"].values())


async def irq_clear_trial(tb, lite, image, clear_after):
    """One small job, with IRQ_STATUS.DONE cleared clear_after cycles after its doorbell.

    Returns (cycles from doorbell to the first irq high, cycles from doorbell to
    the clear, DONE after the job, the model's outcomes).
    """
    dut = tb.dut
    head = tb.write_descriptors([image])
    doorbell = await doorbell_now(tb, lite, head)
    watch = cocotb.start_soon(first_cycle(dut, lambda: int(dut.irq.value), 4000))
    outcomes = tb.model.run(tb.model_mem, tb.faults)
    expect_codes(outcomes, [0])
    cleared = None
    if clear_after is not None:
        while now_cycle() < doorbell + clear_after - 1:
            await RisingEdge(dut.clk)
        lite.drive_write(jb.REG_IRQ_STATUS, 1)
        result = await lite.finish(write=True)
        assert result["write"] == jb.RESP_OKAY
        cleared = max(result["accepted"].values()) - doorbell
    rise = await watch
    await tb.settle(4000)
    status, _ = await tb.read_reg(jb.REG_IRQ_STATUS)
    assert int(dut.irq.value) == status & 1, "irq differs from IRQ_STATUS.DONE with only DONE enabled"
    return (None if rise is None else rise - doorbell), cleared, status & 1, outcomes


@cocotb.test()
async def test_irq_clear_meets_set(dut):
    """An IRQ_STATUS.DONE clear swept across the cycle in which the job sets DONE.

    The write that meets the set must leave DONE set, so every trial must see
    irq high. A clear after the set clears DONE, one before it leaves DONE
    set, and the sweep must show both.
    """
    tb = await start(dut, 13, w_stall=0.0, w_spread=0, w_shuffle=False)
    await tb.write_reg(jb.REG_IRQ_ENABLE, 1)
    lite = LiteDriver(tb)
    image = tb.factory.make(8, 128)
    tb.place(image)

    references, outcomes = [], []
    for _ in range(2):
        rise, _, done, trial_outcomes = await irq_clear_trial(tb, lite, image, None)
        assert done == 1 and rise is not None, "a job without a clear left DONE clear"
        references.append(rise)
        outcomes += trial_outcomes
        await tb.write_reg(jb.REG_IRQ_STATUS, 1)
    assert references[0] == references[1], f"doorbell to irq is not repeatable: {references}"
    reference = references[0]

    trials = []
    for delta in range(-10, 3):
        rise, cleared, done, trial_outcomes = await irq_clear_trial(tb, lite, image, reference + delta)
        outcomes += trial_outcomes
        tb.log.info("clear at doorbell + %d, irq first high at %s, DONE after %d", cleared, rise, done)
        trials.append((cleared, rise, done))
        assert rise is not None, f"clear accepted at doorbell + {cleared} swallowed DONE: irq never rose"
        assert rise == reference, f"doorbell to irq moved from {reference} to {rise}"
        if cleared > reference:
            assert done == 0, f"clear accepted at doorbell + {cleared}, after irq rose at {reference}, left DONE set"
        # The model has no cycles, so it takes DONE from the block here. The checks above
        # hold the block to the specification's rule for the clear that meets the set.
        tb.model.irq_status = (tb.model.irq_status & ~1) | done
        await tb.write_reg(jb.REG_IRQ_STATUS, 1)
    outcome = [done for _, _, done in sorted(trials)]
    assert 1 in outcome and 0 in outcome, f"the sweep did not cross the set cycle: {trials}"
    assert outcome == sorted(outcome, reverse=True), f"DONE after the clear is not monotone in time: {trials}"
    await tb.check(outcomes, [image])


@cocotb.test()
async def test_resume_not_halted(dut):
    """RESUME while idle and while a job runs changes nothing. RING_HEAD written while halted waits for RESUME."""
    tb = await start(dut, 14)
    await tb.write_reg(jb.REG_CTRL, 0x3)
    await tb.check_registers()

    image = tb.factory.make(300, 700)
    tb.place(image)
    head = tb.write_descriptors([image])
    await tb.write_reg(jb.REG_RING_HEAD, head)
    await ClockCycles(dut.clk, 400)
    await tb.write_reg(jb.REG_CTRL, 0x3)
    value, _ = await tb.read_reg(jb.REG_STATUS)
    assert value == 1, f"STATUS {value:#x} while the job runs, expected BUSY alone"
    outcomes = tb.model.run(tb.model_mem, tb.faults)
    expect_codes(outcomes, [0])
    await tb.wait_irq(tb.cycle_budget([image]))
    await tb.settle(20000)
    await tb.check(outcomes, [image])
    await tb.clear_irq()

    bad = tb.factory.make(20, 300)
    bad.desc.k = 100
    outcomes = await tb.run_jobs([bad])
    expect_codes(outcomes, [jb.ERR_K])
    good = full_job(tb)
    tb.place(good)
    head = tb.write_descriptors([good])
    await tb.write_reg(jb.REG_RING_HEAD, head)
    await ClockCycles(dut.clk, 1500)
    await tb.check_registers()
    outcomes = await resume_and_check(tb, [good])
    expect_codes(outcomes, [0])


@cocotb.test()
async def test_doorbell_during_descriptor_read(dut):
    """A second doorbell swept over the first descriptor read, from its AR to its data beat."""
    tb = await start(dut, 15)
    lite = LiteDriver(tb)

    def descriptor_ar():
        return (int(dut.m_axi_d_arvalid.value) and int(dut.m_axi_d_arready.value)
                and int(dut.m_axi_d_arid.value) == 0)

    def descriptor_r():
        return (int(dut.m_axi_d_rvalid.value) and int(dut.m_axi_d_rready.value)
                and int(dut.m_axi_d_rid.value) == 0)

    inside = 0
    for offset in range(1, 10):
        images = [tb.factory.make(8, 128), tb.factory.make(9, 200)]
        for image in images:
            tb.place(image)
        first = (tb.model.head + 1) % tb.model.slots
        last = tb.write_descriptors(images)
        ar_watch = cocotb.start_soon(first_cycle(dut, descriptor_ar, 2000))
        r_watch = cocotb.start_soon(first_cycle(dut, descriptor_r, 2000))

        await RisingEdge(dut.clk)
        lite.drive_write(jb.REG_RING_HEAD, first)
        doorbell = max((await lite.accept(write=True)).values())
        while now_cycle() < doorbell + offset - 1:
            await RisingEdge(dut.clk)
        lite.drive_write(jb.REG_RING_HEAD, last)
        second = max((await lite.accept(write=True)).values())
        written, _ = await lite.responses(writes=2)
        assert written == [tb.model.write(jb.REG_RING_HEAD, first), tb.model.write(jb.REG_RING_HEAD, last)]

        read_at, data_at = await ar_watch, await r_watch
        assert read_at is not None and data_at is not None, "the first descriptor was never read"
        tb.log.info("second doorbell at %d, descriptor AR at %d and data at %d after the first doorbell",
                    second - doorbell, read_at - doorbell, data_at - doorbell)
        inside += read_at <= second <= data_at
        outcomes = tb.model.run(tb.model_mem, tb.faults)
        expect_codes(outcomes, [0, 0])
        await tb.settle(tb.cycle_budget(images))
        await tb.check(outcomes, images)
        await tb.clear_irq()
    assert inside, "no second doorbell landed between the descriptor read's AR and its data"


async def read_indices(tb):
    return [(await tb.read_reg(offset))[0] for offset in (jb.REG_RING_HEAD, jb.REG_RING_TAIL, jb.REG_RING_DONE)]


@cocotb.test()
async def test_ring_writes_clear_indices(dut):
    """RING_SIZE, RING_BASE_LO and RING_BASE_HI written while idle after three jobs set every index to 0.

    The jobs after each write start again from slot 0 of the ring as written.
    With RING_SIZE 0 (65,536 slots) and ENABLE clear, RING_HEAD = 0xFFFF is
    accepted, the ring is BUSY and no descriptor is read.
    """
    tb = await start(dut, 16, slots=8)
    moved = RING_BASE + 0x4000
    # register, value, ring base of the three jobs before the write
    writes = ((jb.REG_RING_SIZE, 5, RING_BASE), (jb.REG_RING_BASE_LO, moved & 0xFFFFFFFF, RING_BASE),
              (jb.REG_RING_BASE_HI, 1, moved))
    for offset, value, base in writes:
        images = [tb.factory.make(8 + 3 * i, 200 + 64 * i) for i in range(3)]
        outcomes = await tb.run_jobs(images)
        expect_codes(outcomes, [0, 0, 0])
        slots = [o.slot_addr for o in outcomes]
        assert slots == [base + 64 * i for i in range(3)], f"model places the jobs at {slots}, not slots 0 to 2"
        await tb.clear_irq()
        assert await read_indices(tb) == [3, 3, 3], "indices after three jobs from slot 0"

        await tb.write_reg(offset, value, expect=jb.RESP_OKAY)
        indices = await read_indices(tb)
        assert indices == [0, 0, 0], f"RING_HEAD, RING_TAIL, RING_DONE read {indices} after a write of {offset:#x}"
        await tb.check_registers()
    base = (1 << 32) | moved
    assert tb.model.ring_base == base
    outcomes = await tb.run_jobs([tb.factory.make(20, 300)])
    expect_codes(outcomes, [0])
    assert outcomes[0].slot_addr == base, "the job after the last ring write is not in slot 0 of the new base"
    await tb.clear_irq()

    # 65,536 slots
    await tb.write_reg(jb.REG_CTRL, 0)
    await tb.write_reg(jb.REG_RING_SIZE, 0, expect=jb.RESP_OKAY)
    descriptor_reads = sum(1 for rid, _, _ in tb.monitor.reads if rid == 0)
    await tb.write_reg(jb.REG_RING_HEAD, 0xFFFF, expect=jb.RESP_OKAY)
    await ClockCycles(dut.clk, 500)
    indices = await read_indices(tb)
    assert indices == [0xFFFF, 0, 0], f"RING_HEAD, RING_TAIL, RING_DONE read {indices} after RING_HEAD = 0xFFFF"
    status, _ = await tb.read_reg(jb.REG_STATUS)
    assert status == 1, f"STATUS {status:#x} with 65,535 descriptors pending and ENABLE clear, expected BUSY"
    assert sum(1 for rid, _, _ in tb.monitor.reads if rid == 0) == descriptor_reads, \
        "a descriptor was read with ENABLE clear"
    await tb.write_reg(jb.REG_RING_SIZE, 4, expect=jb.RESP_SLVERR)
    await tb.check_registers()
    await tb.write_reg(jb.REG_RING_HEAD, 0, expect=jb.RESP_OKAY)
    await tb.check_registers()


class RiseWatch:
    """Edges at which a one-bit signal rises."""

    def __init__(self, signal):
        self.signal = signal
        self.rises = []
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        while True:
            await RisingEdge(self.signal)
            self.rises.append(now_cycle())


@cocotb.test()
async def test_irq_flag_mix(dut):
    """Jobs with and without FLAGS.IRQ, one at a time, each waited for by polling RING_DONE.

    IRQ_STATUS.DONE is set only by a successful job with IRQ set, and ERROR by
    every failing job, with IRQ or without. irq follows IRQ_STATUS &
    IRQ_ENABLE, and must not rise during a job that leaves it low.
    """
    tb = await start(dut, 17)
    watch = RiseWatch(dut.irq)
    irq_flag = jb.FLAG_IRQ

    # flags, fault, IRQ_ENABLE, IRQ_STATUS clear before the job, IRQ_STATUS after
    steps = [
        (0, None, 3, 0, 0),
        (irq_flag, None, 3, 0, 1),
        (0, None, 3, 0, 1),
        (0, "nan", 3, 1, 2),
        (0, None, 3, 3, 0),
        (irq_flag, None, 2, 0, 1),
        (0, "k", 1, 1, 2),
        (irq_flag, None, 1, 2, 1),
        (irq_flag, "k", 3, 1, 2),
    ]
    for number, (flags, fault, enable, clear, status) in enumerate(steps):
        await tb.write_reg(jb.REG_IRQ_ENABLE, enable)
        if clear:
            await tb.write_reg(jb.REG_IRQ_STATUS, clear)
        if tb.model.halted:
            await tb.write_reg(jb.REG_CTRL, 0x3)
        await ClockCycles(dut.clk, 2)
        irq_before = int(dut.irq.value)
        assert irq_before == tb.model.irq, f"step {number}: irq {irq_before} before the job"

        image = tb.factory.make(30, 300, flags=flags)
        if fault == "nan":
            image.tokens[0][77] = 0x7FC0
        elif fault == "k":
            image.desc.k = 100
        tb.place(image)
        head = tb.write_descriptors([image])
        rises = len(watch.rises)
        await tb.write_reg(jb.REG_RING_HEAD, head)
        outcomes = tb.model.run(tb.model_mem, tb.faults)
        want = {None: 0, "nan": jb.ERR_X_NONFINITE, "k": jb.ERR_K}[fault]
        expect_codes(outcomes, [want])
        await tb.settle(tb.cycle_budget([image]))
        await tb.check(outcomes, [image])

        seen, _ = await tb.read_reg(jb.REG_IRQ_STATUS)
        irq = int(dut.irq.value)
        tb.log.info("step %d: flags %d, fault %s, IRQ_ENABLE %d: IRQ_STATUS %d, irq %d", number, flags, fault,
                    enable, seen, irq)
        assert seen == status, f"step {number}: IRQ_STATUS {seen} after the job, expected {status}"
        assert irq == int(bool(status & enable)), f"step {number}: irq {irq} with IRQ_STATUS {seen} and " \
            f"IRQ_ENABLE {enable}"
        if not irq_before and not irq:
            assert len(watch.rises) == rises, f"step {number}: irq rose at {watch.rises[rises:]} and fell again"
    watch.task.cancel()


# SHAPES

@cocotb.test()
async def test_gemv_two_bit_2048(dut):
    """Batch 1, K = N = 2,048, two-bit packing, per-row scales."""
    tb = await start(dut, 21)
    image = tb.factory.make(2048, 2048, pk.PACK_2BIT, st.SCALE_ROW)
    outcomes = await tb.run_jobs([image])
    expect_codes(outcomes, [0])


@cocotb.test()
async def test_k_range(dut):
    """K at 128, 129, 1,000, 2,000 and 16,448 with small N, queued together."""
    tb = await start(dut, 22)
    shapes = [(3, 128), (7, 129), (33, 1000), (64, 2000), (5, 16448)]
    images = [tb.factory.make(n, k, pk.PACK_2BIT, st.SCALE_ROW) for n, k in shapes]
    outcomes = await tb.run_jobs(images)
    expect_codes(outcomes, [0] * len(images))


@cocotb.test()
async def test_n_range(dut):
    """N at 1, 255, 256 and 257."""
    tb = await start(dut, 23)
    images = [tb.factory.make(n, 400, pk.PACK_2BIT, st.SCALE_ROW) for n in (1, 255, 256, 257)]
    outcomes = await tb.run_jobs(images)
    expect_codes(outcomes, [0] * len(images))


@cocotb.test()
async def test_activation_corners(dut):
    """An all-zero token, subnormal inputs, a sparse token and tiny weight scales."""
    tb = await start(dut, 24)
    images = [
        tb.factory.make(40, 300, act_kinds=["zero"]),
        tb.factory.make(40, 300, act_kinds=["mixed"]),
        tb.factory.make(40, 300, act_kinds=["sparse"], low_exp=-126, high_exp=-110),
        tb.factory.make(40, 300, low_exp=100, high_exp=127),
    ]
    outcomes = await tb.run_jobs(images)
    expect_codes(outcomes, [0] * len(images))


def directed_tokens(rng, k):
    """Eight tokens at the quantization corners: ties, tiny and huge absmax, subnormals."""
    def bits(values):
        out = np.asarray(rng.integers(1, 128, size=k), dtype=np.uint16)  # subnormals, taken as zero
        for i, value in enumerate(values):
            out[i] = nm.fraction_to_bf16_exact(Fraction(value))
        return out

    tiny = Fraction(1, 1 << 126)
    top = Fraction(255, 128) * Fraction(1 << 127)
    absmax = Fraction(129, 128)
    return [
        bits([absmax, absmax / 2, -absmax / 2, absmax / 4]),
        bits([127, Fraction(1, 2), Fraction(3, 2), Fraction(5, 2), Fraction(-5, 2), Fraction(-1, 2), Fraction(253, 2)]),
        bits([Fraction(3, 2) * tiny, -tiny, tiny]),
        bits([Fraction(255, 128) * tiny * 128] + [Fraction(129 + i, 128) * tiny * (1 << (i % 7)) for i in range(40)]),
        bits([]),
        bits([Fraction(-3, 1 << 40)]),
        bits([top, Fraction(1, 1 << 100), Fraction(1 << 120)]),
        bits([Fraction(int(v), 64) for v in rng.integers(-255, 256, size=k)]),
    ]


@cocotb.test()
async def test_activation_directed(dut):
    """Quantization corners at the top level, batch 8, with tiny and large weight scales."""
    tb = await start(dut, 27)
    images = [
        tb.factory.make(70, 256, batch=8, tokens=directed_tokens(tb.rng, 256)),
        tb.factory.make(70, 256, pk.PACK_2BIT, st.SCALE_GROUP_MODE, batch=8,
                        tokens=directed_tokens(tb.rng, 256), low_exp=-126, high_exp=-100),
        tb.factory.make(70, 256, pk.PACK_2BIT, st.SCALE_TENSOR, batch=8,
                        tokens=directed_tokens(tb.rng, 256), low_exp=120, high_exp=127),
    ]
    outcomes = await tb.run_jobs(images)
    expect_codes(outcomes, [0] * len(images))


@cocotb.test()
async def test_backpressure(dut):
    """Random ready gaps and response delays on every port, 30% of cycles."""
    tb = await start(dut, 25, backpressure=0.3, w_stall=0.3)
    images = [tb.factory.make(n, k) for n, k in ((300, 700), (17, 2048), (256, 384), (1, 129))]
    outcomes = await tb.run_jobs(images)
    expect_codes(outcomes, [0] * len(images))


RELEASE_CYCLES = 300


async def data_ar_count(dut, cycles):
    """(cycles with ARVALID, AR handshakes) on m_axi_d over the next cycles."""
    valid = accepted = 0
    for _ in range(cycles):
        await RisingEdge(dut.clk)
        if int(dut.m_axi_d_arvalid.value):
            valid += 1
            accepted += int(dut.m_axi_d_arready.value)
    return valid, accepted


@cocotb.test()
async def test_backpressure_released(dut):
    """Every port channel paused on every cycle in mid-job, then backpressure set to 0: the job must run to its checks."""
    tb = await start(dut, 29)
    image = tb.factory.make(40, 300)
    tb.place(image)
    await tb.write_reg(jb.REG_RING_HEAD, tb.write_descriptors([image]))

    tb.apply_backpressure(1.0)
    valid, accepted = await data_ar_count(dut, RELEASE_CYCLES)
    tb.log.info("paused: ARVALID on %d of %d cycles, %d accepted", valid, RELEASE_CYCLES, accepted)
    assert valid and not accepted, f"ARVALID on {valid} cycles and {accepted} AR handshakes while paused"

    tb.apply_backpressure(0)
    paused = [channel for channel in tb.pause_channels() if channel.pause]
    assert not paused, f"{len(paused)} channels still paused after backpressure was set to 0"
    outcomes = tb.model.run(tb.model_mem, tb.faults)
    budget = tb.cycle_budget([image])
    await tb.wait_irq(budget)
    await tb.settle(budget)
    await tb.check(outcomes, [image])
    expect_codes(outcomes, [0])


@cocotb.test()
async def test_ring_wrap(dut):
    """Eleven jobs through a four-slot ring, so indices wrap twice."""
    tb = await start(dut, 26, slots=4)
    for round_index in range(4):
        count = 3 if round_index < 3 else 2
        images = [tb.factory.make(9 + i, 200 + 64 * i) for i in range(count)]
        outcomes = await tb.run_jobs(images)
        expect_codes(outcomes, [0] * count)
        await tb.clear_irq()


K_ENDS = (128, 129, 383, 384, 385, 2000, 2048, 16448, 32768)


async def k_ends(dut, seed, packing):
    """Every K of K_ENDS queued together, N of 3 to 8, scale modes in turn."""
    tb = await start(dut, seed)
    images = [tb.factory.make(int(tb.rng.integers(3, 9)), k, packing, st.SCALE_MODES[i % 3])
              for i, k in enumerate(K_ENDS)]
    outcomes = await tb.run_jobs(images)
    expect_codes(outcomes, [0] * len(images))


@cocotb.test()
async def test_k_ends_two_bit(dut):
    """K at both ends of the range and on each side of a slice edge, two-bit packing."""
    await k_ends(dut, 81, pk.PACK_2BIT)


@cocotb.test()
async def test_k_ends_five_trit(dut):
    """K at both ends of the range and on each side of a slice edge, five-trit packing."""
    await k_ends(dut, 82, pk.PACK_5TRIT)


@cocotb.test()
async def test_k_ends_three_of_four(dut):
    """K at both ends of the range and on each side of a slice edge, three-of-four packing."""
    await k_ends(dut, 83, pk.PACK_3OF4)


def worst_case_image(factory, n, k, packing, scale_mode):
    """Every trit +1 and every weight scale 1.0, on two tokens whose q are all +127 and all -127."""
    trits = np.ones((n, 4 * st.ceil_div(k, 4)), dtype=np.int8)
    shape = {st.SCALE_TENSOR: (1,), st.SCALE_ROW: (n,), st.SCALE_GROUP_MODE: (n, st.ceil_div(k, 128))}[scale_mode]
    weights = st.WeightSet(n, k, packing, scale_mode, trits, np.full(shape, 0x3F80, dtype=np.uint16))
    tokens = [np.full(k, 0x3F80, dtype=np.uint16), np.full(k, 0xBF80, dtype=np.uint16)]
    return factory.make(n, k, packing, scale_mode, batch=2, weights=weights, tokens=tokens)


@cocotb.test()
async def test_worst_accumulator(dut):
    """K = 32,768 with every q = +-127 and every trit +1, in each scale mode and both packings that allow it.

    The row sum is +-32,768 * 127, the most a row accumulator of build D must hold.
    """
    tb = await start(dut, 92)
    k = 32768
    cases = [(pk.PACK_2BIT, scale_mode) for scale_mode in st.SCALE_MODES] + [(pk.PACK_5TRIT, st.SCALE_TENSOR)]
    images = [worst_case_image(tb.factory, 8, k, packing, scale_mode) for packing, scale_mode in cases]
    outcomes = await tb.run_jobs(images)
    expect_codes(outcomes, [0] * len(images))
    exact = k * 127
    for outcome, (_, scale_mode) in zip(outcomes, cases):
        assert outcome.quant[0].q == [127] * k and outcome.quant[1].q == [-127] * k
        if scale_mode == st.SCALE_GROUP_MODE:
            continue
        for t, sign in ((0, 1), (1, -1)):
            act = outcome.quant[t].scale
            want = nm.to_bf16(nm.rne_num(nm.mul(nm.rne_num(nm.num(sign * exact)), nm.num(act))))
            assert (outcome.blocks[0].outputs[t] == want).all(), "model row sum is not the worst case"


@cocotb.test()
async def test_n_one(dut):
    """N = 1 at K = 128 in batch 1, 4 and 8 with every scale mode."""
    tb = await start(dut, 84)
    images = [tb.factory.make(1, 128, pk.PACKINGS[i % 3], scale_mode, batch=batch)
              for i, (batch, scale_mode) in enumerate((b, s) for b in (1, 4, 8) for s in st.SCALE_MODES)]
    outcomes = await tb.run_jobs(images)
    expect_codes(outcomes, [0] * len(images))


@cocotb.test()
async def test_n_32768(dut):
    """N = 32,768 at K = 128 and batch 1, per group and per tensor."""
    tb = await start(dut, 85)
    images = [tb.factory.make(32768, 128, pk.PACK_5TRIT, st.SCALE_GROUP_MODE),
              tb.factory.make(32768, 128, pk.PACK_3OF4, st.SCALE_TENSOR)]
    outcomes = await tb.run_jobs(images)
    expect_codes(outcomes, [0, 0])


@cocotb.test()
async def test_n_65536(dut):
    """N = 65,536 at K = 128, batch 1, per row."""
    tb = await start(dut, 86)
    outcomes = await tb.run_jobs([tb.factory.make(65536, 128, pk.PACK_2BIT, st.SCALE_ROW)])
    expect_codes(outcomes, [0])


@cocotb.test()
async def test_long_n_batches(dut):
    """N = 32,768 and 65,536 at K = 128 in batch 4 and 8. Runs with PRS_LONG=1."""
    tb = await start(dut, 87)
    shapes = [(32768, 4, st.SCALE_ROW), (32768, 8, st.SCALE_TENSOR), (65536, 4, st.SCALE_GROUP_MODE),
              (65536, 8, st.SCALE_TENSOR)]
    images = [tb.factory.make(n, 128, pk.PACKINGS[i % 3], scale_mode, batch=batch)
              for i, (n, batch, scale_mode) in enumerate(shapes)]
    outcomes = await tb.run_jobs(images)
    expect_codes(outcomes, [0] * len(images))


# PACKINGS, SCALES AND BATCH

@cocotb.test()
async def test_five_trit(dut):
    tb = await start(dut, 31)
    images = [tb.factory.make(n, k, pk.PACK_5TRIT, st.SCALE_ROW) for n, k in ((300, 1000), (5, 129))]
    outcomes = await tb.run_jobs(images)
    expect_codes(outcomes, [0, 0])


@cocotb.test()
async def test_three_of_four(dut):
    tb = await start(dut, 32)
    images = [tb.factory.make(n, k, pk.PACK_3OF4, st.SCALE_ROW) for n, k in ((300, 1000), (5, 129))]
    outcomes = await tb.run_jobs(images)
    expect_codes(outcomes, [0, 0])


@cocotb.test()
async def test_scale_per_tensor(dut):
    tb = await start(dut, 33)
    images = [tb.factory.make(n, k, pk.PACK_2BIT, st.SCALE_TENSOR) for n, k in ((300, 1000), (2, 130))]
    outcomes = await tb.run_jobs(images)
    expect_codes(outcomes, [0, 0])


@cocotb.test()
async def test_scale_per_group(dut):
    """Per-group scales spread over 2^-20 to 2^20, so the rounding of the group sum matters."""
    tb = await start(dut, 34)
    images = [tb.factory.make(n, k, pk.PACK_2BIT, st.SCALE_GROUP_MODE, low_exp=-20, high_exp=20)
              for n, k in ((300, 1000), (3, 129), (20, 2048))]
    outcomes = await tb.run_jobs(images)
    expect_codes(outcomes, [0, 0, 0])


@cocotb.test()
async def test_batch(dut):
    """Batch 2 and 8 with strides larger than needed."""
    tb = await start(dut, 35)
    images = [
        tb.factory.make(300, 1000, batch=2, act_kinds=["normal", "zero"], x_pad=1, y_pad=2),
        tb.factory.make(40, 2000, batch=8, act_kinds=["normal", "mixed", "sparse", "normal"] * 2),
    ]
    outcomes = await tb.run_jobs(images)
    expect_codes(outcomes, [0, 0])


@cocotb.test()
async def test_scale_per_group_random(dut):
    """Random per-group jobs in every packing and batch, weight scales from 2^-20 to 2^20."""
    tb = await start(dut, 88)
    images = []
    for _ in range(6):
        batch = int(tb.rng.integers(1, 9))
        k = int(tb.rng.integers(128, 2500))
        n = int(tb.rng.integers(1, max(2, 6000 // (batch * st.ceil_div(k, st.SLICE_K)))))
        images.append(tb.factory.make(n, k, int(tb.rng.integers(0, 3)), st.SCALE_GROUP_MODE, batch=batch,
                                      low_exp=-20, high_exp=20))
    tb.log.info("jobs (N, K, batch): %s", [(i.desc.n, i.desc.k, i.desc.batch) for i in images])
    outcomes = await tb.run_jobs(images)
    expect_codes(outcomes, [0] * len(images))


# PER-GROUP EXACT SUMS

def bf16_of(value):
    return nm.fraction_to_bf16_exact(Fraction(value))


def exact_group_output(partials, scales, act_scale):
    """BF16(RNE_24(RNE_24(acc) * as)) with acc the exact sum, which the 61-bit sum gives when float64 is exact."""
    total = sum((Fraction(int(p)) * nm.bf16_value(int(s)).value for p, s in zip(partials, scales)), Fraction(0))
    acc = nm.rne_num(nm.num(total, False))
    return nm.to_bf16(nm.rne_num(nm.mul(acc, nm.Num(act_scale, False))))


def float64_exact(terms):
    """Whether every partial sum of the terms, added in order in float64, is exact."""
    total, exact = 0.0, Fraction(0)
    for term in terms:
        exact += term
        total += float(term)
        if Fraction(total) != exact:
            return False
    return True


def group_partials(trits, q, k):
    """P[t][n][g] of a job, exact integers, shape (batch, N, groups)."""
    groups = st.ceil_div(k, st.SCALE_GROUP)
    padded = np.zeros((trits.shape[0], groups * st.SCALE_GROUP), dtype=np.int64)
    padded[:, :k] = trits[:, :k]
    values = np.zeros((len(q), groups * st.SCALE_GROUP), dtype=np.int64)
    values[:, :k] = q
    return np.einsum("ngk,tgk->tng", padded.reshape(len(padded), groups, -1), values.reshape(len(q), groups, -1))


def expect_exact_sums(tb, outcome, model_bad, seen_bad):
    """Log the first mismatches, (token, row, value, exact sum), then fail on any."""
    for label, bad in (("model", model_bad), ("memory", seen_bad)):
        for t, n, value, want in bad[:4]:
            tb.log.error("job %d t=%d n=%d: %s %#06x, exact sum %#06x", outcome.index, t, n, label, value, want)
    assert not model_bad, f"job {outcome.index}: {len(model_bad)} model outputs differ from the exact sums"
    assert not seen_bad, f"job {outcome.index}: {len(seen_bad)} outputs in memory differ from the exact sums"


def check_exact_groups(tb, outcome, image):
    """The model's outputs and the outputs in memory both equal the rounded exact sums."""
    d = image.desc
    trits = image.weights.trits.astype(np.int64)
    q = [token.q for token in outcome.quant]
    partials = group_partials(trits, q, d.k)
    model_bad, seen_bad = [], []
    for t in range(d.batch):
        seen = np.frombuffer(bytes(tb.mem.read(d.y_addr + t * d.y_stride, 2 * d.n)), dtype="<u2")
        model = np.concatenate([block.outputs[t] for block in outcome.blocks])
        for n in range(d.n):
            want = exact_group_output(partials[t, n], image.weights.scales[n], outcome.quant[t].scale)
            if int(model[n]) != want:
                model_bad.append((t, n, int(model[n]), want))
            if int(seen[n]) != want:
                seen_bad.append((t, n, int(seen[n]), want))
    expect_exact_sums(tb, outcome, model_bad, seen_bad)


@cocotb.test()
async def test_scale_per_group_small_term(dut):
    """A 2^-10 term between 2^40 and 2^15 terms that later cancel, K = 640 in five groups.

    The float64 sum of the terms in ascending K is exact at every step, so
    the 61-bit sum keeps the 2^-10 and y = 2^-10 (0x3a80).
    """
    tb = await start(dut, 89)
    k = 640
    token = np.zeros(k, dtype=np.uint16)
    token[1] = bf16_of(127)
    trits = np.zeros((1, k), dtype=np.int8)
    for element, trit in ((0, 1), (128, 1), (256, 1), (384, -1), (512, -1)):
        token[element] = bf16_of(1)
        trits[0, element] = trit
    scales = np.array([[0x5380, 0x4700, 0x3A80, 0x5380, 0x4700]], dtype=np.uint16)
    weights = st.WeightSet(1, k, pk.PACK_2BIT, st.SCALE_GROUP_MODE, trits, scales)
    image = tb.factory.make(1, k, pk.PACK_2BIT, st.SCALE_GROUP_MODE, weights=weights, tokens=[token])
    outcomes = await tb.run_jobs([image], check=False)
    expect_codes(outcomes, [0])
    quant = outcomes[0].quant[0]
    levels = {int(i): quant.q[i] for i in np.flatnonzero(quant.q)}
    assert quant.scale == 1 and levels == {0: 1, 1: 127, 128: 1, 256: 1, 384: 1, 512: 1}, \
        f"activation scale {quant.scale}, q {levels}"
    seen = int.from_bytes(bytes(tb.mem.read(image.desc.y_addr, 2)), "little")
    model = int(outcomes[0].blocks[0].outputs[0, 0])
    assert seen == 0x3A80, f"y = {seen:#06x}, want 0x3a80 (model {model:#06x})"
    assert model == 0x3A80, f"model y = {model:#06x}, want 0x3a80"
    await tb.check(outcomes, [image])


WIDE_TAPS = (8, 44, 100)  # elements of each 128-element group with a nonzero q
WIDE_EXPONENTS = (-60, 60)
WIDE_SPAN = 48  # exponents of one row's active groups
WIDE_DROP = (44, 53)  # from the largest term's exponent to the smallest's


def set_trit(trits, row, element, value, packing, rng):
    """Set one trit. A three-of-four group of four keeps its single zero elsewhere when the trit is nonzero."""
    trits[row, element] = value
    if packing != pk.PACK_3OF4:
        return
    base = element - element % 4
    others = [base + j for j in range(4) if base + j != element]
    trits[row, others] = rng.choice([-1, 1], size=3)
    if value:
        trits[row, others[int(rng.integers(0, 3))]] = 0


def wide_token(rng, k):
    """x = 127 at element 1, and the same small integer at each tap position of every group, so q = x."""
    values = []
    for _ in WIDE_TAPS:
        magnitude = 1 << int(rng.integers(0, 7)) if rng.random() < 0.5 else int(rng.integers(1, 127))
        values.append(magnitude if rng.random() < 0.5 else -magnitude)
    token = np.zeros(k, dtype=np.uint16)
    token[1] = bf16_of(127)
    for base in range(0, k, st.SCALE_GROUP):
        for tap, value in zip(WIDE_TAPS, values):
            if base + tap < k:
                token[base + tap] = bf16_of(value)
    return token, values


def wide_scale(rng, low=WIDE_EXPONENTS[0], high=WIDE_EXPONENTS[1]):
    exponent = int(rng.integers(low, high + 1))
    mantissa = 0 if rng.random() < 0.3 else int(rng.integers(0, 128))
    return int(rng.integers(0, 2)) << 15 | (exponent + 127) << 7 | mantissa


def wide_taps(rng, usable):
    taps = np.zeros(len(WIDE_TAPS), dtype=np.int8)
    while not taps.any():
        taps[usable] = rng.integers(-1, 2, size=len(usable))
    return taps


def cancel(taps, scales, source, target, rng):
    """Give a group the term of an earlier group with the opposite sign, by its trits or by its scale."""
    if rng.random() < 0.5:
        taps[target], scales[target] = -taps[source], scales[source]
    else:
        taps[target], scales[target] = taps[source], scales[source] ^ 0x8000


def wide_row(rng, groups, widths, tap_values):
    """Tap trits (groups, taps) and scales of one row, drawn by one of two recipes.

    Half the rows with five whole groups carry three single-tap terms and
    then the two larger ones negated, so only the smallest is left. Its
    scale exponent lies 44 to 53 below the largest one's, which puts the
    three terms past the 48 bits of an FP32 pair and, when short enough,
    still inside float64. The other rows take up to six groups with
    exponents inside a window of WIDE_SPAN, each after the first cancelling
    an earlier one with probability 0.6.
    """
    taps = np.zeros((groups, len(WIDE_TAPS)), dtype=np.int8)
    scales = np.array([wide_scale(rng) for _ in range(groups)], dtype=np.uint16)
    whole = [c for c in range(groups) if widths[c] > WIDE_TAPS[-1]]
    if len(whole) >= 5 and rng.random() < 0.5:
        chosen = np.sort(rng.choice(whole, size=5, replace=False))
        drop = int(rng.integers(WIDE_DROP[0], WIDE_DROP[1] + 1))
        step = int(rng.integers(20, drop - 19))
        top = int(rng.integers(WIDE_EXPONENTS[0] + drop, WIDE_EXPONENTS[1] + 1))
        exponents = [top, top - step, top - drop]
        order = rng.permutation(3)
        for c, level in zip(chosen[:3], order):
            taps[c, int(rng.integers(0, len(WIDE_TAPS)))] = rng.choice([-1, 1])
            scales[c] = wide_scale(rng, exponents[level], exponents[level])
        larger = [chosen[int(np.flatnonzero(order == level)[0])] for level in (0, 1)]
        for source, target in zip(rng.permutation(larger), chosen[3:]):
            cancel(taps, scales, source, target, rng)
    else:
        eligible = [c for c in range(groups) if widths[c] > WIDE_TAPS[0]]
        active = np.sort(rng.choice(eligible, size=int(rng.integers(1, min(len(eligible), 6) + 1)), replace=False))
        low = int(rng.integers(WIDE_EXPONENTS[0], WIDE_EXPONENTS[1] - WIDE_SPAN + 1))
        for c in active:
            scales[c] = wide_scale(rng, low, low + WIDE_SPAN)
            taps[c] = wide_taps(rng, [i for i, tap in enumerate(WIDE_TAPS) if tap < widths[c]])
        for position in range(1, len(active)):
            source, target = active[int(rng.integers(0, position))], active[position]
            if rng.random() < 0.6 and all(WIDE_TAPS[i] < widths[target] for i in np.flatnonzero(taps[source])):
                cancel(taps, scales, source, target, rng)
    terms = []
    for values in tap_values:
        partials = taps.astype(np.int64) @ np.asarray(values, dtype=np.int64)
        terms.append([Fraction(int(p)) * nm.bf16_value(int(s)).value for p, s in zip(partials, scales)])
    return taps, scales, terms


def wide_group_image(tb, n, k, packing, batch):
    """A per-group job with scales over 2^-60 to 2^60 on rows whose float64 sums are exact."""
    rng = tb.rng
    groups = st.ceil_div(k, st.SCALE_GROUP)
    widths = [min(st.SCALE_GROUP, k - st.SCALE_GROUP * c) for c in range(groups)]
    tokens, tap_values = zip(*[wide_token(rng, k) for _ in range(batch)])
    trits = pk.random_groups(rng, n * st.ceil_div(k, 4), packing).reshape(n, -1).copy()
    scales = np.zeros((n, groups), dtype=np.uint16)
    tries = 0
    for r in range(n):
        while True:
            tries += 1
            assert tries < 100 * n, "no exact rows drawn in 100 tries a row"
            taps, scales[r], terms = wide_row(rng, groups, widths, tap_values)
            if all(float64_exact(row_terms) for row_terms in terms):
                break
        set_trit(trits, r, 1, 0, packing, rng)
        for c in range(groups):
            for i, tap in enumerate(WIDE_TAPS):
                if tap < widths[c]:
                    set_trit(trits, r, st.SCALE_GROUP * c + tap, int(taps[c, i]), packing, rng)
    weights = st.WeightSet(n, k, packing, st.SCALE_GROUP_MODE, trits, scales)
    tb.log.info("N %d K %d packing %d batch %d: %d rows drawn for %d exact", n, k, packing, batch, tries, n)
    return tb.factory.make(n, k, packing, st.SCALE_GROUP_MODE, batch=batch, weights=weights, tokens=list(tokens))


@cocotb.test()
async def test_scale_per_group_wide_random(dut):
    """Random per-group jobs, group scales over 2^-60 to 2^60 with cancelling groups, on sparse rows.

    Every row's float64 sum of its terms in ascending K is exact, so each
    output must equal the rounded exact sum, besides the model and float64
    checks.
    """
    tb = await start(dut, 90)
    images = []
    for packing in pk.PACKINGS:
        n = int(tb.rng.integers(1, 300))
        k = int(tb.rng.integers(640, 2000))
        images.append(wide_group_image(tb, n, k, packing, int(tb.rng.integers(1, 3))))
    outcomes = await tb.run_jobs(images, check=False)
    expect_codes(outcomes, [0] * len(images))
    for outcome, image in zip(outcomes, images):
        check_exact_groups(tb, outcome, image)
    await tb.check(outcomes, images)


@cocotb.test()
async def test_batch_limits(dut):
    """B * K just over the scratchpad size rejected with code 0x05, each time followed by a job that fills it.

    The jobs that fill the scratchpad are batch 8 at K = 8,192, batch 2 at
    32,768 and batch 3 at 21,845. 65,537 is prime, so no legal BATCH and K
    give B * K = 65,537, and the smallest products over 65,536 are used.
    """
    tb = await start(dut, 89)
    fills = ((8, 8192, pk.PACK_2BIT, st.SCALE_ROW), (2, 32768, pk.PACK_5TRIT, st.SCALE_GROUP_MODE),
             (3, 21845, pk.PACK_3OF4, st.SCALE_TENSOR))
    overs = ((3, 21846), (6, 10923), (8, 8193))
    for (batch, k, packing, scale_mode), (over_batch, over_k) in zip(fills, overs):
        bad = tb.factory.make(3, 128)
        bad.desc.batch, bad.desc.k = over_batch, over_k
        bad.desc.x_stride = jb.round_up(2 * over_k, 64)
        bad.desc.y_stride = 64
        full = tb.factory.make(int(tb.rng.integers(3, 7)), k, packing, scale_mode, batch=batch)
        outcomes = await tb.run_jobs([bad, full])
        expect_codes(outcomes, [jb.ERR_BK])
        assert outcomes[0].location == 0x08
        outcomes = await resume_and_check(tb, [full])
        expect_codes(outcomes, [0])
        await tb.clear_irq()


def idle_between_jobs(array, images):
    """Cycles without a lane row between consecutive jobs, from the array entries."""
    counts = [image.desc.batch * len(lane_rows(image)) for image in images]
    assert len(array.entries) == sum(counts), \
        f"{len(array.entries)} lane rows entered the array, the jobs have {sum(counts)} over all tokens"
    gaps, end = [], 0
    for count in counts[:-1]:
        end += count
        gaps.append(array.entries[end] - array.entries[end - 1] - 1)
    return gaps


@cocotb.test()
async def test_batch_change_queued(dut):
    """Batch 1, 8, 1, 8 and 1 queued together, so the batch changes both ways between jobs."""
    tb = await start(dut, 90, w_stall=0.0, w_spread=0, w_shuffle=False)
    array = ArrayMonitor(dut) if tb.config.lanes == 96 else None
    batches = (1, 8, 1, 8, 1)
    images = [tb.factory.make(256, 1000, pk.PACKINGS[i % 3], st.SCALE_ROW, batch=batch)
              for i, batch in enumerate(batches)]
    outcomes = await tb.run_jobs(images)
    expect_codes(outcomes, [0] * len(images))
    if array is not None and array.present:
        gaps = idle_between_jobs(array, images)
        for i, idle in enumerate(gaps):
            tb.log.info("batch %d to %d: %d cycles without a lane row", batches[i], batches[i + 1], idle)
        report = ", ".join(f"{batches[i]} to {batches[i + 1]}: {idle}" for i, idle in enumerate(gaps))
        print(f"REPORT batch_change idle cycles between jobs ({report}), no requirement", flush=True)


def second_pass_gap(tb, image):
    """Edges of a job's last first-pass activation AR and of its first second-pass AR.

    Every token is read twice, so the first AR that reads a beat again starts
    the quantize pass.
    """
    d = image.desc
    low, high = d.x_addr, d.x_addr + d.batch * d.x_stride
    seen, previous = set(), None
    for edge, kind, rid, address, length in tb.monitor.events:
        if kind != "AR" or rid != 1 or not low <= address < high:
            continue
        beats = {address + 64 * i for i in range(length + 1)}
        if beats & seen:
            return previous, edge
        seen |= beats
        previous = edge
    raise AssertionError(f"job {d.tag:#x}: no activation beat was read twice")


def record_write_edge(tb, slot):
    edges = [edge for edge, kind, rid, address, _ in tb.monitor.events if kind == "AW" and address == slot]
    assert edges, f"no record write at {slot:#x}"
    return edges[-1]


def last_weight_request(tb, image):
    """Edge of the last weight AR inside a job's stream."""
    d = image.desc
    edges = [edge for (_, address, _, _), edge in zip(tb.wport.bursts, tb.wport.ar_edges)
             if d.w_addr <= address < d.w_addr + d.w_len]
    assert edges, f"job {d.tag:#x}: no weight burst requested"
    return edges[-1]


@cocotb.test()
async def test_scratchpad_wait(dut):
    """A batch-4 job at K = 4,096 queued behind a batch-8 job at K = 8,192, so it waits for scratchpad space.

    A first pair whose B * K fit together (batch 4 then batch 4) is the
    control. The first job's region is freed only after the table builder's
    last pass over its last tile, which cannot come before that tile's weight
    beats, and no beat returns earlier than the port latency after its AR.
    The waiting job's first quantize read, which writes the scratchpad, must
    therefore come after the first job's last weight AR plus the latency. The
    control must reach its quantize reads before that point, or the check
    could not tell a wait from none. The gap between the second job's absmax
    and quantize reads is reported too.
    """
    tb = await start(dut, 91)
    figures = {}
    for name, first_batch in (("control", 4), ("wait", 8)):
        first = tb.factory.make(64, 8192, pk.PACK_2BIT, st.SCALE_ROW, batch=first_batch)
        second = tb.factory.make(64, 4096, pk.PACK_5TRIT, st.SCALE_ROW, batch=4)
        slot = tb.model.slot_address(tb.model.head)
        start_events = len(tb.monitor.events)
        outcomes = await tb.run_jobs([first, second])
        expect_codes(outcomes, [0, 0])
        await tb.clear_irq()
        absmax_end, quantize_start = second_pass_gap(tb, second)
        first_done = record_write_edge(tb, slot)
        second_start = next(edge for edge, kind, rid, address, _ in tb.monitor.events[start_events:]
                            if kind == "AR" and rid == 1 and
                            second.desc.x_addr <= address < second.desc.x_addr + 4 * second.desc.x_stride)
        earliest_free = last_weight_request(tb, first) + tb.wport.latency
        figures[name] = quantize_start - absmax_end
        tb.log.info("%s: B * K %d + %d, second job reads from %d, absmax pass ends %d, quantize pass starts %d, "
                    "first job's last weight AR plus latency %d, first record written %d", name, first_batch * 8192,
                    4 * 4096, second_start, absmax_end, quantize_start, earliest_free, first_done)
        if name == "wait":
            assert quantize_start > earliest_free, \
                f"the second job's quantize reads start at {quantize_start}, before the first job's region can " \
                f"be free ({earliest_free})"
        else:
            assert quantize_start < earliest_free, \
                f"control: the second job's quantize reads start at {quantize_start}, not before the first job's " \
                f"last weight AR plus latency ({earliest_free}), so the wait check shows nothing"
    print(f"REPORT scratchpad_wait {figures['wait']} cycles from the absmax reads to the quantize reads of "
          f"the waiting job, {figures['control']} with room to spare, no requirement", flush=True)


@cocotb.test()
async def test_mixed_packings_queued(dut):
    """Every packing and scale mode back to back in one ring."""
    tb = await start(dut, 36)
    images = [tb.factory.make(100, 500, packing, scale_mode)
              for packing in pk.PACKINGS for scale_mode in st.SCALE_MODES]
    outcomes = await tb.run_jobs(images)
    expect_codes(outcomes, [0] * len(images))


@cocotb.test()
async def test_packing_batch_reorder(dut):
    """Eight jobs back to back that change packing, batch and scale mode, with RVALID withheld on 30% of cycles.

    IDs return out of order and interleave. Four of the jobs end in a packed
    tile (a slice of 128 elements or fewer), and every lane row must enter
    the array once per pass.
    """
    tb = await start(dut, 39, w_stall=0.3)
    array = array_monitor(tb)
    shapes = ((200, 1000, pk.PACK_5TRIT, st.SCALE_GROUP_MODE, 3), (300, 128, pk.PACK_3OF4, st.SCALE_ROW, 8),
              (64, 2048, pk.PACK_2BIT, st.SCALE_TENSOR, 1), (257, 484, pk.PACK_5TRIT, st.SCALE_GROUP_MODE, 5),
              (40, 4000, pk.PACK_3OF4, st.SCALE_ROW, 2), (100, 700, pk.PACK_2BIT, st.SCALE_GROUP_MODE, 8),
              (3, 129, pk.PACK_5TRIT, st.SCALE_TENSOR, 4), (256, 385, pk.PACK_3OF4, st.SCALE_GROUP_MODE, 1))
    images = [tb.factory.make(n, k, packing, scale_mode, batch=batch) for n, k, packing, scale_mode, batch in shapes]
    reordered, interleaved = tb.wport.reordered, tb.wport.interleaved
    outcomes = await tb.run_jobs(images)
    expect_codes(outcomes, [0] * len(images))
    want = sum(array_entries(tb, image) for image in images)
    assert len(array.entries) == want, f"{len(array.entries)} lane rows entered the array, the jobs have {want}"

    # the case needs responses that actually left request order
    reordered = tb.wport.reordered - reordered
    interleaved = tb.wport.interleaved - interleaved
    tb.log.info("%d weight bursts of %d returned ahead of an older burst, %d beats interleaved",
                reordered, len(tb.wport.bursts), interleaved)
    assert reordered > 0, "no weight burst returned ahead of an older one"
    assert interleaved > 0, "no weight beat was sent while another burst was part way through"


@cocotb.test()
async def test_zero_middle_token(dut):
    """Batch 3 at K = 1,000 with an all-zero middle token, per-row and per-group scales."""
    tb = await start(dut, 37)
    kinds = ["normal", "zero", "normal"]
    images = [tb.factory.make(300, 1000, pk.PACK_2BIT, st.SCALE_ROW, batch=3, act_kinds=kinds),
              tb.factory.make(100, 1000, pk.PACK_3OF4, st.SCALE_GROUP_MODE, batch=3, act_kinds=kinds)]
    outcomes = await tb.run_jobs(images)
    expect_codes(outcomes, [0, 0])
    for image in images:
        d = image.desc
        raw = tb.mem.read(d.y_addr + d.y_stride, 2 * d.n)
        middle = np.frombuffer(raw, dtype="<u2")
        assert not np.any(middle & 0x7FFF), "an output of the all-zero token is not zero"
        raw = tb.mem.read(d.y_addr, 2 * d.n)
        assert np.any(np.frombuffer(raw, dtype="<u2") & 0x7FFF), "every output of token 0 is zero"


GROUP_FLOORS = {96: {"tensor": (87, 87), "group": (80, 88)},  # (array use, port busy) in %
                24: {"tensor": (90, 20), "group": (86, 21)}}


@cocotb.test()
async def test_group_k_32768_array_idle(dut):
    """Per-group three-of-four job at K = 32,768 and N = 256 against the per-tensor job of the same shape.

    The per-group job's array use and weight port busy must each lie within
    one percentage point of the per-tensor job's. Array use counts lookups
    against LANES per job cycle, so the figure holds at either width. The
    array's idle cycles between its first and last lane row in the per-group
    job are reported too.
    """
    tb = await start(dut, 93, w_stall=0.0, w_spread=0, w_shuffle=False)
    array = array_monitor(tb)
    figures = {}
    for scale_mode in (st.SCALE_TENSOR, st.SCALE_GROUP_MODE):
        before = len(array.entries)
        image = tb.factory.make(256, 32768, pk.PACK_3OF4, scale_mode)
        outcomes = await tb.run_jobs([image])
        expect_codes(outcomes, [0])
        await tb.clear_irq()
        entries = array.entries[before:]
        want = array_entries(tb, image)
        assert len(entries) == want, f"{len(entries)} lane rows entered the array, the model's tiles give {want}"

        m = tb.measured
        use = 100 * sum(lane_rows(image)) / (m["cycles"] * tb.config.lanes)
        busy = 100 * m["beats"] / m["cycles"]
        span = entries[-1] - entries[0] + 1
        idle = span - len(entries)
        name = st.SCALE_NAMES[scale_mode]
        tb.log.info("per %s: %d job cycles, %d weight beats, array use %.2f%%, port busy %.2f%%, "
                    "%d of %d array cycles idle", name, m["cycles"], m["beats"], use, busy, idle, span)
        figures[scale_mode] = (use, busy, idle, span)

    tensor, group = figures[st.SCALE_TENSOR], figures[st.SCALE_GROUP_MODE]
    lanes = tb.config.lanes
    print(f"REPORT group_k32768 {group[2]} idle array cycles of {group[3]} ({100 * group[2] / group[3]:.1f}%) "
          f"at {lanes} lanes, no requirement", flush=True)
    report_target("group_array_use", f"{group[0]:.2f}% per group against {tensor[0]:.2f}% per tensor "
                  f"at {lanes} lanes", "within 1 percentage point")
    report_target("group_port_busy", f"{group[1]:.2f}% per group against {tensor[1]:.2f}% per tensor "
                  f"at {lanes} lanes", "within 1 percentage point")

    # The comparison is a known issue, so floors three points under the listed figures catch a collapse
    low = [f"per {name} {what} {figure[i]:.2f}% under {GROUP_FLOORS[lanes][name][i]}%"
           for name, figure in (("tensor", tensor), ("group", group))
           for i, what in ((0, "array use"), (1, "weight port busy")) if figure[i] < GROUP_FLOORS[lanes][name][i]]
    assert not low, f"array use or weight port busy under its floor: {', '.join(low)}"
    apart = [f"{what} {group[i]:.2f}% against {tensor[i]:.2f}%"
             for i, what in ((0, "array use"), (1, "weight port busy")) if abs(group[i] - tensor[i]) > 1.0]
    assert not apart, f"per-group job more than one point from the per-tensor job: {', '.join(apart)}"


# ERRORS

FULL_SHAPES = ((2, 32768), (8, 8192), (4, 16384))
BURST_BEATS = 16  # a 1 KiB weight burst


def full_job(tb, index=0, flags=jb.FLAG_IRQ):
    """A job of two rows with B * K = 65,536, which needs the whole scratchpad."""
    batch, k = FULL_SHAPES[index % len(FULL_SHAPES)]
    return tb.factory.make(2, k, pk.PACKINGS[index % 3], st.SCALE_MODES[index % 3], batch=batch, flags=flags)


async def resume_and_check(tb, images, budget=None):
    """RESUME a halted ring and check the jobs that then run, as run_jobs does."""
    await tb.clear_irq()
    await tb.write_reg(jb.REG_CTRL, 0x3)
    outcomes = tb.model.run(tb.model_mem, tb.faults)
    budget = budget or tb.cycle_budget(images)
    await tb.wait_irq(budget)
    await tb.settle(budget)
    tb.locate_write_errors(outcomes)
    await tb.check(outcomes, images)
    return outcomes


async def abort_then_resume(tb, images, code, location=None, index=0, after=None):
    """Run images, the last of which must fail with code, then the jobs after it once RESUME is written.

    The jobs after are one full-scratchpad job unless given, so every abort
    must have freed the scratchpad. Returns the outcome of the failing job.
    """
    after = after or [full_job(tb, index)]
    outcomes = await tb.run_jobs(images + after)
    expect_codes(outcomes, [0] * (len(images) - 1) + [code])
    failed = outcomes[-1]
    if location is not None:
        assert failed.location == location, f"model location {failed.location:#x}, test expects {location:#x}"
    tb.clear_faults()
    outcomes = await resume_and_check(tb, after)
    expect_codes(outcomes, [0] * len(after))
    await tb.clear_irq()
    return failed


async def resume_full(tb, queued=(), index=0, flags=jb.FLAG_IRQ):
    """After an abort, queue a full-scratchpad job behind the queued jobs while halted, then RESUME.

    The job is made only now, so the test's stimulus up to the abort does not
    change with it.
    """
    full = full_job(tb, index, flags)
    tb.clear_faults()
    tb.place(full)
    await tb.write_reg(jb.REG_RING_HEAD, tb.write_descriptors([full]))
    images = list(queued) + [full]
    outcomes = await resume_and_check(tb, images)
    expect_codes(outcomes, [0] * len(images))
    await tb.clear_irq()


@cocotb.test()
async def test_error_illegal_code(dut):
    """Two-bit code 3 in row block 1, then RESUME runs the job queued behind it and a full-scratchpad job."""
    tb = await start(dut, 41)
    bad = tb.factory.make(600, 1000)
    after = tb.factory.make(50, 500)
    d = bad.desc
    tile = st.tile_layout(d.n, d.k, d.packing, d.scale)[4]
    stream = bytearray(bad.stream)
    stream[tile.weight_start * 64 + 77] |= 0x30
    bad.stream = bytes(stream)
    outcomes = await tb.run_jobs([bad, after])
    expect_codes(outcomes, [jb.ERR_W_CODE])
    assert outcomes[0].location == d.w_addr + tile.weight_start * 64 + 77
    await resume_full(tb, [after])


@cocotb.test()
async def test_error_descriptor_field(dut):
    """K below 128 in the second of three jobs. After RESUME the third runs, then a full-scratchpad job."""
    tb = await start(dut, 42)
    images = [tb.factory.make(20, 300) for _ in range(3)]
    images[1].desc.k = 100
    outcomes = await tb.run_jobs(images)
    expect_codes(outcomes, [0, jb.ERR_K])
    assert outcomes[1].location == 0x08
    await resume_full(tb, images[2:], 1)


@cocotb.test()
async def test_error_weight_slverr(dut):
    """SLVERR on one beat in the middle of a long stream, with other bursts in flight."""
    tb = await start(dut, 43)
    image = tb.factory.make(1024, 2048)
    d = image.desc
    tiles = st.tile_layout(d.n, d.k, d.packing, d.scale)
    beat = tiles[14].weight_start + 40
    tb.faults.w_read.add(d.w_addr + 64 * beat)
    outcomes = await tb.run_jobs([image])
    expect_codes(outcomes, [jb.ERR_W_READ])
    assert [b.block for b in outcomes[0].blocks] == [0, 1]
    assert tb.wport.error_beats, "the faulted beat was never read"
    address, outstanding = tb.wport.error_beats[0]

    # At 96 lanes the decoder takes a beat per cycle, faster than the port delivers, so all 16 bursts stay
    # in flight. At 24 lanes it takes a quarter beat per cycle, so room for a burst frees every 64 cycles and
    # the bursts requested within the read latency are still waiting with the faulted one.
    if tb.config.lanes == 96:
        want = 16
    else:
        want = 1 + tb.wport.latency // (4 * BURST_BEATS)
    tb.log.info("%d bursts outstanding when the error beat returned, at least %d expected at %d lanes",
                outstanding, want, tb.config.lanes)
    assert outstanding >= want, f"only {outstanding} bursts outstanding when the error beat returned, want {want}"
    await resume_full(tb, index=2)


@cocotb.test()
async def test_error_stream_length(dut):
    """A short stream and a long one, each followed by a full-scratchpad job."""
    tb = await start(dut, 44)
    short = tb.factory.make(300, 500, w_len_delta=-3)
    good = tb.factory.make(10, 200)
    outcomes = await tb.run_jobs([short, good])
    expect_codes(outcomes, [jb.ERR_W_SHORT])
    await resume_full(tb, [good], 0)
    long = tb.factory.make(300, 500, w_len_delta=5)
    outcomes = await tb.run_jobs([long])
    expect_codes(outcomes, [jb.ERR_W_LONG])
    assert outcomes[0].location == long.desc.w_addr + len(long.stream)
    await resume_full(tb, index=1)


@cocotb.test()
async def test_error_activation(dut):
    """A NaN in token 1, then SLVERR on an activation beat, each followed by a full-scratchpad job."""
    tb = await start(dut, 45)
    image = tb.factory.make(30, 700, batch=2)
    image.tokens[1][333] = 0x7FC0
    outcomes = await tb.run_jobs([image])
    expect_codes(outcomes, [jb.ERR_X_NONFINITE])
    assert outcomes[0].location == image.desc.x_addr + image.desc.x_stride + 2 * 333
    await resume_full(tb, index=0)
    image = tb.factory.make(30, 700, batch=2)
    tb.faults.d_read.add(image.desc.x_addr + image.desc.x_stride + 128)
    outcomes = await tb.run_jobs([image])
    expect_codes(outcomes, [jb.ERR_X_READ])
    await resume_full(tb, index=1)


@cocotb.test()
async def test_error_output_write(dut):
    """SLVERR on an output write of row block 1 of three, then a full-scratchpad job."""
    tb = await start(dut, 46)
    image = tb.factory.make(700, 400)
    tb.faults.write.add(image.desc.y_addr + 512 + 128)
    outcomes = await tb.run_jobs([image])
    expect_codes(outcomes, [jb.ERR_Y_WRITE])
    assert [b.block for b in outcomes[0].blocks] == [0]
    await resume_full(tb, index=2)


@cocotb.test()
async def test_error_abort_frees_scratchpad(dut):
    """An illegal five-trit byte aborts a B * K = 65,536 job, and the next such job completes."""
    tb = await start(dut, 47)
    bad = tb.factory.make(6, 32768, pk.PACK_5TRIT, st.SCALE_ROW, batch=2)
    d = bad.desc
    tile = st.tile_layout(d.n, d.k, d.packing, d.scale)[40]
    stream = bytearray(bad.stream)
    stream[tile.weight_start * 64 + 9] = 250
    bad.stream = bytes(stream)
    good = tb.factory.make(6, 32768, pk.PACK_5TRIT, st.SCALE_ROW, batch=2)
    outcomes = await tb.run_jobs([bad, good])
    expect_codes(outcomes, [jb.ERR_W_CODE])
    outcomes = await resume_and_check(tb, [good])
    expect_codes(outcomes, [0])


@cocotb.test()
async def test_error_write_then_next_job(dut):
    """SLVERR on the last output write of a job, with a job without FENCE queued behind it.

    After RESUME the queued job runs, then a full-scratchpad job.
    """
    tb = await start(dut, 48)
    first = tb.factory.make(300, 400)
    second = tb.factory.make(20, 200)
    tb.faults.write.add(first.desc.y_addr + 2 * 299 - (2 * 299) % 64)
    outcomes = await tb.run_jobs([first, second])
    expect_codes(outcomes, [jb.ERR_Y_WRITE])
    assert [b.block for b in outcomes[0].blocks] == [0]
    await resume_full(tb, [second])


@cocotb.test()
async def test_error_write_after_resume(dut):
    """SLVERR on the last output beat of a job that runs only after RESUME, behind an illegal code.

    The record must carry the AWADDR of the burst over the faulted beat.
    """
    tb = await start(dut, 56)
    bad = tb.factory.make(50, 500)
    tile = st.tile_layout(bad.desc.n, bad.desc.k, bad.desc.packing, bad.desc.scale)[0]
    stream = bytearray(bad.stream)
    stream[tile.weight_start * 64 + 5] |= 0x30
    bad.stream = bytes(stream)
    second = tb.factory.make(300, 400)
    beat = second.desc.y_addr + 2 * 299 - (2 * 299) % 64
    tb.faults.write.add(beat)
    outcomes = await tb.run_jobs([bad, second])
    expect_codes(outcomes, [jb.ERR_W_CODE])

    outcomes = await resume_and_check(tb, [second])
    expect_codes(outcomes, [jb.ERR_Y_WRITE])
    assert [b.block for b in outcomes[0].blocks] == [0]
    tb.log.info("faulted beat %#x, record location %#x", beat, outcomes[0].location)
    await resume_full(tb, index=1)


@cocotb.test()
async def test_error_last_tile_held(dut):
    """A five-trit job whose only tile is its last: an illegal byte in row 255, then SLVERR on its last beat.

    Nothing of the row block may be written, because the block waits for its
    whole last tile.
    """
    tb = await start(dut, 53)
    for fault in ("code", "slverr"):
        image = tb.factory.make(256, 384, pk.PACK_5TRIT, st.SCALE_ROW)
        d = image.desc
        tiles = st.tile_layout(d.n, d.k, d.packing, d.scale)
        assert len(tiles) == 1
        tile = tiles[0]
        if fault == "code":
            beat, position = divmod(255 * tile.groups + 20, pk.GROUPS_PER_BEAT[pk.PACK_5TRIT])
            offset = (tile.weight_start + beat) * 64 + 4 * position // 5
            stream = bytearray(image.stream)
            stream[offset] = 247
            image.stream = bytes(stream)
            want = (jb.ERR_W_CODE, d.w_addr + offset)
        else:
            want = (jb.ERR_W_READ, d.w_addr + 64 * (tile.end - 1))
            tb.faults.w_read.add(want[1])
        first = len(tb.monitor.writes)
        outcomes = await tb.run_jobs([image])
        expect_codes(outcomes, [want[0]])
        assert outcomes[0].location == want[1] and not outcomes[0].blocks
        written = output_writes(tb, first)
        assert not written, f"{fault}: output bursts written before the error: {written[:4]}"
        await resume_full(tb, index=int(fault == "slverr"))


@cocotb.test()
async def test_error_write_holds_next_block(dut):
    """Write responses held 180 cycles and SLVERR on an output write of row block 0 of two.

    Row block 1 is decoded long before row block 0's responses return, and
    must never be written.
    """
    tb = await start(dut, 54, b_latency=180)
    image = tb.factory.make(512, 128, pk.PACK_3OF4, st.SCALE_ROW)
    d = image.desc
    tb.faults.write.add(d.y_addr + 128)
    outcomes = await tb.run_jobs([image])
    expect_codes(outcomes, [jb.ERR_Y_WRITE])
    low, high = d.y_addr + 512, d.y_addr + 1024
    late = [(address, length) for address, length in output_writes(tb)
            if address < high and address + 64 * (length + 1) > low]
    assert not late, f"row block 1 written after row block 0 failed: {late[:4]}"
    await resume_full(tb, index=1)


@cocotb.test()
async def test_error_first_in_order(dut):
    """Two errors in one job: the one earlier in the logical order is reported."""
    tb = await start(dut, 49)
    image = tb.factory.make(300, 1000)
    d = image.desc
    tile = st.tile_layout(d.n, d.k, d.packing, d.scale)[1]
    stream = bytearray(image.stream)
    stream[tile.weight_start * 64 + 3 * 64 + 10] = 0xFF
    image.stream = bytes(stream)
    tb.faults.w_read.add(d.w_addr + tile.weight_start * 64 + 12 * 64)
    outcomes = await tb.run_jobs([image])
    expect_codes(outcomes, [jb.ERR_W_CODE])
    assert outcomes[0].location == d.w_addr + tile.weight_start * 64 + 3 * 64 + 10
    await resume_full(tb, index=0)

    image = tb.factory.make(300, 1000, pk.PACK_2BIT, st.SCALE_GROUP_MODE, batch=8)
    d = image.desc
    tiles = st.tile_layout(d.n, d.k, d.packing, d.scale)
    stream = bytearray(image.stream)
    stream[tiles[1].weight_start * 64 + 5] = 0xFF
    stream[tiles[0].scale_start * 64 + 2 * 100:tiles[0].scale_start * 64 + 2 * 100 + 2] = b"\x80\x7f"
    image.stream = bytes(stream)
    outcomes = await tb.run_jobs([image])
    expect_codes(outcomes, [jb.ERR_W_SCALE])
    assert outcomes[0].location == d.w_addr + tiles[0].scale_start * 64 + 2 * 100
    await resume_full(tb, index=1)


@cocotb.test()
async def test_error_ring_access(dut):
    """SLVERR on a descriptor read, then on a completion record write, each followed by a full-scratchpad job."""
    tb = await start(dut, 52)
    images = [tb.factory.make(20, 300) for _ in range(2)]
    tb.faults.d_read.add(tb.model.slot_address(1))
    outcomes = await tb.run_jobs(images)
    expect_codes(outcomes, [0, jb.ERR_DESC_READ])
    await resume_full(tb, index=0)

    image = tb.factory.make(20, 300)
    slot = tb.model.slot_address(tb.model.head)
    tb.faults.write.add(slot)
    outcomes = await tb.run_jobs([image])
    expect_codes(outcomes, [jb.ERR_REC_WRITE])
    assert outcomes[0].location == slot
    await resume_full(tb, index=1)


@cocotb.test()
async def test_error_record_write_after_field_error(dut):
    """K below 128 with SLVERR on the job's own slot, behind a good job.

    The error record's write answers an error, so the registers report code
    0x31 at the record address. The record is written once, the slot keeps
    the descriptor, and after RESUME a full-scratchpad job runs.
    """
    tb = await start(dut, 57)
    good = tb.factory.make(20, 300)
    bad = tb.factory.make(20, 300)
    bad.desc.k = 100
    index = (tb.model.head + 1) % tb.model.slots
    slot = tb.model.slot_address(index)
    tb.faults.write.add(slot)
    first_event = len(tb.monitor.events)
    first_response = len(tb.monitor.error_responses)
    outcomes = await tb.run_jobs([good, bad])
    expect_codes(outcomes, [0, jb.ERR_REC_WRITE])
    assert outcomes[1].location == slot

    code, _ = await tb.read_reg(jb.REG_ERR_CODE)
    low, _ = await tb.read_reg(jb.REG_ERR_LOC_LO)
    high, _ = await tb.read_reg(jb.REG_ERR_LOC_HI)
    job, _ = await tb.read_reg(jb.REG_ERR_JOB)
    assert (code, high << 32 | low, job) == (jb.ERR_REC_WRITE, slot, index), \
        f"ERR_CODE {code:#x}, ERR_LOC {high << 32 | low:#x}, ERR_JOB {job}, expected 0x31 at {slot:#x}, job {index}"
    records = [event for event in tb.monitor.events[first_event:] if event[1] == "AW" and event[3] == slot]
    assert len(records) == 1 and records[0][2] == 0 and records[0][4] == 0, \
        f"writes over the failing slot: {records}, expected one single-beat record write on ID 0"
    responses = [(channel, rid, resp) for _, channel, rid, resp in tb.monitor.error_responses[first_response:]]
    assert responses == [("B", 0, jb.RESP_SLVERR)], f"error responses on m_axi_d: {responses}"
    assert bytes(tb.mem.read(slot, 64)) == bad.desc.pack(), "the failing slot no longer holds its descriptor"
    await resume_full(tb, index=2)


@cocotb.test()
async def test_error_record_write_job_behind(dut):
    """SLVERR on the record of a job that completes, with a small job already fetched behind it.

    The job behind must be stopped and nothing of it written, and the ring
    halts with code 0x31 at the record address.
    """
    tb = await start(dut, 58, slots=4)
    outcomes = await tb.run_jobs([tb.factory.make(20, 200)])
    expect_codes(outcomes, [0])
    await tb.clear_irq()
    failing = tb.factory.make(40, 300)
    behind = tb.factory.make(30, 256)
    slot = tb.model.slot_address(tb.model.head)
    tb.faults.write.add(slot)
    outcomes = await tb.run_jobs([failing, behind])
    expect_codes(outcomes, [jb.ERR_REC_WRITE])
    assert outcomes[0].location == slot
    await resume_full(tb, [behind])


@cocotb.test()
async def test_fence_chain(dut):
    """A FENCE job reads the previous job's outputs as its activations."""
    tb = await start(dut, 50)
    first = tb.factory.make(256, 300, batch=2)
    d = first.desc
    second = tb.factory.make(40, 256, batch=2, flags=jb.FLAG_IRQ | jb.FLAG_FENCE,
                             inputs_at=(d.y_addr, d.y_stride))
    outcomes = await tb.run_jobs([first, second])
    expect_codes(outcomes, [0, 0])


# RESET

@cocotb.test()
async def test_reset_mid_job(dut):
    """Reset with weight bursts outstanding, then a new job after the ring is set up again."""
    tb = await start(dut, 51)
    image = tb.factory.make(512, 2048)
    tb.place(image)
    head = tb.write_descriptors([image])
    await tb.write_reg(jb.REG_RING_HEAD, head)
    await ClockCycles(dut.clk, 3000)
    assert tb.wport.outstanding() > 0, "no weight burst outstanding at reset"
    await tb.reset()
    await tb.restart(RING_BASE, RING_SLOTS)
    images = [tb.factory.make(100, 700)]
    outcomes = await tb.run_jobs(images)
    expect_codes(outcomes, [0])


@cocotb.test()
async def test_reset_mid_output_writes(dut):
    """Reset inside an output write burst with write responses held, then a new job."""
    tb = await start(dut, 55, b_latency=40)
    image = tb.factory.make(4096, 128)
    tb.place(image)
    head = tb.write_descriptors([image])
    await tb.write_reg(jb.REG_RING_HEAD, head)

    def in_burst():
        return len(output_writes(tb)) >= 3 and int(dut.m_axi_d_wvalid.value)

    seen = await first_cycle(dut, in_burst, 40000)
    assert seen is not None, "no output write burst under way"
    samples = tb.reset_watch.low_samples
    await tb.reset()
    assert tb.reset_watch.low_samples > samples, "the reset watch never sampled rst_n low"
    await tb.restart(RING_BASE, RING_SLOTS)
    outcomes = await tb.run_jobs([tb.factory.make(300, 500)])
    expect_codes(outcomes, [0])


async def reset_then(tb, drive):
    """Reset, and call drive in the first cycle after rst_n rises."""
    dut = tb.dut
    await Timer(CLOCK_NS / 4, unit="ns")
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 8)
    dut.rst_n.value = 1
    drive()
    released = now_cycle() + 1
    tb.model.reset()
    tb.wport.flush()
    return released


@cocotb.test()
async def test_reset_first_cycle_access(dut):
    """A register write, a register read and a doorbell, each sent in the first cycle after rst_n rises."""
    tb = Testbench(dut, 56)
    await tb.reset()
    lite = LiteDriver(tb)

    released = await reset_then(tb, lambda: lite.drive_write(jb.REG_IRQ_ENABLE, 0x3))
    result = await lite.finish(write=True)
    tb.log.info("write sent at edge %d, accepted at %s", released, result["accepted"])
    assert result["write"] == tb.model.write(jb.REG_IRQ_ENABLE, 0x3)
    await tb.check_registers()

    released = await reset_then(tb, lambda: lite.drive_read(jb.REG_ID))
    result = await lite.finish(read=True)
    tb.log.info("read sent at edge %d, accepted at %s", released, result["accepted"])
    assert result["read"] == tb.model.read(jb.REG_ID), f"ID read {result['read']}"
    await tb.check_registers()

    # After reset the ring sits at address 0 with 65,536 slots, so the job goes in slot 0.
    image = tb.factory.make(40, 300)
    tb.place(image)
    head = tb.write_descriptors([image])
    released = await reset_then(tb, lambda: lite.drive_write(jb.REG_RING_HEAD, head))
    result = await lite.finish(write=True)
    tb.log.info("doorbell sent at edge %d, accepted at %s", released, result["accepted"])
    assert result["write"] == tb.model.write(jb.REG_RING_HEAD, head)
    await tb.check_registers()
    await tb.write_reg(jb.REG_IRQ_ENABLE, 0x3)
    await tb.write_reg(jb.REG_CTRL, 0x1)
    outcomes = tb.model.run(tb.model_mem, tb.faults)
    expect_codes(outcomes, [0])
    await tb.wait_irq(tb.cycle_budget([image]))
    await tb.settle(tb.cycle_budget([image]))
    await tb.check(outcomes, [image])
    assert tb.reset_watch.low_samples > 0
    assert not tb.reset_watch.violations, "; ".join(tb.reset_watch.violations[:5])


# TARGETS

PORT_BUSY_FLOORS = {96: {"port_busy": 0.85, "port_busy_stalls_per_id": 0.94},
                    24: {"port_busy": 0.20, "port_busy_stalls_per_id": 0.20}}
ENGINE_IDLE_CEILING_L24 = 36000  # 34,600 idle cycles per job listed at 24 lanes


@cocotb.test()
async def test_target_port_busy(dut):
    """Five-trit batch 1 at K = N = 2,048, 180-cycle latency, RVALID withheld on 10% of cycles.

    The target is R beats on at least 90% of job cycles, doorbell to
    interrupt. With exactly one cycle in ten withheld the 13,208 beats take
    about 14,676 cycles, and no beat comes in the 180 cycles of the first
    read's latency, so no engine passes 88.9%. A second job has each ID
    withheld on 10% of cycles on its own, with beats of different IDs
    interleaved.
    """
    tb = await start(dut, 71, w_stall=0.1, w_spread=0, w_shuffle=False)
    figures = []
    for name, per_id in (("port_busy", False), ("port_busy_stalls_per_id", True)):
        tb.wport.stall_per_id = tb.wport.shuffle = per_id
        image = tb.factory.make(2048, 2048, pk.PACK_5TRIT, st.SCALE_ROW)
        outcomes = await tb.run_jobs([image])
        expect_codes(outcomes, [0])
        await tb.clear_irq()
        m = tb.measured
        busy = m["beats"] / m["cycles"]
        tb.log.info("%s: %d job cycles, %d beats, %d stall cycles, %d engine-caused idle",
                    name, m["cycles"], m["beats"], m["stalls"], m["starved"])
        report_target(name, f"{100 * busy:.1f}% of job cycles carry an R beat", ">= 90%")
        figures.append((name, busy))

    # The target is a known issue, so floors three points under the listed figures catch a collapse
    floors = PORT_BUSY_FLOORS[tb.config.lanes]
    low = [f"{name} {100 * busy:.1f}% under {100 * floors[name]:.0f}%" for name, busy in figures if busy < floors[name]]
    assert not low, f"weight port busy under its floor: {', '.join(low)}"
    missed = [f"{name} {100 * busy:.1f}%" for name, busy in figures if busy < 0.90]
    assert not missed, f"weight port busy below 90% of job cycles: {', '.join(missed)}"


@cocotb.test()
async def test_port_engine_idle(dut):
    """The engine never idles the weight port on its own account after the first beat.

    Same job as the port target, once in order and once with ID reordering and
    beats of different IDs interleaved.
    """
    tb = await start(dut, 72, w_stall=0.1, w_spread=0, w_shuffle=False)
    idle = []
    for shuffle, spread in ((False, 0), (True, 8)):
        tb.wport.shuffle, tb.wport.spread = shuffle, spread
        image = tb.factory.make(2048, 2048, pk.PACK_5TRIT, st.SCALE_ROW)
        outcomes = await tb.run_jobs([image])
        expect_codes(outcomes, [0])
        await tb.clear_irq()
        m = tb.measured
        tb.log.info("reorder %s: busy %.4f, %d engine-caused idle cycles between beats",
                    shuffle, m["beats"] / m["cycles"], m["starved"])
        idle.append(m["starved"])
    if tb.config.lanes == 24:
        assert max(idle) <= ENGINE_IDLE_CEILING_L24, \
            f"engine-caused idle cycles {idle} over the 24-lane ceiling of {ENGINE_IDLE_CEILING_L24}"
    assert idle == [0, 0], f"cycles without a weight beat to send after the first: {idle}"


@cocotb.test()
async def test_target_batch8(dut):
    """Three-of-four at K = N = 2,048: batch 8 takes at most 8 * 1.15 times the batch-1 job cycles."""
    tb = await start(dut, 73, w_stall=0.0, w_spread=0, w_shuffle=False)
    cycles, beats = [], []
    for batch in (1, 8):
        image = tb.factory.make(2048, 2048, pk.PACK_3OF4, st.SCALE_ROW, batch=batch)
        outcomes = await tb.run_jobs([image])
        expect_codes(outcomes, [0])
        cycles.append(tb.measured["cycles"])
        beats.append(tb.measured["beats"])
        await tb.clear_irq()
    ratio = cycles[1] / (8 * cycles[0])
    tb.log.info("batch 1: %d cycles, batch 8: %d cycles, per token %.3f of batch 1, weight beats %s",
                cycles[0], cycles[1], ratio, beats)
    report_target("batch8", f"{ratio:.3f} times the batch-1 job cycles per token", "<= 1.15")
    assert beats[0] == beats[1], f"weight beats differ: {beats}"
    assert ratio <= 1.15, f"batch 8 per-token cycles are {ratio:.3f} times batch 1, target 1.15"


def lane_rows(image):
    d = image.desc
    return [groups for tile in st.tile_layout(d.n, d.k, d.packing, d.scale) for groups in st.lane_row_groups(tile)]


def array_entries(tb, image):
    """Lane rows a job sends into the array: one per pass, every token, and four quarter passes at 24 lanes."""
    quarters = {96: 1, 24: 4}[tb.config.lanes]
    return quarters * image.desc.batch * len(lane_rows(image))


def array_monitor(tb):
    array = ArrayMonitor(tb.dut)
    assert array.present, f"dut.u_lut.{ArrayMonitor.SIGNAL} is missing, so lookups cannot be counted"
    return array


@cocotb.test()
async def test_target_array_use(dut):
    """Three-of-four batch 1 at K = N = 2,048, 180-cycle latency, no stalls: lookups per job cycle."""
    tb = await start(dut, 74, w_stall=0.0, w_spread=0, w_shuffle=False)
    array = array_monitor(tb)
    assert tb.config.lanes == 96, f"the target counts lookups of 96 lanes, the build has {tb.config.lanes}"
    image = tb.factory.make(2048, 2048, pk.PACK_3OF4, st.SCALE_ROW)
    outcomes = await tb.run_jobs([image])
    expect_codes(outcomes, [0])
    groups = lane_rows(image)
    assert len(array.entries) == len(groups), \
        f"{len(array.entries)} lane rows entered the array, the model's tiles have {len(groups)}"
    cycles = tb.measured["cycles"]
    figure = sum(groups) / cycles
    tb.log.info("%d lookups in %d lane rows over %d job cycles, lane rows spread over %d cycles",
                sum(groups), len(groups), cycles, array.entries[-1] - array.entries[0] + 1)
    report_target("array_use", f"{figure:.1f} lookups per job cycle", ">= 86")
    assert figure >= 86, f"array averages {figure:.1f} lookups per job cycle, target 86"


@cocotb.test()
async def test_target_packing_change(dut):
    """Seven queued target-shape jobs whose packings run through every ordered pair of packings.

    Idle cycles are counted between the last lane row of one job and the first
    of the next. At 24 lanes each lane row enters once per quarter pass, so
    the count runs from the last quarter pass of one job to the first of the
    next. The jobs there have 512 rows instead of 2,048, because the array
    takes four times as long over each row.
    """
    tb = await start(dut, 75, w_stall=0.0, w_spread=0, w_shuffle=False)
    array = array_monitor(tb)
    order = [pk.PACK_2BIT, pk.PACK_5TRIT, pk.PACK_3OF4, pk.PACK_2BIT, pk.PACK_3OF4, pk.PACK_5TRIT, pk.PACK_2BIT]
    rows = 2048 if tb.config.lanes == 96 else 512
    images = [tb.factory.make(rows, 2048, packing, st.SCALE_ROW) for packing in order]
    outcomes = await tb.run_jobs(images)
    expect_codes(outcomes, [0] * len(images))
    counts = [array_entries(tb, image) for image in images]
    assert len(array.entries) == sum(counts), \
        f"{len(array.entries)} lane rows entered the array, the model's tiles give {sum(counts)}"
    gaps = []
    end = 0
    for i in range(len(images) - 1):
        end += counts[i]
        idle = array.entries[end] - array.entries[end - 1] - 1
        pair = f"{pk.PACKING_NAMES[order[i]]} to {pk.PACKING_NAMES[order[i + 1]]}"
        tb.log.info("%s: %d cycles without a lane row between the jobs", pair, idle)
        gaps.append((idle, pair))
    worst, pair = max(gaps)
    report_target("packing_change", f"{worst} idle cycles at worst ({pair}) at {tb.config.lanes} lanes", "<= 64")
    over = [f"{pair} {idle}" for idle, pair in gaps if idle > 64]
    assert not over, f"more than 64 idle cycles at a packing change: {', '.join(over)}"


# LONG RUNS

@cocotb.test()
async def test_long_range_ends(dut):
    """K = 32,768, N = 65,536 and batch 8 at K = 8,192. Runs with PRS_LONG=1."""
    tb = await start(dut, 61)
    images = [
        tb.factory.make(40, 32768),
        tb.factory.make(65536, 128),
        tb.factory.make(100, 8192, batch=8),
    ]
    outcomes = await tb.run_jobs(images)
    expect_codes(outcomes, [0, 0, 0])
