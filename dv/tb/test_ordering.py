import cocotb
from cocotb.triggers import ClockCycles

from env import RECORD_ID, Testbench
from prs_model import job as jb
from prs_model import packing as pk
from prs_model import stream as st

RING_BASE = 0x00_2000_0000
RING_SLOTS = 32
RESPONSE_LATENCY = 200


def overlaps(burst, spans):
    end = burst.address + 64 * (burst.length + 1)
    return any(start < end and burst.address < start + size for start, size in spans)


def token_spans(address, stride, batch, size):
    return [(address + t * stride, size) for t in range(batch)]


async def poll_ring_done(tb, last):
    """Read RING_DONE until it reaches last, so the port monitor sees each step of it."""
    while True:
        value, _ = await tb.read_reg(jb.REG_RING_DONE)
        if value == last:
            return
        await ClockCycles(tb.dut.clk, 10)


# FENCE

@cocotb.test()
async def test_fence_response_latency(dut):
    """A FENCE job on an earlier job's outputs, with every write response held 200 cycles.

    The memory model takes a write when its data arrives, so only the port
    record shows whether the FENCE job waited for the earlier jobs to
    complete: their output responses received and their records written.
    """
    tb = Testbench(dut, 301, b_latency=RESPONSE_LATENCY)
    await tb.reset()
    await tb.setup_ring(RING_BASE, RING_SLOTS)

    source = tb.factory.make(384, 300, pk.PACK_5TRIT, st.SCALE_ROW, batch=2, flags=0)
    middle = tb.factory.make(64, 256, flags=0)
    d = source.desc
    fence = tb.factory.make(40, d.n, pk.PACK_2BIT, st.SCALE_GROUP_MODE, batch=d.batch,
                            flags=jb.FLAG_IRQ | jb.FLAG_FENCE, inputs_at=(d.y_addr, d.y_stride))
    images = [source, middle, fence]
    start = tb.monitor.epoch_edges[-1]
    poller = cocotb.start_soon(poll_ring_done(tb, 3))
    outcomes = await tb.run_jobs(images)
    await poller
    assert [o.code for o in outcomes] == [0, 0, 0], f"model codes {[o.code for o in outcomes]}"

    monitor = tb.monitor
    fence_inputs = token_spans(d.y_addr, d.y_stride, d.batch, 2 * d.n)
    first_read = min(b.edge for b in monitor.read_bursts
                     if b.rid == 1 and b.edge > start and overlaps(b, fence_inputs))
    earlier = outcomes[:2]
    outputs = []
    for outcome in earlier:
        e = outcome.desc
        spans = token_spans(e.y_addr, e.y_stride, e.batch, 2 * e.n)
        outputs += [b for b in monitor.write_bursts if b.rid == 1 and b.edge > start and overlaps(b, spans)]
    records = [b for b in monitor.write_bursts if b.rid == RECORD_ID and b.edge > start
               and b.address in {o.slot_addr for o in earlier}]
    assert outputs and len(records) == 2, f"{len(outputs)} earlier output bursts and {len(records)} records seen"
    assert all(b.b_edge is not None for b in outputs + records), "an earlier write was never answered"
    held = min(b.b_edge - b.w_edge for b in outputs)
    assert held >= RESPONSE_LATENCY, f"output responses came {held} cycles after their data, not held"

    last_response = max(b.b_edge for b in outputs)
    last_record = max(b.w_edge for b in records)
    tb.log.info("FENCE job's first activation read at edge %d, earlier outputs answered by %d, "
                "records written by %d and answered by %d", first_read, last_response, last_record,
                max(b.b_edge for b in records))
    assert first_read > last_response, \
        f"FENCE job read its activations at edge {first_read}, before the earlier jobs' last output " \
        f"response at edge {last_response}"
    assert first_read > last_record, \
        f"FENCE job read its activations at edge {first_read}, before the earlier jobs' records were " \
        f"written (edge {last_record})"


# REGISTER STROBES

@cocotb.test()
async def test_register_gapped_strobes(dut):
    """Register writes whose strobes leave gaps between byte lanes, then a job on a ring set up that way."""
    tb = Testbench(dut, 302)
    await tb.reset()

    for strobe in (0b0101, 0b1010, 0b1001, 0b0110, 0b1011, 0b1101):
        await tb.write_reg(jb.REG_RING_BASE_LO, 0xFFFFFFFF)
        await tb.write_reg(jb.REG_RING_BASE_LO, 0x00000000, strobe=strobe)
        await tb.check_registers()
    for offset, value, strobe in ((jb.REG_RING_BASE_HI, 0xFFFFFFFF, 0b0101), (jb.REG_RING_BASE_HI, 0, 0b1010),
                                  (jb.REG_RING_SIZE, 0xFFFFFFFF, 0xF), (jb.REG_RING_SIZE, 0x00340012, 0b0101),
                                  (jb.REG_RING_HEAD, 0x00FF0077, 0b0101), (jb.REG_RING_HEAD, 0xFFFFFFFF, 0b1010),
                                  (jb.REG_IRQ_ENABLE, 0xFFFFFFFE, 0b1010), (jb.REG_IRQ_ENABLE, 0x00000003, 0b0000),
                                  (jb.REG_IRQ_ENABLE, 0x00030001, 0b0101), (jb.REG_CTRL, 0x00000001, 0b0100)):
        await tb.write_reg(offset, value, strobe=strobe)
        await tb.check_registers()
    await tb.write_reg(jb.REG_RING_HEAD, 0)
    for offset in (jb.REG_ID, jb.REG_RING_DONE, 0x00C):
        await tb.write_reg(offset, 0xFFFFFFFF, strobe=0b0101, expect=jb.RESP_SLVERR)
    await tb.check_registers()

    # ring base 0x30_40A0_0040 and 16 slots
    await tb.write_reg(jb.REG_RING_BASE_LO, 0x00A0_0040, strobe=0b0101)
    await tb.write_reg(jb.REG_RING_BASE_LO, 0x4000_0000, strobe=0b1010)
    await tb.write_reg(jb.REG_RING_BASE_HI, 0x0000_0030, strobe=0b0101)
    await tb.write_reg(jb.REG_RING_SIZE, 0xFF00_0010, strobe=0b1011)
    await tb.write_reg(jb.REG_IRQ_ENABLE, 0x0000_0003, strobe=0b0101)
    await tb.write_reg(jb.REG_CTRL, 0x0000_0001, strobe=0b1001)
    await tb.check_registers()
    assert (tb.model.ring_base, tb.model.ring_size) == (0x30_40A0_0040, 16), \
        f"model ring base {tb.model.ring_base:#x} size {tb.model.ring_size}"
    outcomes = await tb.run_jobs([tb.factory.make(24, 256), tb.factory.make(8, 128)])
    assert [o.code for o in outcomes] == [0, 0], f"model codes {[o.code for o in outcomes]}"
