import itertools
import math
from fractions import Fraction

import ml_dtypes
import numpy as np
import pytest

from prs_model import numerics as nm


def bf16(value):
    return nm.fraction_to_bf16_exact(Fraction(value))


def test_rne_ties_to_even():
    one = Fraction(1)
    q = Fraction(1, 1 << 23)
    assert nm.rne(one + q / 2) == one
    assert nm.rne(one + 3 * q / 2) == one + 2 * q
    assert nm.rne(-(one + 3 * q / 2)) == -(one + 2 * q)
    assert nm.rne(Fraction(2 ** 30 + 1)) == 2 ** 30
    assert nm.rne(Fraction(1, 3)) == Fraction(11184811, 1 << 25)


def test_rne_has_no_exponent_limit():
    tiny = Fraction(1, 1 << 400) * 3
    assert nm.rne(tiny) == tiny
    huge = Fraction(1 << 400) * 5
    assert nm.rne(huge) == huge


def test_to_bf16_against_ml_dtypes():
    rng = np.random.default_rng(7)
    bits32 = rng.integers(0, 1 << 32, size=20000, dtype=np.uint64).astype(np.uint32)
    values = bits32.view(np.float32)
    values = values[np.isfinite(values)]
    expected = values.astype(ml_dtypes.bfloat16).view(np.uint16)
    for value, want in zip(values, expected):
        got = nm.to_bf16(nm.num(Fraction(float(value)), bool(np.signbit(value))))
        assert got == int(want), (float(value), hex(got), hex(int(want)))


def test_to_bf16_underflow_and_overflow():
    assert nm.to_bf16(nm.num(Fraction(1, 1 << 133))) == 0x0001
    assert nm.to_bf16(nm.num(Fraction(1, 1 << 134))) == 0x0000
    assert nm.to_bf16(nm.num(Fraction(3, 1 << 135))) == 0x0001
    assert nm.to_bf16(nm.num(-Fraction(1, 1 << 135))) == 0x8000
    assert nm.to_bf16(nm.num(Fraction(255, 1 << 134))) == 0x0080
    assert nm.to_bf16(nm.num(Fraction(1 << 128))) == 0x7F80
    assert nm.to_bf16(nm.num(-Fraction(1 << 128))) == 0xFF80
    largest = Fraction(255 << 120)
    assert nm.to_bf16(nm.num(largest)) == 0x7F7F
    assert nm.to_bf16(nm.num(largest + (1 << 119))) == 0x7F80
    assert nm.to_bf16(nm.num(largest + (1 << 119) - 1)) == 0x7F7F


def test_bf16_value_subnormal_is_signed_zero():
    assert nm.bf16_value(0x0001) == nm.Num(Fraction(0), False)
    assert nm.bf16_value(0x807F) == nm.Num(Fraction(0), True)
    assert nm.bf16_value(0x3F80).value == 1
    assert nm.bf16_value(0xC040).value == -3


def test_quantize_half_of_absmax_uses_rounded_inverse():
    absmax = Fraction(129, 128)
    token = nm.quantize_token([bf16(absmax), bf16(absmax / 2)])
    exact = absmax / 2 * nm.rne(127 / absmax)
    assert exact < Fraction(127, 2)
    assert token.q == [127, 63]


def test_quantize_exact_halves_round_to_even():
    token = nm.quantize_token([bf16(v) for v in (127, 0.5, 1.5, 2.5, -2.5, -0.5, 126.5)])
    assert token.inv == 1
    assert token.q == [127, 0, 2, 2, -2, 0, 126]
    assert token.scale == nm.rne(127 * nm.INV_127)


def test_quantize_tiny_absmax_every_mantissa():
    for exponent in range(-126, -118):
        for mantissa in range(128):
            absmax = (128 + mantissa) * Fraction(2) ** (exponent - 7)
            token = nm.quantize_token([bf16(absmax), bf16(-absmax), 0x0041])
            assert token.q == [127, -127, 0]
            assert token.inv == nm.rne(127 / absmax)
            assert token.scale == nm.rne(absmax * nm.rne(Fraction(1, 127)))


def test_all_zero_and_subnormal_token():
    token = nm.quantize_token([0x0000, 0x8000, 0x0001, 0x807F])
    assert token.q == [0, 0, 0, 0]
    assert token.scale == 0


def test_dequant_single_signed_zero():
    half = nm.bf16_value(bf16(Fraction(-1, 2)))
    positive_zero = nm.bf16_value(0x0000)
    negative_zero = nm.bf16_value(0x8001)
    assert nm.dequant_single(0, half, Fraction(1)) == 0x8000
    assert nm.dequant_single(-5, positive_zero, Fraction(1)) == 0x8000
    assert nm.dequant_single(5, negative_zero, Fraction(1)) == 0x8000
    assert nm.dequant_single(5, positive_zero, Fraction(1)) == 0x0000
    assert nm.dequant_single(-5, half, Fraction(0)) == 0x0000
    assert nm.dequant_single(5, half, Fraction(0)) == 0x8000


def test_dequant_single_gradual_underflow():
    scale = nm.bf16_value(bf16(Fraction(1, 1 << 120)))
    assert nm.dequant_single(1, scale, Fraction(1, 1 << 13)) == 0x0001
    assert nm.dequant_single(3, scale, Fraction(1, 1 << 14)) == 0x0002


def test_dequant_groups_keeps_small_term_between_cancelling_ones():
    one = nm.bf16_value(0x3F80)
    act = nm.rne(Fraction(3) * nm.INV_127)
    y = nm.dequant_groups([127 << 19, 1, -(127 << 19)], [one, one, one], act)
    assert y == nm.to_bf16(nm.num(act))


def test_dequant_groups_keeps_a_term_below_the_fp32_ulp():
    scales = [nm.bf16_value(bf16(v)) for v in (1, Fraction(1, 1 << 30), -1)]
    partials = [1 << 24, 3, 1 << 24]
    y = nm.dequant_groups(partials, scales, Fraction(1))
    assert y == nm.to_bf16(nm.num(Fraction(3, 1 << 30)))


def test_dequant_groups_case_of_cancelling_scales():
    """K = 640, P = 1, 1, 1, -1, -1, scales 2^40, 2^15, 2^-10, 2^40, 2^15, as = 1."""
    scales = [nm.bf16_value(b) for b in (0x5380, 0x4700, 0x3A80, 0x5380, 0x4700)]
    assert [s.value for s in scales] == [1 << 40, 1 << 15, Fraction(1, 1 << 10), 1 << 40, 1 << 15]
    assert nm.group_sum([1, 1, 1, -1, -1], scales).value == Fraction(1, 1 << 10)
    assert nm.dequant_groups([1, 1, 1, -1, -1], scales, Fraction(1)) == 0x3A80


def test_group_sum_rounds_to_61_bits():
    """2^60 + 1 is exact, 2^61 + 1 ties to 2^61, 2^61 + 3 and 2^61 + 5 go to
    2^61 + 4, and 2^61 + 7 goes to 2^61 + 8."""
    one = nm.bf16_value(0x3F80)
    cases = [(60, 1, 1), (61, 1, 0), (61, 3, 4), (61, 5, 4), (61, 7, 8)]
    for exponent, small, remainder in cases:
        big = nm.bf16_value(bf16(Fraction(1 << exponent)))
        for sign in (1, -1):
            acc = nm.group_sum([sign, sign * small, -sign], [big, one, big])
            assert acc == nm.num(sign * remainder, False), (exponent, small, sign)


def test_dequant_groups_zero_row_is_positive_zero():
    minus = nm.bf16_value(bf16(-1))
    one = nm.bf16_value(0x3F80)
    negative_zero = nm.bf16_value(0x8001)
    assert nm.dequant_groups([0, 0], [minus, minus], Fraction(1)) == 0x0000
    assert nm.dequant_groups([0, 5], [one, negative_zero], Fraction(1)) == 0x0000
    assert nm.dequant_groups([5, -5], [minus, minus], Fraction(1)) == 0x0000
    assert nm.dequant_groups([-3], [one], Fraction(0)) == 0x8000
    assert nm.dequant_groups([3, -2], [minus, minus], Fraction(0)) == 0x8000
    assert nm.dequant_groups([3], [one], Fraction(0)) == 0x0000
    # per row, the same zero product keeps its sign
    assert nm.dequant_single(0, minus, Fraction(1)) == 0x8000


# GROUP SUM AGAINST FLOAT64
# float64 sums in ascending order from +0.0 under IEEE 754, so where it is
# exact it also gives the zero sign the specification asks for.

SUM_BITS = 61
UNIT_ROUNDOFF = Fraction(1, 1 << SUM_BITS)
GROUP_MAX = 128 * 127
FIXED_LIMIT = 1 << 34  # |P_g| < 2^25 with 9 fraction bits


def float64_scale(bits):
    value = float(np.array([bits], dtype=np.uint16).view(ml_dtypes.bfloat16).astype(np.float64)[0])
    return value if abs(value) >= 2.0 ** -126 else math.copysign(0.0, value)


def float64_running_sum(partials, scale_bits):
    """Ascending float64 sum, and whether every product and partial sum was exact."""
    total = 0.0
    exact = True
    for partial, bits in zip(partials, scale_bits):
        ws = float64_scale(bits)
        term = float(partial) * ws
        exact &= Fraction(term) == partial * Fraction(ws)
        following = total + term
        exact &= Fraction(following) == Fraction(total) + Fraction(term)
        total = following
    return total, exact


def random_bf16_bits(rng, lo, hi):
    exponent = int(rng.integers(lo, hi + 1))
    return int(rng.integers(0, 2)) << 15 | (exponent + 127) << 7 | int(rng.integers(0, 128))


def random_partial(rng, build_r):
    """A P_g with a random number of significant bits, on the build's grid."""
    limit = FIXED_LIMIT if build_r else GROUP_MAX
    bits = int(rng.integers(1, limit.bit_length()))
    value = int(rng.integers(1 << (bits - 1), 1 << bits))
    return Fraction(-value if rng.random() < 0.5 else value, 512 if build_r else 1)


def random_group_row(rng, build_r, lo, hi):
    """Group sums and scales in ascending K. Some terms are cancelled later in
    the row, exactly or up to a remainder of a few units."""
    partials = [random_partial(rng, build_r) for _ in range(int(rng.integers(1, 7)))]
    scales = [random_bf16_bits(rng, lo, hi) for _ in partials]
    if rng.random() < 0.2:
        place = int(rng.integers(0, len(partials) + 1))
        partials.insert(place, Fraction(0))
        scales.insert(place, int(rng.choice([0x0000, 0x8000, 0x8001, 0x3F80, 0xBF80])))
    unit = Fraction(1, 512) if build_r else 1
    for partial, bits in list(zip(partials, scales)):
        if rng.random() < 0.4:
            remainder = int(rng.integers(-3, 4)) if rng.random() < 0.5 else 0
            partials.append(remainder * unit - partial)
            scales.append(bits)
    return partials, scales


def random_act_scale(rng):
    """as = RNE_24(absmax * RNE_24(1 / 127)) in float32, for absmax over 2^-20 to 2^20."""
    absmax = np.float32(float(nm.bf16_value(random_bf16_bits(rng, -20, 20) & 0x7FFF).value))
    return np.float32(absmax * np.float32(1 / 127))


def significant_bits(value):
    numerator = abs(value.numerator)
    return (numerator >> ((numerator & -numerator).bit_length() - 1)).bit_length() if numerator else 0


def bf16_ulp(value):
    exponent = math.floor(math.log2(abs(value))) if value else -126
    return 2.0 ** (max(exponent, -126) - 7)


@pytest.mark.parametrize("build_r", [False, True])
def test_group_sum_is_exact_where_float64_is(build_r):
    """Where every float64 product and ascending partial sum is exact, acc equals
    that sum with its zero sign, and y is the float32 product of it and as,
    rounded to BF16 by ml_dtypes."""
    rng = np.random.default_rng(30 + build_r)
    exact_rows = 0
    for trial in range(4000):
        lo, hi = (-4, 4) if trial % 2 else (-60, 60)
        partials, scale_bits = random_group_row(rng, build_r, lo, hi)
        total, exact = float64_running_sum(partials, scale_bits)
        if not exact:
            continue
        exact_rows += 1
        scales = [nm.bf16_value(b) for b in scale_bits]
        acc = nm.group_sum(partials, scales)
        assert acc == nm.Num(Fraction(total), math.copysign(1.0, total) < 0), (partials, scale_bits)
        act = random_act_scale(rng)
        want = int(np.array([np.float32(total) * act], dtype=np.float32).astype(ml_dtypes.bfloat16).view(np.uint16)[0])
        assert nm.dequant_groups(partials, scales, Fraction(float(act))) == want, (partials, scale_bits)
    assert exact_rows >= 1000, f"only {exact_rows} rows had an exact float64 sum"


@pytest.mark.parametrize("build_r", [False, True])
def test_group_sum_near_float64_of_exact_sum(build_r):
    """Scales within 2^-60 to 2^60, in a window of random width per row.

    In every row, acc equals the exact sum S where every exact ascending partial
    sum has at most 61 significant bits, and elsewhere |acc - S| is at most
    gamma_n * sum |t| with gamma_n = n u / (1 - n u) and u = 2^-61. In rows
    whose float64 sum rounds and where that bound is at most 2^-30 |S|, y is
    within one BF16 ulp of float64(S) * as, computed in float64.
    """
    rng = np.random.default_rng(40 + build_r)
    beyond_float64 = 0
    near_rows = 0
    cancelled_rows = 0
    for _ in range(6000):
        width = int(rng.choice([8, 24, 60]))
        center = int(rng.integers(width - 60, 61 - width))
        partials, scale_bits = random_group_row(rng, build_r, center - width, center + width)
        scales = [nm.bf16_value(b) for b in scale_bits]
        terms = [p * s.value for p, s in zip(partials, scales)]
        running = list(itertools.accumulate(terms))
        exact_sum = running[-1]
        acc = nm.group_sum(partials, scales)
        float64_exact = float64_running_sum(partials, scale_bits)[1]
        if all(significant_bits(s) <= SUM_BITS for s in running):
            assert acc.value == exact_sum, (partials, scale_bits)
            beyond_float64 += not float64_exact
        n = len(terms)
        bound = n * UNIT_ROUNDOFF / (1 - n * UNIT_ROUNDOFF) * sum(abs(t) for t in terms)
        assert abs(acc.value - exact_sum) <= bound, (partials, scale_bits)
        if float64_exact:
            continue
        if bound > abs(exact_sum) / (1 << 30):
            cancelled_rows += 1
            continue
        near_rows += 1
        act = random_act_scale(rng)
        reference = float(exact_sum) * float(act)
        y = nm.bf16_value(nm.dequant_groups(partials, scales, Fraction(float(act)))).value
        assert abs(float(y) - reference) <= bf16_ulp(reference), (partials, scale_bits, act)
    assert beyond_float64 >= 200, f"only {beyond_float64} rows were exact in 61 bits and not in float64"
    assert near_rows >= 1000, f"only {near_rows} rows were checked against float64"
    assert cancelled_rows >= 100, f"only {cancelled_rows} rows cancelled past the bound"
