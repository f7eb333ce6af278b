from fractions import Fraction

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

from env import Testbench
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
    """Per-group scales spread over 2^-20 to 2^20, so the compensated sum matters."""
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
async def test_mixed_packings_queued(dut):
    """Every packing and scale mode back to back in one ring."""
    tb = await start(dut, 36)
    images = [tb.factory.make(100, 500, packing, scale_mode)
              for packing in pk.PACKINGS for scale_mode in st.SCALE_MODES]
    outcomes = await tb.run_jobs(images)
    expect_codes(outcomes, [0] * len(images))


# ERRORS

async def resume_and_check(tb, images):
    await tb.clear_irq()
    await tb.write_reg(jb.REG_CTRL, 0x3)
    outcomes = tb.model.run(tb.model_mem, tb.faults)
    budget = tb.cycle_budget(images)
    await tb.wait_irq(budget)
    await tb.settle(budget)
    await tb.check(outcomes, images)
    return outcomes


@cocotb.test()
async def test_error_illegal_code(dut):
    """Two-bit code 3 in row block 1, then RESUME runs the job queued behind it."""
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
    outcomes = await resume_and_check(tb, [after])
    expect_codes(outcomes, [0])


@cocotb.test()
async def test_error_descriptor_field(dut):
    """K below 128 in the second of three jobs."""
    tb = await start(dut, 42)
    images = [tb.factory.make(20, 300) for _ in range(3)]
    images[1].desc.k = 100
    outcomes = await tb.run_jobs(images)
    expect_codes(outcomes, [0, jb.ERR_K])
    assert outcomes[1].location == 0x08
    outcomes = await resume_and_check(tb, images[2:])
    expect_codes(outcomes, [0])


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
    assert outstanding >= 16, f"only {outstanding} bursts outstanding when the error beat returned"


@cocotb.test()
async def test_error_stream_length(dut):
    """A short stream and a long one, each followed by a good job."""
    tb = await start(dut, 44)
    short = tb.factory.make(300, 500, w_len_delta=-3)
    good = tb.factory.make(10, 200)
    outcomes = await tb.run_jobs([short, good])
    expect_codes(outcomes, [jb.ERR_W_SHORT])
    outcomes = await resume_and_check(tb, [good])
    expect_codes(outcomes, [0])
    long = tb.factory.make(300, 500, w_len_delta=5)
    outcomes = await tb.run_jobs([long])
    expect_codes(outcomes, [jb.ERR_W_LONG])


@cocotb.test()
async def test_error_activation(dut):
    """A NaN in token 1, then SLVERR on an activation beat."""
    tb = await start(dut, 45)
    image = tb.factory.make(30, 700, batch=2)
    image.tokens[1][333] = 0x7FC0
    outcomes = await tb.run_jobs([image])
    expect_codes(outcomes, [jb.ERR_X_NONFINITE])
    await tb.clear_irq()
    await tb.write_reg(jb.REG_CTRL, 0x3)
    image = tb.factory.make(30, 700, batch=2)
    tb.faults.d_read.add(image.desc.x_addr + image.desc.x_stride + 128)
    outcomes = await tb.run_jobs([image])
    expect_codes(outcomes, [jb.ERR_X_READ])


@cocotb.test()
async def test_error_output_write(dut):
    """SLVERR on an output write of row block 1 of three."""
    tb = await start(dut, 46)
    image = tb.factory.make(700, 400)
    tb.faults.write.add(image.desc.y_addr + 512 + 128)
    outcomes = await tb.run_jobs([image])
    expect_codes(outcomes, [jb.ERR_Y_WRITE])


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
    """SLVERR on the last output write of a job, with a job without FENCE queued behind it."""
    tb = await start(dut, 48)
    first = tb.factory.make(300, 400)
    second = tb.factory.make(20, 200)
    tb.faults.write.add(first.desc.y_addr + 2 * 299 - (2 * 299) % 64)
    outcomes = await tb.run_jobs([first, second])
    expect_codes(outcomes, [jb.ERR_Y_WRITE])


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
    await tb.clear_irq()
    await tb.write_reg(jb.REG_CTRL, 0x3)

    image = tb.factory.make(300, 1000, pk.PACK_2BIT, st.SCALE_GROUP_MODE, batch=8)
    d = image.desc
    tiles = st.tile_layout(d.n, d.k, d.packing, d.scale)
    stream = bytearray(image.stream)
    stream[tiles[1].weight_start * 64 + 5] = 0xFF
    stream[tiles[0].scale_start * 64 + 2 * 100:tiles[0].scale_start * 64 + 2 * 100 + 2] = b"\x80\x7f"
    image.stream = bytes(stream)
    outcomes = await tb.run_jobs([image])
    expect_codes(outcomes, [jb.ERR_W_SCALE])


@cocotb.test()
async def test_error_ring_access(dut):
    """SLVERR on a descriptor read, then on a completion record write."""
    tb = await start(dut, 52)
    images = [tb.factory.make(20, 300) for _ in range(2)]
    tb.faults.d_read.add(tb.model.slot_address(1))
    outcomes = await tb.run_jobs(images)
    expect_codes(outcomes, [0, jb.ERR_DESC_READ])
    tb.faults.d_read.clear()
    await tb.clear_irq()
    await tb.write_reg(jb.REG_CTRL, 0x3)

    image = tb.factory.make(20, 300)
    tb.faults.write.add(tb.model.slot_address(tb.model.head))
    outcomes = await tb.run_jobs([image])
    expect_codes(outcomes, [jb.ERR_REC_WRITE])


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
    for base, block in tb.mem.segs.items():
        tb.model_mem.write(base, block)
    await tb.check_registers()
    await tb.setup_ring(RING_BASE, RING_SLOTS)
    images = [tb.factory.make(100, 700)]
    outcomes = await tb.run_jobs(images)
    expect_codes(outcomes, [0])


# TARGETS

@cocotb.test()
async def test_target_port_busy(dut):
    """Five-trit batch 1 at K = N = 2,048, 180-cycle latency, RVALID withheld on 10% of cycles.

    The requirement asks for R beats on at least 90% of job cycles, doorbell to
    interrupt. The first descriptor and weight reads cost about 366 cycles, so
    the stalls alone cap the figure near 87.8%.
    """
    tb = await start(dut, 71, w_stall=0.1, w_spread=0, w_shuffle=False)
    image = tb.factory.make(2048, 2048, pk.PACK_5TRIT, st.SCALE_ROW)
    outcomes = await tb.run_jobs([image])
    expect_codes(outcomes, [0])
    m = tb.measured
    busy = m["beats"] / m["cycles"]
    ceiling = 0.9 * (m["cycles"] - 366) / m["cycles"]
    tb.log.info("port busy %.4f over %d job cycles, %d beats, %d stall cycles, %d engine-caused idle, ceiling %.4f",
                busy, m["cycles"], m["beats"], m["stalls"], m["starved"], ceiling)
    assert busy >= 0.90, f"weight port busy {busy:.4f} of job cycles, target 0.90"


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
    assert beats[0] == beats[1], f"weight beats differ: {beats}"
    assert ratio <= 1.15, f"batch 8 per-token cycles are {ratio:.3f} times batch 1, target 1.15"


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
