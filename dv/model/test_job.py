import struct

import numpy as np
import pytest

from prs_model import build as bd
from prs_model import job as jb
from prs_model import packing as pk
from prs_model import reference as rf
from prs_model import stream as st

CONFIG = jb.Config()


def valid_descriptor():
    return jb.Descriptor(batch=3, packing=0, scale=1, flags=1, n=300, k=1000, tag=7,
                         w_addr=0x1000, w_len=64, x_addr=0x2000, x_stride=2048,
                         y_stride=640, y_addr=0x3000)


def ring(mem, images, factory, size=16, base=None, start=0):
    engine = jb.Engine(CONFIG)
    engine.write(jb.REG_RING_BASE_LO, (base or factory.layout.ring) & 0xFFFFFFFF)
    engine.write(jb.REG_RING_SIZE, size)
    for i, image in enumerate(images):
        mem.write(engine.slot_address(start + i), image.desc.pack())
    engine.write(jb.REG_IRQ_ENABLE, 3)
    engine.write(jb.REG_CTRL, 1)
    return engine


def check_reference(outcome, image):
    y = np.concatenate([b.outputs for b in outcome.blocks], axis=1)
    rows = y.shape[1]
    sub = st.WeightSet(rows, image.weights.k, image.weights.packing, image.weights.scale_mode,
                       image.weights.trits[:rows], image.weights.scales[:rows]
                       if image.weights.scale_mode else image.weights.scales)
    reference = rf.reference_outputs(sub, [t.q for t in outcome.quant], [float(t.scale) for t in outcome.quant])
    assert len(rf.ulp_violations(y, reference)) == 0


# DESCRIPTOR

def test_descriptor_round_trip():
    d = valid_descriptor()
    raw = d.pack()
    assert len(raw) == 64
    assert raw[0x04:0x08] == struct.pack("<I", 300)
    assert raw[0x30:0x38] == struct.pack("<Q", 0x3000)
    assert jb.Descriptor.unpack(raw) == d
    assert jb.check_descriptor(d, CONFIG) is None


BREAKS = [
    ("batch", 0, 0x02, 0x00), ("batch", 9, 0x02, 0x00), ("packing", 3, 0x06, 0x01),
    ("scale", 3, 0x07, 0x02), ("flags", 0x10, 0x08, 0x03), ("flags", 0x04, 0x08, 0x03),
    ("flags", 0x08, 0x08, 0x03), ("n", 0, 0x03, 0x04), ("n", 65537, 0x03, 0x04),
    ("k", 127, 0x04, 0x08), ("k", 32769, 0x04, 0x08), ("k", 32768, 0x05, 0x08),
    ("w_addr", 0x1020, 0x09, 0x10), ("w_addr", 1 << 40, 0x09, 0x10), ("w_len", 0, 0x0A, 0x18),
    ("w_len", 100, 0x0A, 0x18), ("reserved0", 1, 0x0F, 0x1C), ("x_addr", 0x2001, 0x0B, 0x20),
    ("x_stride", 1984, 0x0C, 0x28), ("x_stride", 2049, 0x0C, 0x28), ("y_stride", 576, 0x0E, 0x2C),
    ("y_addr", 0x3040 | (1 << 40), 0x0D, 0x30), ("reserved1", 1 << 63, 0x0F, 0x38),
]


@pytest.mark.parametrize("name,value,code,offset", BREAKS)
def test_descriptor_single_field(name, value, code, offset):
    d = valid_descriptor()
    setattr(d, name, value)
    assert jb.check_descriptor(d, CONFIG) == (code, offset)


def test_descriptor_checks_in_offset_order():
    for first in range(len(BREAKS)):
        for second in range(first + 1, len(BREAKS)):
            a, b = BREAKS[first], BREAKS[second]
            if a[0] == b[0] or a[3] >= b[3]:
                continue
            d = valid_descriptor()
            setattr(d, a[0], a[1])
            setattr(d, b[0], b[1])
            assert jb.check_descriptor(d, CONFIG) == (a[2], a[3])


def test_batch_one_allows_any_stride():
    d = valid_descriptor()
    d.batch, d.x_stride, d.y_stride = 1, 0, 64
    assert jb.check_descriptor(d, CONFIG) is None


def test_build_r_accepts_affine():
    d = valid_descriptor()
    d.flags = 0x0C
    assert jb.check_descriptor(d, jb.Config(build_r=1)) is None


# LAYOUT

def test_layout_sizes():
    tiles = st.tile_layout(257, 1000, pk.PACK_2BIT, st.SCALE_ROW)
    assert [(t.block, t.slice, t.rows, t.kw) for t in tiles] == [
        (0, 0, 256, 384), (0, 1, 256, 384), (0, 2, 256, 232),
        (1, 0, 1, 384), (1, 1, 1, 384), (1, 2, 1, 232)]
    assert [t.scale_beats for t in tiles] == [0, 0, 8, 0, 0, 1]
    assert [t.weight_beats for t in tiles] == [384, 384, 232, 2, 2, 1]
    groups = st.tile_layout(3, 129, pk.PACK_3OF4, st.SCALE_GROUP_MODE)
    assert groups[0].entries == 6 and groups[0].weight_beats == 2
    tensor = st.tile_layout(600, 800, pk.PACK_5TRIT, st.SCALE_TENSOR)
    assert [t.scale_beats for t in tensor] == [1, 0, 0, 0, 0, 0, 0, 0, 0]


def test_build_r_metadata_layout():
    tiles = st.tile_layout(20, 500, pk.PACK_2BIT, st.SCALE_GROUP_MODE, affine=True, residuals=True)
    first = tiles[0]
    assert (first.scale_beats, first.offset_beats, first.residual_beats) == (2, 1, 3)


# RANDOM JOBS AGAINST THE REFERENCE

SHAPES = [(1, 128, 1), (3, 129, 2), (40, 1000, 1), (257, 500, 3), (17, 2000, 8), (5, 16448, 1)]


@pytest.mark.parametrize("packing", pk.PACKINGS)
@pytest.mark.parametrize("scale_mode", st.SCALE_MODES)
def test_random_jobs_match_reference(packing, scale_mode):
    rng = np.random.default_rng(100 + 3 * packing + scale_mode)
    factory = bd.JobFactory(rng)
    mem = jb.ModelMemory()
    images = []
    for n, k, batch in SHAPES:
        kinds = [["normal", "mixed", "sparse", "zero"][t % 4] for t in range(batch)]
        image = factory.make(n, k, packing, scale_mode, batch=batch, act_kinds=kinds, low_exp=-20, high_exp=20)
        factory.place(mem, image)
        images.append(image)
    engine = ring(mem, images, factory)
    engine.write(jb.REG_RING_HEAD, len(images))
    outcomes = engine.run(mem)
    assert [o.code for o in outcomes] == [0] * len(images)
    for outcome, image in zip(outcomes, images):
        check_reference(outcome, image)
        assert mem.read(outcome.slot_addr, 64) == jb.record_bytes(0, image.desc.tag, 0)
        for block in outcome.blocks:
            for address, bits in jb.output_image(image.desc, CONFIG, block):
                assert mem.read(address, 2) == struct.pack("<H", bits)
    assert engine.read(jb.REG_RING_DONE)[0] == len(images)
    assert engine.read(jb.REG_STATUS)[0] == 0
    assert engine.irq_status == 1


# ERRORS

def single_job(rng_seed=1, n=300, k=1000, packing=pk.PACK_2BIT, scale_mode=st.SCALE_ROW, **kwargs):
    rng = np.random.default_rng(rng_seed)
    factory = bd.JobFactory(rng)
    mem = jb.ModelMemory()
    image = factory.make(n, k, packing, scale_mode, **kwargs)
    factory.place(mem, image)
    return factory, mem, image


def run_one(factory, mem, image, faults=None):
    engine = ring(mem, [image], factory)
    engine.write(jb.REG_RING_HEAD, 1)
    return engine, engine.run(mem, faults)[0]


def test_illegal_code_mid_job():
    factory, mem, image = single_job()
    d = image.desc
    tiles = st.tile_layout(d.n, d.k, d.packing, d.scale)
    tile = tiles[4]  # row block 1, slice 1
    where = d.w_addr + tile.weight_start * 64 + 5
    mem.write(where, bytes([0xC0]))
    engine, outcome = run_one(factory, mem, image)
    assert (outcome.code, outcome.location) == (jb.ERR_W_CODE, where)
    assert [b.block for b in outcome.blocks] == [0]
    assert engine.halted and engine.err_job == 0 and engine.irq_status == 2
    assert mem.read(outcome.slot_addr, 16) == jb.record_bytes(0x21, d.tag, where)[:16]


def test_axi_error_ranks_before_content_of_its_beat():
    factory, mem, image = single_job()
    d = image.desc
    tile = st.tile_layout(d.n, d.k, d.packing, d.scale)[1]
    beat = d.w_addr + tile.weight_start * 64 + 64
    mem.write(beat + 3, bytes([0xFF]))
    faults = jb.Faults(w_read={beat, beat + 64})
    _, outcome = run_one(factory, mem, image, faults)
    assert (outcome.code, outcome.location) == (jb.ERR_W_READ, beat)
    mem.write(beat - 64 + 60, bytes([0xFF]))
    _, outcome = run_one(factory, mem, image, faults)
    assert (outcome.code, outcome.location) == (jb.ERR_W_CODE, beat - 4)


def test_short_and_long_streams():
    factory, mem, image = single_job(w_len_delta=-1)
    _, outcome = run_one(factory, mem, image)
    d = image.desc
    assert (outcome.code, outcome.location) == (jb.ERR_W_SHORT, d.w_addr + d.w_len)
    assert [b.block for b in outcome.blocks] == [0]

    factory, mem, image = single_job(w_len_delta=2)
    _, outcome = run_one(factory, mem, image)
    d = image.desc
    assert (outcome.code, outcome.location) == (jb.ERR_W_LONG, d.w_addr + d.w_len - 128)
    assert [b.block for b in outcome.blocks] == [0]


def test_short_stream_at_block_boundary_writes_the_block():
    factory, mem, image = single_job()
    d = image.desc
    tiles = st.tile_layout(d.n, d.k, d.packing, d.scale)
    d.w_len = tiles[2].end * 64
    _, outcome = run_one(factory, mem, image)
    assert outcome.code == jb.ERR_W_SHORT
    assert [b.block for b in outcome.blocks] == [0]


def test_nonfinite_scale_and_padding_scale():
    factory, mem, image = single_job(n=40)
    d = image.desc
    tile = st.tile_layout(d.n, d.k, d.packing, d.scale)[-1]
    base = d.w_addr + tile.scale_start * 64
    mem.write(base + 2 * 45, struct.pack("<H", 0x7FC1))
    _, outcome = run_one(factory, mem, image)
    assert outcome.code == 0
    mem.write(base + 2 * 39, struct.pack("<H", 0xFF80))
    _, outcome = run_one(factory, mem, image)
    assert (outcome.code, outcome.location) == (jb.ERR_W_SCALE, base + 78)


def test_activation_errors_in_address_order():
    factory, mem, image = single_job(batch=2)
    d = image.desc
    nan_at = d.x_addr + d.x_stride + 2 * 70
    mem.write(nan_at, struct.pack("<H", 0x7FC0))
    faults = jb.Faults(d_read={d.x_addr + d.x_stride + 192})
    _, outcome = run_one(factory, mem, image, faults)
    assert (outcome.code, outcome.location) == (jb.ERR_X_NONFINITE, nan_at)
    faults = jb.Faults(d_read={d.x_addr + d.x_stride + 64})
    _, outcome = run_one(factory, mem, image, faults)
    assert (outcome.code, outcome.location) == (jb.ERR_X_READ, d.x_addr + d.x_stride + 64)
    assert outcome.blocks == []


def test_output_write_error_stops_later_blocks():
    factory, mem, image = single_job(n=600)
    d = image.desc
    faults = jb.Faults(write={d.y_addr + 512 + 64})
    _, outcome = run_one(factory, mem, image, faults)
    assert outcome.code == jb.ERR_Y_WRITE
    assert [b.block for b in outcome.blocks] == [0]
    assert outcome.failed_block.block == 1


def test_record_write_error_leaves_descriptor():
    factory, mem, image = single_job(n=20, flags=jb.FLAG_IRQ)
    engine = ring(mem, [image], factory)
    slot = engine.slot_address(0)
    engine.write(jb.REG_RING_HEAD, 1)
    outcome = engine.run(mem, jb.Faults(write={slot}))[0]
    assert (outcome.code, outcome.location) == (jb.ERR_REC_WRITE, slot)
    assert mem.read(slot, 64) == image.desc.pack()
    assert engine.irq_status == 2


@pytest.mark.parametrize("fault", ["descriptor field", "descriptor read", "output write"])
def test_record_write_error_replaces_any_code(fault):
    factory, mem, image = single_job(n=300, flags=0)
    d = image.desc
    faults = jb.Faults()
    if fault == "descriptor field":
        d.k = 100
    elif fault == "output write":
        faults.write.add(d.y_addr + 512)
    engine = ring(mem, [image], factory)
    slot = engine.slot_address(0)
    if fault == "descriptor read":
        faults.d_read.add(slot)
    faults.write.add(slot)
    engine.write(jb.REG_RING_HEAD, 1)
    outcome = engine.run(mem, faults)[0]
    assert (outcome.code, outcome.location) == (jb.ERR_REC_WRITE, slot)
    assert outcome.record is None and mem.read(slot, 64) == d.pack()
    assert engine.read(jb.REG_ERR_CODE)[0] == jb.ERR_REC_WRITE
    assert engine.read(jb.REG_ERR_LOC_LO)[0] == slot & 0xFFFFFFFF
    assert engine.read(jb.REG_ERR_LOC_HI)[0] == slot >> 32
    assert engine.read(jb.REG_STATUS)[0] == 2 and engine.irq_status == 2


def test_ring_writes_clear_indices():
    rng = np.random.default_rng(10)
    factory = bd.JobFactory(rng)
    mem = jb.ModelMemory()
    images = [factory.make(8, 256) for _ in range(3)]
    for image in images:
        factory.place(mem, image)
    engine = ring(mem, images, factory, size=8)
    for offset, value in ((jb.REG_RING_SIZE, 8), (jb.REG_RING_BASE_LO, factory.layout.ring & 0xFFFFFFFF),
                          (jb.REG_RING_BASE_HI, factory.layout.ring >> 32)):
        for i, image in enumerate(images):
            mem.write(engine.slot_address(i), image.desc.pack())
        engine.write(jb.REG_RING_HEAD, 3)
        assert [o.code for o in engine.run(mem)] == [0, 0, 0]
        assert engine.head == engine.tail == engine.done == 3
        assert engine.write(offset, value) == jb.RESP_OKAY
        assert (engine.head, engine.tail, engine.done) == (0, 0, 0)
    assert engine.write(jb.REG_RING_SIZE, 0) == jb.RESP_OKAY
    assert engine.write(jb.REG_RING_HEAD, 0xFFFF) == jb.RESP_OKAY
    assert engine.read(jb.REG_STATUS)[0] == 1


def test_done_only_for_jobs_with_irq():
    rng = np.random.default_rng(11)
    factory = bd.JobFactory(rng)
    mem = jb.ModelMemory()
    images = [factory.make(8, 256, flags=flags) for flags in (0, jb.FLAG_IRQ, 0)]
    images[2].desc.packing = 5
    for image in images:
        factory.place(mem, image)
    engine = ring(mem, images, factory)
    engine.write(jb.REG_RING_HEAD, 1)
    assert [o.code for o in engine.run(mem)] == [0] and engine.irq_status == 0 and not engine.irq
    engine.write(jb.REG_RING_HEAD, 2)
    assert [o.code for o in engine.run(mem)] == [0] and engine.irq_status == 1 and engine.irq
    engine.write(jb.REG_IRQ_STATUS, 1)
    engine.write(jb.REG_RING_HEAD, 3)
    assert [o.code for o in engine.run(mem)] == [jb.ERR_PACKING] and engine.irq_status == 2


def test_halt_and_resume():
    rng = np.random.default_rng(9)
    factory = bd.JobFactory(rng)
    mem = jb.ModelMemory()
    images = [factory.make(8, 256) for _ in range(3)]
    images[1].desc.packing = 5
    for image in images:
        factory.place(mem, image)
    engine = ring(mem, images, factory, size=4)
    engine.write(jb.REG_RING_HEAD, 3)
    outcomes = engine.run(mem)
    assert [o.code for o in outcomes] == [0, jb.ERR_PACKING]
    assert engine.read(jb.REG_RING_TAIL)[0] == 2 and engine.read(jb.REG_RING_DONE)[0] == 2
    assert engine.read(jb.REG_STATUS)[0] == 3
    assert engine.write(jb.REG_RING_SIZE, 8) == jb.RESP_SLVERR
    assert engine.write(jb.REG_RING_HEAD, 4) == jb.RESP_SLVERR
    assert engine.write(jb.REG_IRQ_STATUS, 2) == jb.RESP_OKAY and engine.irq_status == 1
    engine.write(jb.REG_CTRL, 3)
    outcomes = engine.run(mem)
    assert [o.code for o in outcomes] == [0]
    assert engine.read(jb.REG_STATUS)[0] == 0
    assert engine.read(jb.REG_ERR_CODE)[0] == jb.ERR_PACKING


def test_register_access_rules():
    engine = jb.Engine(CONFIG)
    assert engine.read(jb.REG_BUILD)[0] == 96 << 8 | 40 << 16
    assert engine.read(0x00C)[1] == jb.RESP_SLVERR
    assert engine.write(jb.REG_ID, 0) == jb.RESP_SLVERR
    assert engine.write(jb.REG_RING_BASE_LO, 0x12345678) == jb.RESP_OKAY
    assert engine.read(jb.REG_RING_BASE_LO)[0] == 0x12345640
    assert engine.write(jb.REG_RING_BASE_HI, 0xFFFF_FFFF) == jb.RESP_OKAY
    assert engine.read(jb.REG_RING_BASE_HI)[0] == 0xFF
    assert engine.write(jb.REG_RING_SIZE, 0xAB00, strobe=0b0010) == jb.RESP_OKAY
    assert engine.read(jb.REG_RING_SIZE)[0] == 0xAB00
    assert engine.write(jb.REG_RING_HEAD, 0xAB00) == jb.RESP_SLVERR
    assert engine.write(jb.REG_RING_HEAD, 0xAAFF) == jb.RESP_OKAY
    assert engine.write(jb.REG_CTRL, 2) == jb.RESP_OKAY and engine.read(jb.REG_CTRL)[0] == 0


# REFERENCE CHECK

def test_ulp_check_flags_two_ulps():
    reference = np.array([[1.0, 3.0, -5.0e-39, 1.0e-45, 3.0e38]])
    exact = np.array([[0x3F80, 0x4040, 0x8037, 0x0000, 0x7F62]], dtype=np.uint16)
    assert len(rf.ulp_violations(exact, reference)) == 0
    one_ulp = exact.copy()
    one_ulp[0, 0] += 1
    assert len(rf.ulp_violations(one_ulp, reference)) == 0
    two_ulps = exact.copy()
    two_ulps[0, 1] += 2
    two_ulps[0, 2] += 2
    assert [tuple(i) for i in rf.ulp_violations(two_ulps, reference)] == [(0, 1), (0, 2)]
    infinite = exact.copy()
    infinite[0, 4] = 0x7F80
    assert len(rf.ulp_violations(infinite, reference)) == 1


def test_reference_ignores_padding_trits():
    rng = np.random.default_rng(12)
    weights = bd.make_weights(rng, 4, 130, pk.PACK_3OF4, st.SCALE_ROW)
    q = rng.integers(-127, 128, size=(1, 130))
    with_pad = rf.reference_outputs(weights, q, [1.0])
    weights.trits[:, 130:] = 0
    assert np.array_equal(with_pad, rf.reference_outputs(weights, q, [1.0]))


# BUILD R STREAM FORMAT

def test_residual_entries_parse_and_errors():
    rng = np.random.default_rng(13)
    tile = st.tile_layout(9, 384, pk.PACK_2BIT, st.SCALE_ROW, affine=True, residuals=True)[0]
    entries = [[(r, 0x38), (383, 0x01), (400, 0x00), (5, 0x00)] for r in range(9)]
    data = bytearray(64 * tile.start)
    data += st.encode_scales([0x3F80] * 9, rng)
    data += st.encode_offsets(list(range(-4, 5)), rng)
    data += st.encode_residuals(entries, rng)
    data += pk.encode_groups(pk.random_groups(rng, 9 * 96, pk.PACK_2BIT), pk.PACK_2BIT, rng)
    content = st.parse_tile(bytes(data), tile, pk.PACK_2BIT, affine=True, residuals=True)
    assert content.first_error is None
    assert content.offsets == list(range(-4, 5))
    assert content.residuals[8] == [(8, 0x38), (383, 0x01), (400, 0x00), (5, 0x00)]

    base = tile.residual_start * 64
    bad = bytearray(data)
    word = int.from_bytes(bad[base + 64:base + 128], "little")
    m, e = 1, 2  # row 8, entry 2
    word |= (0x7F << 9) << (68 * m + 17 * e)
    bad[base + 64:base + 128] = word.to_bytes(64, "little")
    content = st.parse_tile(bytes(bad), tile, pk.PACK_2BIT, affine=True, residuals=True)
    assert content.first_error == (base + 64 + (68 * m + 17 * e) // 8, 0x25)
