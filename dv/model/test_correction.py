import struct
from fractions import Fraction

import ml_dtypes
import numpy as np
import pytest

from prs_model import build as bd
from prs_model import job as jb
from prs_model import numerics as nm
from prs_model import packing as pk
from prs_model import reference as rf
from prs_model import stream as st

BUILD_R = jb.Config(build_r=1)
BUILD_D = jb.Config(build_r=0)
BOTH = jb.FLAG_IRQ | jb.FLAG_AFFINE | jb.FLAG_RESIDUALS


def engine_for(mem, images, config, base=0x1000_0000, size=32):
    engine = jb.Engine(config)
    engine.write(jb.REG_RING_BASE_LO, base)
    engine.write(jb.REG_RING_SIZE, size)
    for i, image in enumerate(images):
        mem.write(engine.slot_address(i), image.desc.pack())
    engine.write(jb.REG_IRQ_ENABLE, 3)
    engine.write(jb.REG_CTRL, 1)
    engine.write(jb.REG_RING_HEAD, len(images))
    return engine


def run_images(images, factory, config=BUILD_R, faults=None):
    mem = jb.ModelMemory()
    for image in images:
        factory.place(mem, image)
    engine = engine_for(mem, images, config)
    return engine, mem, engine.run(mem, faults)


def outputs(outcome):
    return np.concatenate([b.outputs for b in outcome.blocks], axis=1)


def check_reference(outcome, image):
    y = outputs(outcome)
    sub = image.weights.head(y.shape[1])
    reference = rf.reference_outputs(sub, [t.q for t in outcome.quant], [float(t.scale) for t in outcome.quant])
    bad = rf.ulp_violations(y, reference)
    assert len(bad) == 0, f"{len(bad)} outputs more than one ulp from float64, first {bad[0]}"


def check_written(mem, outcome, image, config=BUILD_R):
    for block in outcome.blocks:
        for address, bits in jb.output_image(image.desc, config, block):
            assert mem.read(address, 2) == struct.pack("<H", bits)


def spec_entry_byte(tile, row, entry):
    """Stream byte of an entry's bit 0: beat floor(r / 7), bit 68 m + 17 e."""
    bit = 68 * (row % 7) + 17 * entry
    return tile.residual_start * 64 + (row // 7) * 64 + bit // 8


# E4M3 AND FIXED POINT

def test_e4m3_every_byte_against_ml_dtypes():
    decoded = np.arange(256, dtype=np.uint8).view(ml_dtypes.float8_e4m3fn).astype(np.float64)
    for byte in range(256):
        if np.isnan(decoded[byte]):
            assert nm.e4m3_is_nan(byte), hex(byte)
            continue
        assert not nm.e4m3_is_nan(byte), hex(byte)
        value = nm.e4m3_value(byte)
        assert value.value == Fraction(float(decoded[byte])), hex(byte)
        assert value.neg == bool(np.signbit(decoded[byte])), hex(byte)
        assert nm.e4m3_fixed(byte) == Fraction(float(decoded[byte])) * 512
    assert [b for b in range(256) if nm.e4m3_is_nan(b)] == [0x7F, 0xFF]
    assert nm.e4m3_value(0x7E).value == 448 and nm.e4m3_value(0xFE).value == -448
    assert nm.e4m3_value(0x01).value == Fraction(1, 512)
    assert nm.e4m3_value(0x80) == nm.Num(Fraction(0), True)


def test_offset_fixed_point():
    assert [nm.offset_fixed(v) for v in (0, 1, 127, 0x80, 0xFF, -128, -1)] == [0, 8, 1016, -1024, -8, -1024, -8]
    assert nm.fixed_value(nm.offset_fixed(127)) == Fraction(127, 64)


# PER-GROUP SUM

def test_group_sum_keeps_the_fraction_of_a_partial():
    """Residuals +448 at 0, +2^-9 at 1 and -448 at 128 of K = 256, unit scales, all q = 127."""
    one = nm.bf16_value(0x3F80)
    act = nm.rne(Fraction(1) * nm.INV_127)
    partials = [448 * 127 + Fraction(127, 512), -448 * 127]
    y = nm.dequant_groups(partials, [one, one], act)
    assert y == nm.to_bf16(nm.num(nm.rne(Fraction(127, 512) * act)))


def test_group_sum_is_exact_for_cancelling_partials():
    rng = np.random.default_rng(4)
    one = nm.bf16_value(0x3F80)
    for _ in range(200):
        big = Fraction(int(rng.integers(1 << 30, 1 << 33)), 512)
        small = Fraction(int(rng.integers(-511, 512)), 512)
        y = nm.dequant_groups([big, small, -big], [one, one, one], Fraction(1))
        assert y == nm.to_bf16(nm.num(nm.rne(small)) if small else nm.POS_ZERO)


# STREAM

def test_build_r_stream_places_offsets_and_residuals():
    rng = np.random.default_rng(5)
    for scale_mode in st.SCALE_MODES:
        weights = bd.make_weights(rng, 20, 900, pk.PACK_2BIT, scale_mode, affine=True, residuals={"fill": 0.7})
        data = st.encode_stream(weights, True, True, rng)
        tiles = st.tile_layout(20, 900, pk.PACK_2BIT, scale_mode, True, True)
        assert len(data) == st.layout_beats(tiles) * 64
        for tile in tiles:
            expected = weights.offset_entries(tile)
            base = tile.offset_start * 64
            assert [int(v) for v in np.frombuffer(data[base:base + len(expected)], dtype=np.int8)] == expected
            content = st.parse_tile(data, tile, pk.PACK_2BIT, True, True)
            assert content.first_error is None
            for r in range(tile.rows):
                for e in range(4):
                    index, value = (int(v) for v in weights.residuals[tile.row0 + r, tile.slice, e])
                    word = int.from_bytes(data[spec_entry_byte(tile, r, e):][:4], "little")
                    field = (word >> ((68 * (r % 7) + 17 * e) % 8)) & 0x1FFFF
                    assert (field & 0x1FF, field >> 9) == (index, value)
                    assert content.residuals[r][e] == (index, value)
        carried = [t.offset_beats > 0 for t in tiles]
        if scale_mode == st.SCALE_TENSOR:
            assert carried == [True, False, False]
        elif scale_mode == st.SCALE_ROW:
            assert carried == [False, False, True]
        else:
            assert all(carried)


def test_residual_generator_corners():
    rng = np.random.default_rng(6)
    entries = bd.make_residuals(rng, 400, 1000, fill=0.6, tail=0.3, duplicate=0.3, special=0.3)
    index, value = entries[..., 0], entries[..., 1]
    nonempty = value != 0
    assert abs(nonempty.mean() - 0.6) < 0.05
    assert not np.isin(value, [0x7F, 0xFF]).any()
    assert (index[nonempty] < 384).all()
    tail = nonempty[:, 2] & (index[:, 2] >= 1000 - 768)
    assert tail.any() and not (nonempty[:, :2] & (index[:, :2] >= 384)).any()
    same = (index[..., 1:] == index[..., :-1]) & nonempty[..., 1:] & nonempty[..., :-1]
    assert same.any()
    for corner in (0x01, 0x7E, 0x80, 0xFE):
        assert (value == corner).any()
    offsets = bd.make_offsets(rng, (2000,))
    assert offsets.min() == -128 and offsets.max() == 127


# RANDOM JOBS AGAINST THE REFERENCE

SHAPES = [(1, 128, 1), (3, 129, 2), (40, 1000, 1), (257, 500, 3), (17, 2000, 8), (5, 16448, 1)]
FLAG_SETS = {"affine": jb.FLAG_AFFINE, "residuals": jb.FLAG_RESIDUALS, "both": jb.FLAG_AFFINE | jb.FLAG_RESIDUALS}


@pytest.mark.parametrize("flag_name", FLAG_SETS)
@pytest.mark.parametrize("packing", pk.PACKINGS)
@pytest.mark.parametrize("scale_mode", st.SCALE_MODES)
def test_random_build_r_jobs_match_reference(scale_mode, packing, flag_name):
    rng = np.random.default_rng(200 + 9 * scale_mode + 3 * packing + list(FLAG_SETS).index(flag_name))
    factory = bd.JobFactory(rng, config=BUILD_R)
    flags = jb.FLAG_IRQ | FLAG_SETS[flag_name]
    images = []
    for i, (n, k, batch) in enumerate(SHAPES):
        kinds = [["normal", "mixed", "sparse", "zero"][t % 4] for t in range(batch)]
        residuals = {"fill": [0.1, 0.5, 1.0][i % 3], "tail": 0.3, "duplicate": 0.2}
        images.append(factory.make(n, k, packing, scale_mode, batch=batch, flags=flags, act_kinds=kinds,
                                   low_exp=-20, high_exp=20, residuals=residuals))
    engine, mem, outcomes = run_images(images, factory)
    assert [o.code for o in outcomes] == [0] * len(images)
    for outcome, image in zip(outcomes, images):
        check_reference(outcome, image)
        check_written(mem, outcome, image)
        assert mem.read(outcome.slot_addr, 64) == jb.record_bytes(0, image.desc.tag, 0)
    assert engine.irq_status == 1


@pytest.mark.parametrize("scale_mode", st.SCALE_MODES)
def test_flags_clear_equals_build_d(scale_mode):
    rng = np.random.default_rng(30 + scale_mode)
    factory = bd.JobFactory(rng)
    images = [factory.make(n, k, packing, scale_mode, batch=batch, low_exp=-20, high_exp=20)
              for (n, k, batch), packing in zip(SHAPES, [0, 1, 2, 0, 1, 2])]
    _, _, r_outcomes = run_images(images, factory, BUILD_R)
    _, _, d_outcomes = run_images(images, factory, BUILD_D)
    for r_outcome, d_outcome in zip(r_outcomes, d_outcomes):
        assert r_outcome.code == d_outcome.code == 0
        assert np.array_equal(outputs(r_outcome), outputs(d_outcome))


def test_build_d_rejects_affine_and_residuals():
    rng = np.random.default_rng(7)
    factory = bd.JobFactory(rng)
    for flags in (jb.FLAG_AFFINE, jb.FLAG_RESIDUALS, BOTH):
        image = factory.make(5, 200, flags=flags)
        _, _, outcomes = run_images([image], factory, BUILD_D)
        assert (outcomes[0].code, outcomes[0].location) == (jb.ERR_FLAGS, 0x03)
        _, _, outcomes = run_images([image], factory, BUILD_R)
        assert outcomes[0].code == 0


def test_cancellation_case_at_job_level():
    """The per-group cancellation case through a whole job: y is near 0.002, not 0.00195 + 2 ulps."""
    rng = np.random.default_rng(8)
    factory = bd.JobFactory(rng)
    k = 256
    weights = st.WeightSet(1, k, pk.PACK_2BIT, st.SCALE_GROUP_MODE, np.zeros((1, k), dtype=np.int8),
                           np.full((1, 2), 0x3F80, dtype=np.uint16), None,
                           np.array([[[[0, 0x7E], [1, 0x01], [128, 0xFE], [5, 0x00]]]]))
    token = np.full(k, 0x3F80, dtype=np.uint16)
    image = factory.make(1, k, pk.PACK_2BIT, st.SCALE_GROUP_MODE, flags=jb.FLAG_IRQ | jb.FLAG_RESIDUALS,
                         weights=weights, tokens=[token])
    _, _, outcomes = run_images([image], factory)
    act = nm.rne(nm.INV_127)
    want = nm.to_bf16(nm.num(nm.rne(Fraction(127, 512) * act)))
    assert int(outputs(outcomes[0])[0, 0]) == want
    check_reference(outcomes[0], image)


def test_cancelling_scales_case_at_job_level():
    """K = 640 with P = 1, 1, 1, -1, -1 and scales 2^40, 2^15, 2^-10, 2^40, 2^15
    at as = 1 gives 2^-10 in both builds."""
    rng = np.random.default_rng(10)
    factory = bd.JobFactory(rng)
    k = 640
    trits = np.zeros((1, k), dtype=np.int8)
    trits[0, [1, 129, 257, 385, 513]] = [1, 1, 1, -1, -1]
    scales = np.array([[0x5380, 0x4700, 0x3A80, 0x5380, 0x4700]], dtype=np.uint16)
    weights = st.WeightSet(1, k, pk.PACK_2BIT, st.SCALE_GROUP_MODE, trits, scales)
    token = np.zeros(k, dtype=np.uint16)
    token[0] = 0x42FE  # 127, so inv = 1 and as = 1
    token[[1, 129, 257, 385, 513]] = 0x3F80
    image = factory.make(1, k, pk.PACK_2BIT, st.SCALE_GROUP_MODE, weights=weights, tokens=[token])
    for config in (BUILD_D, BUILD_R):
        _, _, outcomes = run_images([image], factory, config)
        assert outcomes[0].code == 0
        assert outcomes[0].quant[0].scale == 1
        assert int(outputs(outcomes[0])[0, 0]) == 0x3A80
        check_reference(outcomes[0], image)


def test_tail_index_adds_zero_and_duplicates_add():
    rng = np.random.default_rng(9)
    factory = bd.JobFactory(rng)
    flags = jb.FLAG_IRQ | jb.FLAG_RESIDUALS
    base = bd.make_weights(rng, 4, 129, pk.PACK_2BIT, st.SCALE_ROW, residuals={"fill": 0.0})
    tokens = [bd.make_token(rng, 129)]

    def run_with(entries):
        weights = st.WeightSet(4, 129, base.packing, base.scale_mode, base.trits, base.scales, None, entries)
        image = factory.make(4, 129, flags=flags, weights=weights, tokens=tokens)
        _, _, outcomes = run_images([image], factory)
        assert outcomes[0].code == 0
        return outputs(outcomes[0])

    empty = np.zeros((4, 1, 4, 2), dtype=np.int64)
    tail = empty.copy()
    tail[:, 0, 0] = (129, 0x7E)
    tail[:, 0, 1] = (383, 0xFE)
    tail[:, 0, 2] = (200, 0x01)
    assert np.array_equal(run_with(tail), run_with(empty))
    twice = empty.copy()
    twice[:, 0, 1] = (17, 0x38)
    twice[:, 0, 3] = (17, 0x38)
    once = empty.copy()
    once[:, 0, 2] = (17, 0x40)
    assert np.array_equal(run_with(twice), run_with(once))
    assert not np.array_equal(run_with(once), run_with(empty))
    minus_zero = empty.copy()
    minus_zero[:, 0, 0] = (3, 0x80)
    assert np.array_equal(run_with(minus_zero), run_with(empty))


@pytest.mark.parametrize("scale_mode", st.SCALE_MODES)
def test_double_rounding_case(scale_mode):
    rng = np.random.default_rng(14)
    factory = bd.JobFactory(rng)
    weights, token, exact = bd.double_rounding_case(scale_mode)
    image = factory.make(4, 384, pk.PACK_2BIT, scale_mode, flags=jb.FLAG_IRQ | jb.FLAG_RESIDUALS,
                         weights=weights, tokens=[token])
    _, _, outcomes = run_images([image], factory)
    outcome = outcomes[0]
    assert outcome.quant[0].scale == 1 and outcome.quant[0].q[:103] == [127] * 100 + [6, 1, 3]
    sums = [nm.fixed_value(int(v)) for v in (outcome.weights[0][0] @ np.asarray(outcome.quant[0].q))]
    assert sums == exact
    assert [int(v) for v in outputs(outcome)[0]] == [0x4700, 0xC700, 0x4780, 0xC780]
    assert [nm.to_bf16(nm.num(v)) for v in exact] == [0x4701, 0xC701, 0x4781, 0xC781]
    check_reference(outcome, image)


# WORST-CASE ACCUMULATOR

@pytest.mark.parametrize("scale_mode", st.SCALE_MODES)
def test_worst_case_accumulator(scale_mode):
    """K = 32,768, every q = 127, every trit +1, offset +127/64 and four 448 residuals per row and slice."""
    rng = np.random.default_rng(10)
    factory = bd.JobFactory(rng)
    n, k = 3, 32768
    image = worst_case_image(factory, n, k, scale_mode)
    _, _, outcomes = run_images([image], factory)
    outcome = outcomes[0]
    assert outcome.code == 0 and outcome.quant[0].q == [127] * k
    weights, _ = outcome.weights[0]
    slices = st.ceil_div(k, st.SLICE_K)
    expected = k * (512 + 8 * 127) * 127 + slices * 4 * 448 * 512 * 127
    totals = weights.sum(axis=1) * 127
    assert (totals == expected).all()
    assert expected < 1 << (25 + 9)
    assert expected > 1 << (24 + 9)
    check_reference(outcome, image)


def worst_case_image(factory, n, k, scale_mode, packing=pk.PACK_2BIT):
    slices = st.ceil_div(k, st.SLICE_K)
    last_kw = k - st.SLICE_K * (slices - 1)
    trits = np.ones((n, 4 * st.ceil_div(k, 4)), dtype=np.int8)
    if packing == pk.PACK_3OF4:
        raise ValueError("three-of-four cannot hold four +1 trits")
    shape = {st.SCALE_TENSOR: (1,), st.SCALE_ROW: (n,), st.SCALE_GROUP_MODE: (n, st.ceil_div(k, 128))}[scale_mode]
    scales = np.full(shape, 0x3F80, dtype=np.uint16)
    offsets = np.full(shape, 127)
    entries = np.zeros((n, slices, 4, 2), dtype=np.int64)
    for s in range(slices):
        kw = last_kw if s == slices - 1 else st.SLICE_K
        entries[:, s, :, 0] = [0, kw // 3, 2 * kw // 3, kw - 1]
        entries[:, s, :, 1] = 0x7E
    weights = st.WeightSet(n, k, packing, scale_mode, trits, scales, offsets, entries)
    token = np.full(k, 0x3F80, dtype=np.uint16)
    return factory.make(n, k, packing, scale_mode, flags=BOTH, weights=weights, tokens=[token])


# ERRORS

def residual_error_job(seed, scale_mode=st.SCALE_ROW, n=600, k=1000):
    rng = np.random.default_rng(seed)
    factory = bd.JobFactory(rng, config=BUILD_R)
    image = factory.make(n, k, pk.PACK_2BIT, scale_mode, flags=BOTH, residuals={"fill": 0.5})
    tiles = st.tile_layout(n, k, pk.PACK_2BIT, scale_mode, True, True)
    return factory, image, tiles


def set_entry(factory, image, row, slice_index, entry, index, value):
    image.weights.residuals[row, slice_index, entry] = (index, value)
    factory.encode(image)


@pytest.mark.parametrize("code,index,value", [(0x25, 384, 0x38), (0x25, 511, 0x80), (0x26, 10, 0x7F),
                                              (0x26, 383, 0xFF), (0x25, 400, 0x7F)])
def test_residual_error_mid_job(code, index, value):
    factory, image, tiles = residual_error_job(11)
    tile = tiles[4]  # row block 1, slice 1
    set_entry(factory, image, 256 + 19, 1, 2, index, value)
    _, mem, outcomes = run_images([image], factory)
    d = image.desc
    where = d.w_addr + spec_entry_byte(tile, 19, 2)
    assert (outcomes[0].code, outcomes[0].location) == (code, where)
    assert [b.block for b in outcomes[0].blocks] == [0]
    check_reference(outcomes[0], image)
    assert mem.read(outcomes[0].slot_addr, 16) == jb.record_bytes(code, d.tag, where)[:16]


def test_residual_errors_rank_by_byte():
    factory, image, tiles = residual_error_job(12, n=40)
    tile = tiles[1]
    set_entry(factory, image, 1, 1, 0, 50, 0x7F)     # bit 68, byte 8
    set_entry(factory, image, 0, 1, 3, 450, 0x38)    # bit 51, byte 6
    _, _, outcomes = run_images([image], factory)
    assert (outcomes[0].code, outcomes[0].location) == (0x25, image.desc.w_addr + tile.residual_start * 64 + 6)
    # a residual error ranks before an illegal code in the same tile's weight part
    set_entry(factory, image, 0, 1, 3, 45, 0x38)
    stream = bytearray(image.stream)
    stream[tile.weight_start * 64] |= 0x03
    image.stream = bytes(stream)
    _, _, outcomes = run_images([image], factory)
    assert (outcomes[0].code, outcomes[0].location) == (0x26, image.desc.w_addr + tile.residual_start * 64 + 8)
    assert outcomes[0].blocks == []


def test_empty_and_padding_entries_are_not_checked():
    factory, image, tiles = residual_error_job(13, n=40)
    set_entry(factory, image, 5, 0, 1, 500, 0x00)
    _, _, outcomes = run_images([image], factory)
    assert outcomes[0].code == 0
    # rows 40 and 41 of the residual part are padding of the last beat
    tile = tiles[0]
    stream = bytearray(image.stream)
    beat = tile.residual_start * 64 + (40 // 7) * 64
    word = int.from_bytes(stream[beat:beat + 64], "little")
    for m in (40 % 7, 41 % 7):
        for e in range(4):
            word |= ((0x7F << 9) | 0x1FF) << (68 * m + 17 * e)
    stream[beat:beat + 64] = word.to_bytes(64, "little")
    image.stream = bytes(stream)
    _, _, outcomes = run_images([image], factory)
    assert outcomes[0].code == 0
