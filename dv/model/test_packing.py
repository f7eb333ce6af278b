import itertools

import numpy as np
import pytest

from prs_model import packing as pk

ALL_GROUPS = np.array(list(itertools.product((-1, 0, 1), repeat=4)), dtype=np.int8)


def spec_two_bit_beat(groups):
    """Beat bits from the two-bit coding rule, one bit at a time."""
    value = 0
    for p, group in enumerate(groups):
        for j, trit in enumerate(group):
            value |= (int(trit) + 1) << (8 * p + 2 * j)
    return value.to_bytes(64, "little")


def spec_five_trit_beat(groups):
    trits = [int(t) for group in groups for t in group]
    trits += [0] * (320 - len(trits))
    data = bytearray(64)
    for m, trit in enumerate(trits):
        data[m // 5] += (trit + 1) * 3 ** (m % 5)
    return bytes(data)


def spec_three_of_four_beat(groups):
    value = 0
    for p, group in enumerate(groups):
        w, u = divmod(p, 12)
        value |= pk.three_of_four_code(group) << (64 * w + 5 * u)
    return value.to_bytes(64, "little")


def test_two_bit_all_groups_round_trip():
    data = pk.encode_groups(ALL_GROUPS, pk.PACK_2BIT, junk_padding=False)
    part = pk.decode_groups(data, pk.PACK_2BIT, len(ALL_GROUPS))
    assert np.array_equal(part.trits, ALL_GROUPS)
    assert part.first_illegal is None
    assert data[:64] == spec_two_bit_beat(ALL_GROUPS[:64])


@pytest.mark.parametrize("position", range(4))
def test_two_bit_code_three_is_illegal(position):
    data = bytearray(pk.encode_groups(ALL_GROUPS[:70], pk.PACK_2BIT, junk_padding=False))
    data[64 + 3] |= 3 << (2 * position)
    part = pk.decode_groups(bytes(data), pk.PACK_2BIT, 70)
    assert part.first_illegal == 64 + 3


def test_two_bit_padding_groups_not_checked():
    data = bytearray(pk.encode_groups(ALL_GROUPS[:10], pk.PACK_2BIT, junk_padding=False))
    data[10:] = b"\xff" * 54
    assert pk.decode_groups(bytes(data), pk.PACK_2BIT, 10).first_illegal is None


def test_five_trit_every_byte_value():
    for byte in range(256):
        data = bytes([byte]) + bytes(63)
        part = pk.decode_groups(data, pk.PACK_5TRIT, 80)
        if byte >= 243:
            assert part.first_illegal == 0
            continue
        assert part.first_illegal is None
        digits = [int(t) for t in part.trits.reshape(-1)[:5]]
        assert sum((d + 1) * 3 ** i for i, d in enumerate(digits)) == byte
        assert pk.five_trit_byte(digits) == byte


def test_five_trit_beat_matches_rule():
    rng = np.random.default_rng(3)
    groups = pk.random_groups(rng, 160, pk.PACK_5TRIT)
    data = pk.encode_groups(groups, pk.PACK_5TRIT, junk_padding=False)
    assert data[:64] == spec_five_trit_beat(groups[:80])
    assert data[64:] == spec_five_trit_beat(groups[80:])
    assert np.array_equal(pk.decode_groups(data, pk.PACK_5TRIT, 160).trits, groups)


def test_five_trit_padding_bytes():
    rng = np.random.default_rng(4)
    # 11 groups are 44 trits, so bytes 0 to 8 hold real trits and 9 onwards only padding
    groups = pk.random_groups(rng, 11, pk.PACK_5TRIT)
    data = bytearray(pk.encode_groups(groups, pk.PACK_5TRIT, rng))
    data[9:] = b"\xf5" * 55
    assert pk.decode_groups(bytes(data), pk.PACK_5TRIT, 11).first_illegal is None
    data[8] = 250
    assert pk.decode_groups(bytes(data), pk.PACK_5TRIT, 11).first_illegal == 8


def test_three_of_four_all_codes():
    seen = set()
    for code in range(32):
        trits = pk.three_of_four_trits(code)
        assert trits.count(0) == 1
        assert trits.index(0) == code & 3
        signs = [t for t in trits if t != 0]
        for m, sign in enumerate(signs):
            assert (sign < 0) == bool(code >> (2 + m) & 1)
        assert pk.three_of_four_code(trits) == code
        seen.add(tuple(trits))
    assert len(seen) == 32


def test_three_of_four_beat_matches_rule_and_ignores_top_bits():
    rng = np.random.default_rng(5)
    groups = pk.random_groups(rng, 96, pk.PACK_3OF4)
    data = pk.encode_groups(groups, pk.PACK_3OF4, rng, junk_padding=True)
    words = np.frombuffer(data, dtype="<u8")
    clean = (words & np.uint64((1 << 60) - 1)).astype("<u8").tobytes()
    assert clean == spec_three_of_four_beat(groups)
    part = pk.decode_groups(data, pk.PACK_3OF4, 96)
    assert np.array_equal(part.trits, groups)
    assert part.first_illegal is None


@pytest.mark.parametrize("packing", pk.PACKINGS)
def test_random_round_trip_with_padding(packing):
    rng = np.random.default_rng(10 + packing)
    for count in (1, 63, 64, 65, 79, 80, 81, 95, 96, 97, 500):
        groups = pk.random_groups(rng, count, packing)
        data = pk.encode_groups(groups, packing, rng, junk_padding=True)
        assert len(data) == 64 * -(-count // pk.GROUPS_PER_BEAT[packing])
        part = pk.decode_groups(data, packing, count)
        assert np.array_equal(part.trits, groups)
        assert part.first_illegal is None
