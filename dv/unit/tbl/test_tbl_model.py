import itertools
import os
import random
import sys

sys.path.insert(0, os.path.dirname(__file__))
import tbl_model as model  # noqa: E402


def entry(word, index):
    value = (word >> (model.ENTRY_W * (index - 1))) & ((1 << model.ENTRY_W) - 1)
    return value - (1 << model.ENTRY_W) if value >> (model.ENTRY_W - 1) else value


def lookup(word, trits):
    v = sum((t + 1) * 3 ** j for j, t in enumerate(trits))
    if v > 40:
        return entry(word, v - 40)
    if v < 40:
        return -entry(word, 40 - v)
    return 0


def test_lookup_gives_dot_product():
    rng = random.Random(5)
    groups = [[127] * 4, [-127] * 4, [127, -127, 127, -127], [0] * 4]
    groups += [[rng.randint(-127, 127) for _ in range(4)] for _ in range(200)]
    for q in groups:
        word = model.table_word(q)
        for trits in itertools.product((-1, 0, 1), repeat=4):
            assert lookup(word, trits) == sum(t * value for t, value in zip(trits, q))


def test_tiles_cover_the_job():
    job = model.Job(1000, 1, 600, [[0] * 1000])
    assert [(tile.rb, tile.k0, tile.kw) for tile in job.tiles] == [
        (rb, k0, kw) for rb in range(3) for k0, kw in ((0, 384), (384, 384), (768, 232))]
    assert [tile.rows for tile in job.tiles[::3]] == [256, 256, 88]
    assert not job.tiles[2].packed
    assert model.Job(128, 1, 1, [[0] * 128]).tiles[0].packed
    assert not model.Job(129, 1, 1, [[0] * 129]).tiles[0].packed


def test_packed_lanes_repeat_every_32():
    job = model.Job(128, 1, 1, [list(range(-64, 64))])
    table = job.tiles[0].table(0, 0, 96)
    assert table[:32] == table[32:64] == table[64:]
    quarter = job.tiles[0].table(0, 1, 24)
    assert quarter == [table[(24 + lane) % 32] for lane in range(24)]
