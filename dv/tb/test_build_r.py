from fractions import Fraction

import cocotb
import ml_dtypes
import numpy as np
from cocotb.triggers import ClockCycles

from env import ADDR_W, Testbench
from prs_model import build as bd
from prs_model import job as jb
from prs_model import numerics as nm
from prs_model import packing as pk
from prs_model import reference as rf
from prs_model import stream as st
from test_top import (RING_BASE, RING_SLOTS, abort_then_resume, bf16_of, expect_codes, expect_exact_sums,
                      float64_exact, full_job, resume_and_check, set_trit)

AFFINE = jb.FLAG_IRQ | jb.FLAG_AFFINE
RESIDUALS = jb.FLAG_IRQ | jb.FLAG_RESIDUALS
BOTH = jb.FLAG_IRQ | jb.FLAG_AFFINE | jb.FLAG_RESIDUALS
ONE = 0x3F80


async def start(dut, seed, slots=RING_SLOTS, **kwargs):
    tb = Testbench(dut, seed, **kwargs)
    assert tb.config.build_r == 1, "these tests need the block built with BUILD_R = 1"
    await tb.reset()
    await tb.setup_ring(RING_BASE, slots)
    return tb


def equal_token(k, value=ONE):
    """A token whose values are all equal, so every q is 127 or -127."""
    return np.full(k, value, dtype=np.uint16)


def entry_address(image, tile, row, entry):
    """Byte holding bit 0 of a residual entry: beat floor(r / 7), bit 68 m + 17 e."""
    bit = 68 * (row % 7) + 17 * entry
    return image.desc.w_addr + (tile.residual_start + row // 7) * 64 + bit // 8


# FLAGS AND SCALE GRANULARITY

async def flags_in_each_granularity(dut, seed, flags):
    tb = await start(dut, seed)
    shapes = [(300, 1000, 1), (40, 129, 2), (7, 2048, 3)]
    images = [tb.factory.make(n, k, pk.PACK_2BIT, scale_mode, batch=batch, flags=flags, low_exp=-12, high_exp=4)
              for scale_mode in st.SCALE_MODES for n, k, batch in shapes]
    outcomes = await tb.run_jobs(images)
    expect_codes(outcomes, [0] * len(images))


@cocotb.test()
async def test_r_affine(dut):
    """AFFINE alone at per tensor, per row and per group, offsets over the whole int8 range."""
    await flags_in_each_granularity(dut, 101, AFFINE)


@cocotb.test()
async def test_r_residuals(dut):
    """RESIDUALS alone at per tensor, per row and per group."""
    await flags_in_each_granularity(dut, 102, RESIDUALS)


@cocotb.test()
async def test_r_affine_and_residuals(dut):
    """AFFINE and RESIDUALS together at per tensor, per row and per group."""
    await flags_in_each_granularity(dut, 103, BOTH)


@cocotb.test()
async def test_r_offset_ends(dut):
    """Every offset at -128 and then at +127, in each granularity."""
    tb = await start(dut, 104)
    images = []
    for raw in (-128, 127):
        for scale_mode in st.SCALE_MODES:
            weights = bd.make_weights(tb.rng, 260, 800, pk.PACK_2BIT, scale_mode, affine=True)
            weights.offsets[...] = raw
            images.append(tb.factory.make(260, 800, pk.PACK_2BIT, scale_mode, flags=AFFINE, weights=weights))
    outcomes = await tb.run_jobs(images)
    expect_codes(outcomes, [0] * len(images))


# PACKINGS AND PACKED TILES

@cocotb.test()
async def test_r_packings(dut):
    """Every packing with offsets and residuals, each scale granularity."""
    tb = await start(dut, 111)
    images = [tb.factory.make(270, 900, packing, scale_mode, flags=BOTH)
              for packing in pk.PACKINGS for scale_mode in st.SCALE_MODES]
    outcomes = await tb.run_jobs(images)
    expect_codes(outcomes, [0] * len(images))


@cocotb.test()
async def test_r_packed_tiles(dut):
    """Tiles of 128 elements: K = 128 and K = 2,048, whose last slice is 128, with odd row counts."""
    tb = await start(dut, 112)
    images = []
    for k in (128, 2048):
        for scale_mode in st.SCALE_MODES:
            for n, packing in ((300, pk.PACK_2BIT), (4, pk.PACK_5TRIT), (257, pk.PACK_3OF4)):
                images.append(tb.factory.make(n, k, packing, scale_mode, flags=BOTH,
                                              residuals={"fill": 0.8, "duplicate": 0.2}))
    images.append(tb.factory.make(300, 128, pk.PACK_2BIT, st.SCALE_ROW, flags=RESIDUALS, residuals={"fill": 1.0}))
    images.append(tb.factory.make(300, 128, pk.PACK_2BIT, st.SCALE_ROW, flags=AFFINE))
    outcomes = await tb.run_jobs(images)
    expect_codes(outcomes, [0] * len(images))


# RESIDUAL CORNERS

@cocotb.test()
async def test_r_tail_index(dut):
    """Residual indices from kw to 383 in the short last slice of K = 1,000 and K = 129 add zero."""
    tb = await start(dut, 121)
    images = []
    for k in (1000, 129):
        for scale_mode in st.SCALE_MODES:
            images.append(tb.factory.make(270, k, pk.PACK_2BIT, scale_mode, flags=BOTH,
                                          residuals={"fill": 0.9, "tail": 0.5}))
    # large residuals that land only in the tail, so any of them counted shows
    weights = bd.make_weights(tb.rng, 40, 129, pk.PACK_2BIT, st.SCALE_ROW, residuals={"fill": 0.0})
    weights.residuals[:, 0, :, 0] = [129, 200, 300, 383]
    weights.residuals[:, 0, :, 1] = [0x7E, 0xFE, 0x7E, 0x77]
    images.append(tb.factory.make(40, 129, flags=RESIDUALS, weights=weights))
    outcomes = await tb.run_jobs(images)
    expect_codes(outcomes, [0] * len(images))
    assert not rf.residual_matrix(weights).any(), "the reference counts a tail residual"


@cocotb.test()
async def test_r_duplicate_residuals(dut):
    """Two or more residuals of a row on one element add, in every scale granularity."""
    tb = await start(dut, 122)
    images = []
    for scale_mode in st.SCALE_MODES:
        images.append(tb.factory.make(100, 700, pk.PACK_2BIT, scale_mode, flags=BOTH,
                                      residuals={"fill": 1.0, "duplicate": 0.7}))
    weights = bd.make_weights(tb.rng, 30, 384, pk.PACK_2BIT, st.SCALE_ROW, residuals={"fill": 0.0})
    weights.residuals[:, 0, :, 0] = np.arange(30)[:, None] * 12
    weights.residuals[:, 0, :, 1] = [0x38, 0x38, 0xB0, 0x01]
    images.append(tb.factory.make(30, 384, flags=RESIDUALS, weights=weights))
    outcomes = await tb.run_jobs(images)
    expect_codes(outcomes, [0] * len(images))


@cocotb.test()
async def test_r_e4m3_corners(dut):
    """Residuals drawn from subnormals, the smallest normals, 240, 448, -448 and -0 only."""
    tb = await start(dut, 123)
    images = [tb.factory.make(120, 1000, pk.PACK_2BIT, scale_mode, flags=RESIDUALS, batch=2,
                              residuals={"fill": 0.8, "values": bd.E4M3_SPECIALS})
              for scale_mode in st.SCALE_MODES]
    minus_zero = bd.make_weights(tb.rng, 20, 300, pk.PACK_2BIT, st.SCALE_ROW, residuals={"fill": 0.0})
    minus_zero.residuals[:, 0, :, 0] = [0, 1, 150, 299]
    minus_zero.residuals[:, 0, :, 1] = 0x80
    images.append(tb.factory.make(20, 300, flags=RESIDUALS, weights=minus_zero))
    outcomes = await tb.run_jobs(images)
    expect_codes(outcomes, [0] * len(images))


# BATCH

@cocotb.test()
async def test_r_batch(dut):
    """Batch 1, 4 and 8 with offsets and residuals, per row and per group."""
    tb = await start(dut, 131)
    images = []
    for batch in (1, 4, 8):
        kinds = ["normal", "mixed", "sparse", "zero"] * 2
        for scale_mode in (st.SCALE_ROW, st.SCALE_GROUP_MODE):
            images.append(tb.factory.make(300, 1500, pk.PACK_2BIT, scale_mode, batch=batch, flags=BOTH,
                                          act_kinds=kinds[:batch]))
    outcomes = await tb.run_jobs(images)
    expect_codes(outcomes, [0] * len(images))


@cocotb.test()
async def test_r_backpressure(dut):
    """Offsets and residuals with random ready gaps and response delays on every port, 30% of cycles."""
    tb = await start(dut, 132, backpressure=0.3, w_stall=0.3)
    images = [tb.factory.make(n, k, packing, scale_mode, batch=batch, flags=BOTH)
              for n, k, packing, scale_mode, batch in ((300, 700, pk.PACK_2BIT, st.SCALE_ROW, 2),
                                                       (17, 2048, pk.PACK_5TRIT, st.SCALE_GROUP_MODE, 1),
                                                       (256, 384, pk.PACK_3OF4, st.SCALE_TENSOR, 1),
                                                       (300, 128, pk.PACK_2BIT, st.SCALE_GROUP_MODE, 3))]
    outcomes = await tb.run_jobs(images)
    expect_codes(outcomes, [0] * len(images))


@cocotb.test()
async def test_r_random_mix(dut):
    """Random shapes, packings, granularities, batches and flags back to back, flags clear included."""
    tb = await start(dut, 133)
    rng = tb.rng
    flag_sets = [jb.FLAG_IRQ, AFFINE, RESIDUALS, BOTH]
    images = []
    for _ in range(16):
        k = int(rng.choice([128, 129, 383, 384, 385, 700, 1000, 2048, 3000]))
        n = int(rng.choice([1, 2, 3, 4, 100, 255, 256, 257, 300]))
        batch = int(rng.integers(1, 9))
        residuals = {"fill": float(rng.choice([0.1, 0.5, 1.0])), "tail": 0.3, "duplicate": 0.2}
        images.append(tb.factory.make(n, k, int(rng.integers(0, 3)), int(rng.integers(0, 3)), batch=batch,
                                      flags=int(rng.choice(flag_sets)), residuals=residuals,
                                      low_exp=-20, high_exp=20))
    outcomes = await tb.run_jobs(images)
    expect_codes(outcomes, [0] * len(images))


# RANGE ENDS

def pairing(i):
    """Packing and scale mode of case i. Over nine cases every packing meets every scale mode."""
    return pk.PACKINGS[(i + i // 3) % 3], st.SCALE_MODES[i % 3]


@cocotb.test()
async def test_r_n_one(dut):
    """N = 1 at K = 128 in batch 1, 4 and 8, every packing in every scale mode, offsets and residuals on."""
    tb = await start(dut, 181)
    images = []
    for i in range(9):
        packing, scale_mode = pairing(i)
        images.append(tb.factory.make(1, 128, packing, scale_mode, batch=(1, 4, 8)[i // 3], flags=BOTH,
                                      residuals={"fill": 0.8, "duplicate": 0.2}))
    outcomes = await tb.run_jobs(images)
    expect_codes(outcomes, [0] * len(images))


@cocotb.test()
async def test_r_n_32768(dut):
    """N = 32,768 at K = 128, offsets and residuals on: five-trit per group and three-of-four per tensor."""
    tb = await start(dut, 182)
    images = [tb.factory.make(32768, 128, pk.PACK_5TRIT, st.SCALE_GROUP_MODE, flags=BOTH),
              tb.factory.make(32768, 128, pk.PACK_3OF4, st.SCALE_TENSOR, flags=BOTH)]
    outcomes = await tb.run_jobs(images)
    expect_codes(outcomes, [0, 0])


@cocotb.test()
async def test_r_n_65536(dut):
    """N = 65,536 at K = 128, two-bit per row, offsets and residuals on."""
    tb = await start(dut, 183)
    outcomes = await tb.run_jobs([tb.factory.make(65536, 128, pk.PACK_2BIT, st.SCALE_ROW, flags=BOTH)])
    expect_codes(outcomes, [0])


@cocotb.test()
async def test_r_k_16448(dut):
    """K = 16,448 with N of 3 to 8, every packing in every scale mode, offsets and residuals on."""
    tb = await start(dut, 184)
    images = []
    for i in range(9):
        packing, scale_mode = pairing(i)
        images.append(tb.factory.make(int(tb.rng.integers(3, 9)), 16448, packing, scale_mode, flags=BOTH,
                                      residuals={"fill": 0.8, "tail": 0.3}))
    outcomes = await tb.run_jobs(images)
    expect_codes(outcomes, [0] * len(images))


@cocotb.test()
async def test_r_k_32768(dut):
    """K = 32,768 with N of 3 to 8, five-trit and three-of-four in every scale mode, offsets and residuals on.

    Two-bit at this K runs in test_r_worst_accumulator.
    """
    tb = await start(dut, 185)
    images = [tb.factory.make(int(tb.rng.integers(3, 9)), 32768, packing, scale_mode, flags=BOTH,
                              residuals={"fill": 0.8, "tail": 0.3})
              for packing in (pk.PACK_5TRIT, pk.PACK_3OF4) for scale_mode in st.SCALE_MODES]
    outcomes = await tb.run_jobs(images)
    expect_codes(outcomes, [0] * len(images))


# FENCE

@cocotb.test()
async def test_r_fence(dut):
    """A FENCE job with offsets and residuals reads the outputs of the job before it as activations."""
    tb = await start(dut, 186)
    first = tb.factory.make(300, 400, pk.PACK_5TRIT, st.SCALE_ROW, batch=3, flags=BOTH)
    d = first.desc
    second = tb.factory.make(40, 300, pk.PACK_3OF4, st.SCALE_GROUP_MODE, batch=3, flags=BOTH | jb.FLAG_FENCE,
                             inputs_at=(d.y_addr, d.y_stride))
    outcomes = await tb.run_jobs([first, second])
    expect_codes(outcomes, [0, 0])
    for t, token in enumerate(outcomes[1].quant):
        assert any(token.q), f"token {t} of the FENCE job quantized to zero"


# PER-GROUP CANCELLATION

@cocotb.test()
async def test_r_group_cancellation(dut):
    """Per-group partials that cancel, so y depends on the low part of a partial.

    Row 0 is +448 at index 0, +2^-9 at 1 and -448 at 128 of K = 256 with unit
    scales and every q = 127, which gives y near 0.002. Row 1 adds offsets
    +127/64 and -127/64 to the two groups, and row 2 leaves -2^-9 over.
    """
    tb = await start(dut, 141)
    k = 256
    trits = np.zeros((3, k), dtype=np.int8)
    scales = np.full((3, 2), ONE, dtype=np.uint16)
    offsets = np.array([[0, 0], [127, -127], [0, 0]])
    entries = np.zeros((3, 1, 4, 2), dtype=np.int64)
    entries[0, 0] = [(0, 0x7E), (1, 0x01), (128, 0xFE), (7, 0x00)]
    entries[1, 0] = [(0, 0x7E), (5, 0x01), (128, 0xFE), (0, 0x00)]
    entries[2, 0] = [(10, 0x7E), (130, 0xFE), (131, 0x81), (7, 0x00)]
    weights = st.WeightSet(3, k, pk.PACK_2BIT, st.SCALE_GROUP_MODE, trits, scales, offsets, entries)
    image = tb.factory.make(3, k, pk.PACK_2BIT, st.SCALE_GROUP_MODE, flags=BOTH, weights=weights,
                            tokens=[equal_token(k)])
    random_rows = tb.factory.make(200, 2000, pk.PACK_2BIT, st.SCALE_GROUP_MODE, flags=BOTH,
                                  low_exp=-20, high_exp=20, residuals={"fill": 0.9, "special": 0.6})
    outcomes = await tb.run_jobs([image, random_rows])
    expect_codes(outcomes, [0, 0])
    act = nm.rne(nm.INV_127)
    want = [nm.to_bf16(nm.num(nm.rne(v * act))) for v in (Fraction(127, 512), Fraction(127, 512),
                                                           -Fraction(127, 512))]
    seen = [int(v) for v in outcomes[0].blocks[0].outputs[0]]
    assert seen == want, f"model outputs {[hex(v) for v in seen]}, exact sums give {[hex(v) for v in want]}"


@cocotb.test()
async def test_r_double_rounding(dut):
    """Row sums 2^-9 past a BF16 tie: RNE_24 drops the 2^-9, then BF16 rounds the tie to even."""
    tb = await start(dut, 142)
    images = []
    for scale_mode in st.SCALE_MODES:
        weights, token, _ = bd.double_rounding_case(scale_mode)
        images.append(tb.factory.make(4, 384, pk.PACK_2BIT, scale_mode, flags=RESIDUALS, weights=weights,
                                      tokens=[token]))
    outcomes = await tb.run_jobs(images)
    expect_codes(outcomes, [0] * len(images))
    for outcome in outcomes:
        seen = [int(v) for v in outcome.blocks[0].outputs[0]]
        assert seen == [0x4700, 0xC700, 0x4780, 0xC780], f"model outputs {[hex(v) for v in seen]}"


# FLAGS CLEAR

@cocotb.test()
async def test_r_flags_clear_equals_build_d(dut):
    """Build R with AFFINE and RESIDUALS clear gives the build D outputs for the same images."""
    tb = await start(dut, 151)
    images = [tb.factory.make(300, 1000, packing, scale_mode, batch=2, low_exp=-20, high_exp=20)
              for packing in pk.PACKINGS for scale_mode in st.SCALE_MODES]
    build_d = jb.Engine(jb.Config(build_r=0, lanes=tb.config.lanes, addr_w=ADDR_W))
    d_mem = jb.ModelMemory(ADDR_W)
    for image in images:
        tb.factory.place(d_mem, image)
    outcomes = await tb.run_jobs(images)
    expect_codes(outcomes, [0] * len(images))

    build_d.write(jb.REG_RING_BASE_LO, RING_BASE)
    build_d.write(jb.REG_RING_SIZE, RING_SLOTS)
    build_d.write(jb.REG_CTRL, 1)
    for i, image in enumerate(images):
        d_mem.write(build_d.slot_address(i), image.desc.pack())
    build_d.write(jb.REG_RING_HEAD, len(images))
    d_outcomes = build_d.run(d_mem)
    expect_codes(d_outcomes, [0] * len(images))
    for outcome, d_outcome, image in zip(outcomes, d_outcomes, images):
        for block, d_block in zip(outcome.blocks, d_outcome.blocks):
            assert np.array_equal(block.outputs, d_block.outputs), f"job {outcome.index}: build R and D differ"
            for t in range(image.desc.batch):
                address = image.desc.y_addr + t * image.desc.y_stride + 2 * d_block.row0
                seen = np.frombuffer(bytes(tb.mem.read(address, 2 * d_block.rows)), dtype="<u2")
                assert np.array_equal(seen, d_block.outputs[t]), f"job {outcome.index}: block differs from build D"


# ERRORS

async def residual_error(dut, seed, index, value, code):
    """A bad entry in row block 1, slice 1 of a three-block job, then a job that must complete."""
    tb = await start(dut, seed)
    bad = tb.factory.make(600, 1000, pk.PACK_2BIT, st.SCALE_ROW, flags=BOTH, batch=2)
    after = tb.factory.make(50, 500, pk.PACK_2BIT, st.SCALE_GROUP_MODE, flags=BOTH)
    d = bad.desc
    tile = st.tile_layout(d.n, d.k, d.packing, d.scale, True, True)[4]
    bad.weights.residuals[256 + 19, 1, 2] = (index, value)
    tb.factory.encode(bad)
    outcomes = await tb.run_jobs([bad, after])
    expect_codes(outcomes, [code])
    assert outcomes[0].location == entry_address(bad, tile, 19, 2)
    assert [b.block for b in outcomes[0].blocks] == [0]
    outcomes = await resume_and_check(tb, [after])
    expect_codes(outcomes, [0])


@cocotb.test()
async def test_r_error_index(dut):
    """Residual index 384 in row block 1: block 0 is written, nothing after, and the next job completes."""
    await residual_error(dut, 161, 384, 0x38, jb.ERR_W_RES_INDEX)


@cocotb.test()
async def test_r_error_nan(dut):
    """E4M3 NaN residual in row block 1, then a job that must complete."""
    await residual_error(dut, 162, 77, 0xFF, jb.ERR_W_RES_NAN)


@cocotb.test()
async def test_r_error_index_and_nan(dut):
    """An entry with index 500 and a NaN value reports 0x25."""
    await residual_error(dut, 163, 500, 0x7F, jb.ERR_W_RES_INDEX)


@cocotb.test()
async def test_r_error_order(dut):
    """Errors in one residual beat rank by byte, and rank before an illegal code of their tile.

    The empty entry with index 511 and the NaN rows of the padding are never
    checked.
    """
    tb = await start(dut, 164)
    image = tb.factory.make(40, 1000, pk.PACK_2BIT, st.SCALE_ROW, flags=BOTH)
    d = image.desc
    tiles = st.tile_layout(d.n, d.k, d.packing, d.scale, True, True)
    image.weights.residuals[1, 1, 0] = (50, 0x7F)     # byte 8 of the beat
    image.weights.residuals[0, 1, 3] = (450, 0x38)    # byte 6
    image.weights.residuals[3, 0, 1] = (511, 0x00)
    tb.factory.encode(image)
    stream = bytearray(image.stream)
    stream[tiles[1].weight_start * 64] |= 0x03
    beat = tiles[0].residual_start * 64 + (40 // 7) * 64
    word = int.from_bytes(stream[beat:beat + 64], "little")
    for m in (40 % 7, 41 % 7):
        for e in range(4):
            word |= ((0x7F << 9) | 0x1FF) << (68 * m + 17 * e)
    stream[beat:beat + 64] = word.to_bytes(64, "little")
    image.stream = bytes(stream)
    after = tb.factory.make(20, 300, flags=BOTH)
    outcomes = await tb.run_jobs([image, after])
    expect_codes(outcomes, [jb.ERR_W_RES_INDEX])
    assert outcomes[0].location == d.w_addr + tiles[1].residual_start * 64 + 6
    assert not outcomes[0].blocks
    outcomes = await resume_and_check(tb, [after])
    expect_codes(outcomes, [0])


@cocotb.test()
async def test_r_error_edges(dut):
    """Residual errors in the first tile and in the last tile of a job.

    A NaN in row 0, entry 0 of the first tile writes nothing. Index 384 in the
    last entry of a residual beat (bits 459 to 475), in the last tile of a
    packed K = 128 job, leaves row blocks 0 and 1 written.
    """
    tb = await start(dut, 165)
    first = tb.factory.make(300, 800, pk.PACK_2BIT, st.SCALE_GROUP_MODE, flags=BOTH)
    first.weights.residuals[0, 0, 0] = (3, 0x7F)
    tb.factory.encode(first)
    outcomes = await tb.run_jobs([first])
    expect_codes(outcomes, [jb.ERR_W_RES_NAN])
    tile = st.tile_layout(300, 800, pk.PACK_2BIT, st.SCALE_GROUP_MODE, True, True)[0]
    assert outcomes[0].location == entry_address(first, tile, 0, 0) and not outcomes[0].blocks

    last = tb.factory.make(600, 128, pk.PACK_3OF4, st.SCALE_ROW, flags=BOTH, batch=2)
    last.weights.residuals[512 + 6, 0, 3] = (384, 0x38)
    tb.factory.encode(last)
    after = tb.factory.make(30, 128, pk.PACK_3OF4, st.SCALE_TENSOR, flags=BOTH)
    await tb.clear_irq()
    await tb.write_reg(jb.REG_CTRL, 0x3)
    outcomes = await tb.run_jobs([last, after])
    expect_codes(outcomes, [jb.ERR_W_RES_INDEX])
    tile = st.tile_layout(600, 128, pk.PACK_3OF4, st.SCALE_ROW, True, True)[2]
    assert outcomes[0].location == entry_address(last, tile, 6, 3) == last.desc.w_addr + tile.residual_start * 64 + 57
    assert [b.block for b in outcomes[0].blocks] == [0, 1]
    outcomes = await resume_and_check(tb, [after])
    expect_codes(outcomes, [0])


@cocotb.test()
async def test_r_error_output_write(dut):
    """SLVERR on an output write of row block 1 of three, per group with offsets and residuals.

    Row block 0 is written, nothing after it, and RESUME runs a full-scratchpad
    build R job.
    """
    tb = await start(dut, 168)
    image = tb.factory.make(700, 400, pk.PACK_2BIT, st.SCALE_GROUP_MODE, batch=2, flags=BOTH)
    d = image.desc
    tb.add_fault("write", d.y_addr + d.y_stride + 512 + 192)
    failed = await abort_then_resume(tb, [image], jb.ERR_Y_WRITE, after=[full_job(tb, 1, flags=BOTH)])
    assert [b.block for b in failed.blocks] == [0]


async def halted_job(tb, images, code):
    outcomes = await tb.run_jobs(images)
    expect_codes(outcomes, [code])
    await tb.clear_irq()
    await tb.write_reg(jb.REG_CTRL, 0x3)
    return outcomes[0]


@cocotb.test()
async def test_r_error_rank_and_length(dut):
    """Residual errors against the other weight errors, and stream lengths that count the new sub-parts.

    SLVERR on a residual beat ranks before the NaN entry it holds, a NaN scale
    ranks before a NaN residual of its tile, a stream that ends inside the
    last tile's residuals is short, and one two beats past its layout is long.
    """
    tb = await start(dut, 166)
    image = tb.factory.make(300, 500, pk.PACK_2BIT, st.SCALE_GROUP_MODE, flags=BOTH)
    d = image.desc
    tiles = st.tile_layout(d.n, d.k, d.packing, d.scale, True, True)
    image.weights.residuals[2, 1, 1] = (40, 0xFF)
    tb.factory.encode(image)
    beat = d.w_addr + tiles[1].residual_start * 64
    tb.faults.w_read.add(beat)
    outcome = await halted_job(tb, [image], jb.ERR_W_READ)
    assert outcome.location == beat and not outcome.blocks
    tb.faults.w_read.clear()

    image = tb.factory.make(300, 500, pk.PACK_2BIT, st.SCALE_GROUP_MODE, flags=BOTH)
    d = image.desc
    image.weights.residuals[2, 1, 1] = (40, 0xFF)
    image.weights.scales[9, 3] = 0x7F80
    tb.factory.encode(image)
    outcome = await halted_job(tb, [image], jb.ERR_W_SCALE)
    assert outcome.location == d.w_addr + tiles[1].scale_start * 64 + 2 * 9 * tiles[1].scale_groups

    tiles = st.tile_layout(300, 500, pk.PACK_2BIT, st.SCALE_ROW, True, True)
    short = tiles[-1].end - tiles[-1].residual_start - 2
    image = tb.factory.make(300, 500, pk.PACK_2BIT, st.SCALE_ROW, flags=BOTH, w_len_delta=-short)
    outcome = await halted_job(tb, [image], jb.ERR_W_SHORT)
    assert outcome.location == image.desc.w_addr + (tiles[-1].residual_start + 2) * 64
    assert [b.block for b in outcome.blocks] == [0]

    image = tb.factory.make(300, 500, pk.PACK_2BIT, st.SCALE_TENSOR, flags=BOTH, w_len_delta=2)
    after = tb.factory.make(30, 200, pk.PACK_5TRIT, st.SCALE_ROW, flags=BOTH)
    outcomes = await tb.run_jobs([image, after])
    expect_codes(outcomes, [jb.ERR_W_LONG])
    assert [b.block for b in outcomes[0].blocks] == [0]
    outcomes = await resume_and_check(tb, [after])
    expect_codes(outcomes, [0])


@cocotb.test()
async def test_r_reset_mid_job(dut):
    """Reset while a job with offsets and residuals runs, then new build R jobs after the ring is set up again."""
    tb = await start(dut, 167)
    image = tb.factory.make(512, 2048, pk.PACK_2BIT, st.SCALE_GROUP_MODE, flags=BOTH, batch=2)
    tb.place(image)
    head = tb.write_descriptors([image])
    await tb.write_reg(jb.REG_RING_HEAD, head)
    await ClockCycles(dut.clk, 3000)
    assert tb.wport.outstanding() > 0, "no weight burst outstanding at reset"
    await tb.reset()
    await tb.restart(RING_BASE, RING_SLOTS)
    images = [tb.factory.make(100, 700, pk.PACK_2BIT, scale_mode, flags=BOTH, batch=2) for scale_mode in st.SCALE_MODES]
    outcomes = await tb.run_jobs(images)
    expect_codes(outcomes, [0] * len(images))


# WORST-CASE ACCUMULATOR

def worst_case_image(factory, n, k, scale_mode):
    slices = st.ceil_div(k, st.SLICE_K)
    last_kw = k - st.SLICE_K * (slices - 1)
    trits = np.ones((n, 4 * st.ceil_div(k, 4)), dtype=np.int8)
    shape = {st.SCALE_TENSOR: (1,), st.SCALE_ROW: (n,), st.SCALE_GROUP_MODE: (n, st.ceil_div(k, 128))}[scale_mode]
    scales = np.full(shape, ONE, dtype=np.uint16)
    offsets = np.full(shape, 127)
    entries = np.zeros((n, slices, 4, 2), dtype=np.int64)
    for s in range(slices):
        kw = last_kw if s == slices - 1 else st.SLICE_K
        entries[:, s, :, 0] = [0, kw // 3, 2 * kw // 3, kw - 1]
        entries[:, s, :, 1] = 0x7E
    weights = st.WeightSet(n, k, pk.PACK_2BIT, scale_mode, trits, scales, offsets, entries)
    return factory.make(n, k, pk.PACK_2BIT, scale_mode, batch=2, flags=BOTH, weights=weights,
                        tokens=[equal_token(k), equal_token(k, 0xBF80)])


@cocotb.test()
async def test_r_worst_accumulator(dut):
    """K = 32,768, every q = +-127, every trit +1, offsets +127/64 and four 448 residuals per row and slice.

    |A| is just under 2^25, the most the 40-bit accumulator must hold.
    """
    tb = await start(dut, 171)
    k = 32768
    images = [worst_case_image(tb.factory, 8, k, scale_mode) for scale_mode in st.SCALE_MODES]
    outcomes = await tb.run_jobs(images)
    expect_codes(outcomes, [0] * len(images))
    slices = st.ceil_div(k, st.SLICE_K)
    exact = k * Fraction(64 + 127, 64) * 127 + slices * 4 * 448 * 127
    assert 1 << 24 < exact < 1 << 25
    for outcome in outcomes[:2]:
        assert outcome.quant[0].q == [127] * k and outcome.quant[1].q == [-127] * k
        for t, sign in ((0, 1), (1, -1)):
            act = outcome.quant[t].scale
            want = nm.to_bf16(nm.rne_num(nm.mul(nm.rne_num(nm.num(sign * exact)), nm.num(act))))
            assert (outcome.blocks[0].outputs[t] == want).all(), "model row sum is not the worst case"


# PER-GROUP SUMS OVER WIDE SCALES

WIDE_R_TAPS = (1, 8, 44, 100)  # elements of each group with a nonzero q, +-127 at the first
WIDE_R_EXPONENTS = (-60, 60)
FLOAT64_BITS = 53
UNITS = 1 << nm.FIXED_FRAC
E4M3_SMALL = bd.E4M3_NONEMPTY[(bd.E4M3_NONEMPTY & 0x7F) < 0x30]  # below 0.5, subnormals included


def wide_r_token(rng, k):
    """+-127 at the first tap of every group and small integers at the others, so q = x."""
    values = [int(rng.choice([-127, 127]))]
    for _ in WIDE_R_TAPS[1:]:
        magnitude = 1 << int(rng.integers(0, 7)) if rng.random() < 0.5 else int(rng.integers(1, 128))
        values.append(magnitude if rng.random() < 0.5 else -magnitude)
    token = np.zeros(k, dtype=np.uint16)
    for base in range(0, k, st.SCALE_GROUP):
        for tap, value in zip(WIDE_R_TAPS, values):
            if base + tap < k:
                token[base + tap] = bf16_of(value)
    return token, values


def wide_r_scale(rng, exponent, mantissa=None):
    if mantissa is None:
        mantissa = 0 if rng.random() < 0.3 else int(rng.integers(0, 128))
    return int(rng.integers(0, 2)) << 15 | (exponent + 127) << 7 | mantissa


def low_bit(value):
    return (value & -value).bit_length() - 1


class WideRow:
    """Tap trits, scales, offsets and residuals of one row, by group.

    Residuals sit on taps, at most four a slice. A group without taps has
    offset 0, so its partial is 0 whatever its scale.
    """

    def __init__(self, rng, widths, flags, tap_values):
        self.rng = rng
        self.widths = widths
        self.affine = bool(flags & jb.FLAG_AFFINE)
        self.with_residuals = bool(flags & jb.FLAG_RESIDUALS)
        self.tap_values = np.asarray(tap_values, dtype=np.int64)
        groups = len(widths)
        self.taps = np.zeros((groups, len(WIDE_R_TAPS)), dtype=np.int64)
        self.scales = np.array([wide_r_scale(rng, int(rng.integers(WIDE_R_EXPONENTS[0], WIDE_R_EXPONENTS[1] + 1)))
                                for _ in range(groups)], dtype=np.uint16)
        self.offsets = np.zeros(groups, dtype=np.int64)
        self.residuals = [[] for _ in range(groups)]  # (tap, E4M3 byte)

    def present(self, c):
        return [i for i, tap in enumerate(WIDE_R_TAPS) if tap < self.widths[c]]

    def room(self, c, exclude=None):
        """Residual entries left in the slice of group c."""
        first = 3 * (c // 3)
        used = sum(len(self.residuals[g]) for g in range(first, min(first + 3, len(self.widths))) if g != exclude)
        return st.RESIDUAL_ENTRIES - used

    def fill(self, c, single=False):
        present = self.present(c)
        self.taps[c] = 0
        if single:
            self.taps[c, int(self.rng.choice(present))] = self.rng.choice([-1, 1])
        while not self.taps[c].any():
            self.taps[c, present] = self.rng.integers(-1, 2, size=len(present))
        if self.affine:
            self.offsets[c] = self.rng.integers(-128, 128)
            pick = self.rng.random()
            if pick < 0.25:
                self.offsets[c] = (0, -128, 127)[int(pick * 12)]
        self.residuals[c] = []
        if self.with_residuals:
            count = min(int(self.rng.integers(0, 2 if single else 3)), self.room(c))
            for _ in range(count):
                pool = E4M3_SMALL if self.rng.random() < 0.6 else bd.E4M3_NONEMPTY
                self.residuals[c].append((int(self.rng.choice(present)), int(self.rng.choice(pool))))

    def cancel(self, source, target):
        """Give a later group the term of an earlier one with the opposite sign, by its contents or by its scale."""
        fits = self.room(target, exclude=target) >= len(self.residuals[source])
        if self.present(source) != self.present(target) or not fits:
            return False
        self.taps[target], self.offsets[target], self.scales[target] = \
            self.taps[source], self.offsets[source], self.scales[source]
        self.residuals[target] = list(self.residuals[source])
        if self.offsets[source] != -128 and self.rng.random() < 0.5:
            self.taps[target] = -self.taps[source]
            self.offsets[target] = -self.offsets[source]
            self.residuals[target] = [(tap, byte ^ 0x80) for tap, byte in self.residuals[source]]
        else:
            self.scales[target] ^= 0x8000
        return True

    def partials(self, c):
        """P_g of group c for every token, in units of 2^-9."""
        weights = np.zeros(len(WIDE_R_TAPS), dtype=np.int64)
        for i in self.present(c):
            weights[i] = UNITS * self.taps[c, i] + (self.offsets[c] << (nm.FIXED_FRAC - nm.OFFSET_FRAC))
        for tap, byte in self.residuals[c]:
            weights[tap] += nm.e4m3_fixed(byte)
        return self.tap_values @ weights

    def terms(self):
        """Terms P_g * ws_g of every token in ascending K, as Fractions."""
        partials = np.array([self.partials(c) for c in range(len(self.widths))]).T
        return [[Fraction(int(p), UNITS) * nm.bf16_value(int(s)).value for p, s in zip(row, self.scales)]
                for row in partials]

    def bit_range(self, c):
        """Highest and lowest set bit of P_g over the tokens, 2^-9 units as bit 0."""
        values = [abs(int(p)) for p in self.partials(c) if p]
        if not values:
            return None
        return max(v.bit_length() - 1 for v in values), min(low_bit(v) for v in values)

    def small_term(self, chosen):
        """Three terms at falling exponents, then the two larger cancelled, so only the smallest is left.

        The three terms span 45 to 53 bits from the largest term's highest
        bit to the smallest term's lowest, past the 48 bits of an FP32 pair
        and, as far as the carries allow, inside float64.
        """
        rng = self.rng
        for c in chosen[:3]:
            self.fill(c, single=True)
        order = rng.permutation(3)
        large, small = chosen[int(np.flatnonzero(order == 0)[0])], chosen[int(np.flatnonzero(order == 2)[0])]
        high, low = self.bit_range(large), self.bit_range(small)
        if high is None or low is None:
            return False
        mantissas = {c: 0 if rng.random() < 0.3 else int(rng.integers(0, 128)) for c in chosen[:3]}
        width = int(rng.integers(45, FLOAT64_BITS + 1))
        drop = width - 1 - (high[0] + 1) + (low[1] + low_bit(0x80 | mantissas[small]) - 7)
        if drop < 3 or drop > WIDE_R_EXPONENTS[1] - WIDE_R_EXPONENTS[0]:
            return False
        step = int(rng.integers(1, drop))
        top = int(rng.integers(WIDE_R_EXPONENTS[0] + drop, WIDE_R_EXPONENTS[1] + 1))
        exponents = [top, top - step, top - drop]
        for c, level in zip(chosen[:3], order):
            self.scales[c] = wide_r_scale(rng, exponents[level], mantissas[c])
        larger = [chosen[int(np.flatnonzero(order == level)[0])] for level in (0, 1)]
        return all(self.cancel(source, target) for source, target in zip(rng.permutation(larger), chosen[3:]))

    def window(self, eligible):
        """Up to six groups with exponents inside a random window.

        Each group after the first cancels an earlier one with probability 0.6.
        """
        rng = self.rng
        active = np.sort(rng.choice(eligible, size=int(rng.integers(1, min(len(eligible), 6) + 1)), replace=False))
        span = int(rng.integers(8, 49))
        low = int(rng.integers(WIDE_R_EXPONENTS[0], WIDE_R_EXPONENTS[1] - span + 1))
        for c in active:
            self.fill(c)
            self.scales[c] = wide_r_scale(rng, int(rng.integers(low, low + span + 1)))
        for position in range(1, len(active)):
            if rng.random() < 0.6:
                self.cancel(active[int(rng.integers(0, position))], active[position])
        return True

    def entries(self, k):
        """Residual entries (slices, 4, 2): the taps' residuals, then empty, zero-q and tail entries."""
        rng = self.rng
        slices = st.ceil_div(k, st.SLICE_K)
        out = np.zeros((slices, st.RESIDUAL_ENTRIES, 2), dtype=np.int64)
        for s in range(slices):
            kw = min(st.SLICE_K, k - st.SLICE_K * s)
            used = [(st.SCALE_GROUP * c + WIDE_R_TAPS[tap] - st.SLICE_K * s, byte)
                    for c in range(3 * s, min(3 * s + 3, len(self.widths))) for tap, byte in self.residuals[c]]
            while len(used) < st.RESIDUAL_ENTRIES:
                pick = rng.random()
                byte = int(rng.choice(bd.E4M3_NONEMPTY))
                if pick < 0.3 and kw < st.SLICE_K:
                    used.append((int(rng.integers(kw, st.SLICE_K)), byte))
                elif pick < 0.7:
                    index = int(rng.integers(0, kw))
                    if index % st.SCALE_GROUP not in WIDE_R_TAPS:
                        used.append((index, byte))
                else:
                    used.append((int(rng.integers(0, 512)), 0))
            out[s] = [used[e] for e in rng.permutation(st.RESIDUAL_ENTRIES)]
        return out


def wide_r_image(tb, n, k, packing, batch, flags):
    """A build R per-group job with scales over 2^-60 to 2^60 on rows whose float64 sums are exact."""
    rng = tb.rng
    groups = st.ceil_div(k, st.SCALE_GROUP)
    widths = [min(st.SCALE_GROUP, k - st.SCALE_GROUP * c) for c in range(groups)]
    tokens, tap_values = zip(*[wide_r_token(rng, k) for _ in range(batch)])
    trits = pk.random_groups(rng, n * st.ceil_div(k, 4), packing).reshape(n, -1).copy()
    scales = np.zeros((n, groups), dtype=np.uint16)
    offsets = np.zeros((n, groups), dtype=np.int64)
    entries = np.zeros((n, st.ceil_div(k, st.SLICE_K), st.RESIDUAL_ENTRIES, 2), dtype=np.int64)
    whole = [c for c in range(groups) if widths[c] > WIDE_R_TAPS[-1]]
    eligible = [c for c in range(groups) if widths[c] > WIDE_R_TAPS[0]]
    tries = small = 0
    for r in range(n):
        while True:
            tries += 1
            assert tries < 100 * n, "no exact rows drawn in 100 tries a row"
            row = WideRow(rng, widths, flags, tap_values)
            recipe_small = len(whole) >= 5 and rng.random() < 0.5
            if recipe_small:
                built = row.small_term(np.sort(rng.choice(whole, size=5, replace=False)))
            else:
                built = row.window(eligible)
            if built and all(float64_exact(terms) for terms in row.terms()):
                break
        small += recipe_small
        scales[r], offsets[r], entries[r] = row.scales, row.offsets, row.entries(k)
        for c in range(groups):
            for i in row.present(c):
                set_trit(trits, r, st.SCALE_GROUP * c + WIDE_R_TAPS[i], int(row.taps[c, i]), packing, rng)
    weights = st.WeightSet(n, k, packing, st.SCALE_GROUP_MODE, trits, scales,
                           offsets if flags & jb.FLAG_AFFINE else None,
                           entries if flags & jb.FLAG_RESIDUALS else None)
    tb.log.info("N %d K %d packing %d batch %d flags %#x: %d rows drawn for %d exact, %d with a small term left",
                n, k, packing, batch, flags, tries, n, small)
    return tb.factory.make(n, k, packing, st.SCALE_GROUP_MODE, batch=batch, flags=flags, weights=weights,
                           tokens=list(tokens))


def decoded_units(image):
    """W + o + rho of every element below K in units of 2^-9, from the weights as the stream carries them."""
    d, weights = image.desc, image.weights
    units = weights.trits[:, :d.k].astype(np.int64) * UNITS
    if d.flags & jb.FLAG_AFFINE:
        units += np.repeat(weights.offsets * (UNITS // 64), st.SCALE_GROUP, axis=1)[:, :d.k]
    if d.flags & jb.FLAG_RESIDUALS:
        index = weights.residuals[..., 0]
        value = weights.residuals[..., 1].astype(np.uint8)
        rows, slices, _ = np.indices(index.shape)
        element = st.SLICE_K * slices + index
        used = (value != 0) & (index < st.SLICE_K) & (element < d.k)
        e4m3 = value.view(ml_dtypes.float8_e4m3fn).astype(np.float64) * UNITS
        assert (e4m3[used] == np.round(e4m3[used])).all(), "an E4M3 value is not a multiple of 2^-9"
        np.add.at(units, (rows[used], element[used]), e4m3[used].astype(np.int64))
    return units


def wide_r_expected(image):
    """BF16(RNE_24(RNE_24(acc) * as)) of every output, with acc the float64 sum of P_g * ws_g in ascending K.

    The sum is checked exact at every step, so it equals the 61-bit sum. FP32
    rounding gives RNE_24 here, because every value lies in its normal range.
    """
    d = image.desc
    groups = st.ceil_div(d.k, st.SCALE_GROUP)
    units = np.zeros((d.n, groups * st.SCALE_GROUP), dtype=np.int64)
    units[:, :d.k] = decoded_units(image)
    scales = image.weights.scales.view(ml_dtypes.bfloat16).astype(np.float64)
    act_scale = np.float64(np.float32(127 * np.float64(np.float32(1 / 127))))
    want = np.zeros((d.batch, d.n), dtype=np.uint16)
    for t, token in enumerate(image.tokens):
        x = np.asarray(token, dtype=np.uint16).view(ml_dtypes.bfloat16).astype(np.float64)
        assert np.abs(x).max() == 127 and (x == np.round(x)).all(), "token is not integers with absmax 127"
        q = np.zeros(groups * st.SCALE_GROUP, dtype=np.int64)
        q[:d.k] = x
        partials = (units.reshape(d.n, groups, -1) * q.reshape(groups, -1)).sum(axis=2)
        assert (np.abs(partials) < 1 << (25 + nm.FIXED_FRAC)).all(), "a partial is outside the stated range"
        terms = partials.astype(np.float64) / UNITS * scales
        for n in range(d.n):
            exact = [Fraction(int(p), UNITS) * Fraction(float(s)) for p, s in zip(partials[n], scales[n])]
            assert [Fraction(float(v)) for v in terms[n]] == exact, f"row {n}: a term is not exact in float64"
            assert float64_exact(exact), f"t={t} row {n}: the float64 sum of the row is not exact"
        acc = np.zeros(d.n)
        for g in range(groups):
            acc = acc + terms[:, g]
        magnitude = np.abs(acc[acc != 0])
        assert ((magnitude >= 2.0 ** -100) & (magnitude < 2.0 ** 100)).all(), "a sum is outside the FP32 normal range"
        rounded = acc.astype(np.float32).astype(np.float64) * act_scale
        want[t] = rounded.astype(np.float32).astype(ml_dtypes.bfloat16).view(np.uint16)
    return want


def check_wide_r(tb, outcome, image):
    """Memory and the model against the spec's rounding of the exact sums."""
    d = image.desc
    want = wide_r_expected(image)
    model_bad, seen_bad = [], []
    for t in range(d.batch):
        x = np.asarray(image.tokens[t], dtype=np.uint16).view(ml_dtypes.bfloat16).astype(np.float64)
        assert list(outcome.quant[t].q) == [int(v) for v in x], f"job {outcome.index} t={t}: model q is not x"
        seen = np.frombuffer(bytes(tb.mem.read(d.y_addr + t * d.y_stride, 2 * d.n)), dtype="<u2")
        model = np.concatenate([block.outputs[t] for block in outcome.blocks])
        model_bad += [(t, n, int(model[n]), int(want[t, n])) for n in np.flatnonzero(model != want[t])]
        seen_bad += [(t, n, int(seen[n]), int(want[t, n])) for n in np.flatnonzero(seen != want[t])]
    expect_exact_sums(tb, outcome, model_bad, seen_bad)


@cocotb.test()
async def test_r_scale_per_group_wide(dut):
    """Per-group jobs with each set of AFFINE and RESIDUALS at batch 1 and 3, scales over 2^-60 to 2^60.

    Offsets and residuals sit on the elements with a nonzero q, groups cancel
    earlier groups, and every row's float64 sum of its terms in ascending K
    is exact, so each output must equal the rounded exact sum.
    """
    tb = await start(dut, 143)
    images = []
    for i, (flags, batch) in enumerate((f, b) for f in (jb.FLAG_IRQ, AFFINE, RESIDUALS, BOTH) for b in (1, 3)):
        n = int(tb.rng.integers(1, 600))
        k = int(tb.rng.integers(640, 2000))
        images.append(wide_r_image(tb, n, k, pk.PACKINGS[i % 3], batch, flags))
    outcomes = await tb.run_jobs(images, check=False)
    expect_codes(outcomes, [0] * len(images))
    for outcome, image in zip(outcomes, images):
        check_wide_r(tb, outcome, image)
    await tb.check(outcomes, images)
