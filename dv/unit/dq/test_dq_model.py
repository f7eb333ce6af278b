import itertools
import math
import os
import random
import sys
from fractions import Fraction

import ml_dtypes
import numpy as np
import pytest

sys.path.insert(0, os.path.dirname(__file__))
import dq_model as model  # noqa: E402

F32 = np.float32
F64 = np.float64
FRAC = Fraction(1, 1 << 9)


def f32_bits_to_bf16(value):
    return int(np.array([value], dtype=F32).astype(ml_dtypes.bfloat16).view(np.uint16)[0])


def random_bf16(rng, lo, hi, positive=False):
    sign = 0 if positive or rng.random() < 0.5 else 1
    return (sign << 15) | ((rng.randint(lo, hi) + 127) << 7) | rng.getrandbits(7)


def random_span(rng):
    """A 40-bit fixed-point value with a random number of significant bits."""
    bits = rng.randint(1, 39)
    value = rng.getrandbits(bits) | (1 << (bits - 1))
    return -value if rng.random() < 0.5 else value


# FLOAT32 REFERENCE
# IEEE single precision rounds every operation to 24 bits, nearest even, so
# within the normal range it gives RNE_24 on its own. Products of a 40-bit
# sum and a BF16 scale are exact in double precision before the one rounding.

def act_scale_f32(absmax_bits):
    absmax = F32(float(model.bf16_decode(absmax_bits).value))
    return F32(absmax * F32(1 / 127))


def y_row_f32(fixed, ws_bits, absmax_bits):
    exact = F64(fixed) * F64(float(FRAC)) * F64(float(model.bf16_decode(ws_bits).value))
    return f32_bits_to_bf16(F32(F32(exact) * act_scale_f32(absmax_bits)))


# TESTS
def test_rne_against_float32():
    rng = random.Random(1)
    for _ in range(20000):
        value = rng.uniform(-1.0, 1.0) * 2.0 ** rng.randint(-100, 100)
        assert model.rne(Fraction(value)) == Fraction(float(F32(value))), value


def test_inverse_of_127():
    assert model.INV127.value == Fraction(float(F32(1 / 127)))


def test_row_against_float32():
    rng = random.Random(4)
    for _ in range(20000):
        fixed = random_span(rng)
        ws = random_bf16(rng, -30, 30)
        absmax = random_bf16(rng, -30, 30, positive=True)
        got = model.y_row(Fraction(fixed) * FRAC, ws, absmax)
        assert got == y_row_f32(fixed, ws, absmax), (fixed, ws, absmax)


# GROUP SUM
# The float64 side decodes scales with ml_dtypes and sums in ascending order
# from +0.0, so its zero signs follow IEEE 754 as the specification's do.

SUM_BITS = 61
UNIT_ROUNDOFF = Fraction(1, 1 << SUM_BITS)


def float64_scale(ws_bits):
    value = float(np.array([ws_bits], dtype=np.uint16).view(ml_dtypes.bfloat16).astype(F64)[0])
    return value if abs(value) >= 2.0 ** -126 else math.copysign(0.0, value)


def float64_running_sum(partials, scales):
    """Ascending float64 sum, and whether every product and partial sum was exact."""
    total = 0.0
    exact = True
    for partial, ws_bits in zip(partials, scales):
        ws = float64_scale(ws_bits)
        term = float(partial) * ws
        exact &= Fraction(term) == partial * Fraction(ws)
        following = total + term
        exact &= Fraction(following) == Fraction(total) + Fraction(term)
        total = following
    return total, exact


def random_group_row(rng, build_r, exp_lo, exp_hi, max_bits):
    """Span sums and scales in ascending K. Some terms are cancelled later in
    the row, exactly or up to a remainder of a few units."""
    terms = []
    for _ in range(rng.randint(1, 6)):
        bits = rng.randint(1, max_bits)
        fixed = rng.getrandbits(bits) | (1 << (bits - 1))
        terms.append((-fixed if rng.random() < 0.5 else fixed, random_bf16(rng, exp_lo, exp_hi)))
    if rng.random() < 0.2:
        zero_scale = rng.choice([0x0000, 0x8000, 0x8001, 0x3F80, 0xBF80])
        terms.insert(rng.randrange(len(terms) + 1), (0, zero_scale))
    for fixed, ws_bits in list(terms):
        if rng.random() < 0.4:
            remainder = rng.randint(-3, 3) if rng.random() < 0.5 else 0
            terms.append((remainder - fixed, ws_bits))
    frac = 9 if build_r else 0
    return [Fraction(f, 1 << frac) for f, _ in terms], [ws for _, ws in terms]


def summation_bound(partials, scales):
    """gamma_n * sum |t| for RNE_61, the bound on the error of an n-term ascending sum."""
    n = len(partials)
    gamma = n * UNIT_ROUNDOFF / (1 - n * UNIT_ROUNDOFF)
    return gamma * sum(abs(p * model.bf16_decode(ws).value) for p, ws in zip(partials, scales))


def significant_bits(value):
    """Significant bits of a dyadic Fraction, 0 for zero."""
    numerator = abs(value.numerator)
    return (numerator >> ((numerator & -numerator).bit_length() - 1)).bit_length() if numerator else 0


def bf16_ulp(value):
    exponent = math.floor(math.log2(abs(value))) if value else -126
    return 2.0 ** (max(exponent, -126) - 7)


@pytest.mark.parametrize("build_r", [False, True])
def test_group_sum_is_exact_where_float64_is(build_r):
    """Where every float64 product and ascending partial sum is exact, acc equals
    that sum with its zero sign, and y matches float32 arithmetic on it."""
    rng = random.Random(2 + build_r)
    exact_rows = 0
    for trial in range(4000):
        narrow = trial % 2 == 0
        span = (-4, 4, 16) if narrow else (-20, 20, 38 if build_r else 31)
        partials, scales = random_group_row(rng, build_r, *span)
        total, exact = float64_running_sum(partials, scales)
        if not exact:
            continue
        exact_rows += 1
        acc = model.group_sum(partials, scales)
        assert acc.value == Fraction(total), (partials, scales)
        assert acc.negative == (math.copysign(1.0, total) < 0), (partials, scales)
        absmax = random_bf16(rng, -20, 20, positive=True)
        want = f32_bits_to_bf16(F32(F32(total) * act_scale_f32(absmax)))
        assert model.y_group(partials, scales, absmax, build_r) == want, (partials, scales, absmax)
    assert exact_rows >= 1500, f"only {exact_rows} rows had an exact float64 sum"


@pytest.mark.parametrize("build_r", [False, True])
def test_group_near_float64_of_exact_sum(build_r):
    """Scales within 2^-60 to 2^60, in a window of random width per row.

    In every row, acc equals the exact sum S where every exact ascending partial
    sum has at most 61 significant bits, and |acc - S| is within the summation
    bound of RNE_61 elsewhere. In rows whose float64 sum rounds and whose bound
    is at most 2^-30 |S|, y is within one BF16 ulp of float64(S) * as, with as
    computed in float32.
    """
    rng = random.Random(12 + build_r)
    beyond_float64 = 0
    near_rows = 0
    cancelled_rows = 0
    for _ in range(6000):
        width = rng.choice([8, 24, 60])
        center = rng.randint(width - 60, 60 - width)
        partials, scales = random_group_row(rng, build_r, center - width, center + width,
                                            38 if build_r else 31)
        running = list(itertools.accumulate(p * model.bf16_decode(ws).value
                                            for p, ws in zip(partials, scales)))
        exact_sum = running[-1]
        acc = model.group_sum(partials, scales)
        float64_exact = float64_running_sum(partials, scales)[1]
        if all(significant_bits(s) <= SUM_BITS for s in running):
            assert acc.value == exact_sum, (partials, scales)
            beyond_float64 += not float64_exact
        bound = summation_bound(partials, scales)
        assert abs(acc.value - exact_sum) <= bound, (partials, scales)
        if float64_exact:
            continue
        if bound > abs(exact_sum) / (1 << 30):
            cancelled_rows += 1
            continue
        near_rows += 1
        absmax = random_bf16(rng, -20, 20, positive=True)
        reference = float(exact_sum) * float(act_scale_f32(absmax))
        y = float(model.bf16_decode(model.y_group(partials, scales, absmax, build_r)).value)
        assert abs(y - reference) <= bf16_ulp(reference), (partials, scales, absmax)
    assert beyond_float64 >= 300, f"only {beyond_float64} rows were exact in 61 bits and not in float64"
    assert near_rows >= 1000, f"only {near_rows} rows were checked against float64"
    assert cancelled_rows >= 100, f"only {cancelled_rows} rows cancelled past the bound"


def test_group_case_of_cancelling_scales():
    """P = 1, 1, 1, -1, -1 with scales 2^40, 2^15, 2^-10, 2^40, 2^15 and as = 1."""
    as_one = 0x42FE
    assert model.act_scale(as_one).value == 1
    scales = [0x5380, 0x4700, 0x3A80, 0x5380, 0x4700]
    for build_r in (False, True):
        assert model.y_group([1, 1, 1, -1, -1], scales, as_one, build_r) == 0x3A80


def test_group_sum_rounds_to_61_bits():
    """2^60 + 1 is exact, 2^61 + 1 ties to 2^61, 2^61 + 3 and 2^61 + 5 go to
    2^61 + 4, and 2^61 + 7 goes to 2^61 + 8."""
    as_one, one, two_60, two_61 = 0x42FE, 0x3F80, 0x5D80, 0x5E00
    cases = [
        (two_60, 1, 0x3F80),
        (two_61, 1, 0x0000),
        (two_61, 3, 0x4080),
        (two_61, 5, 0x4080),
        (two_61, 7, 0x4100),
    ]
    for big, small, want in cases:
        for sign in (1, -1):
            partials = [sign, sign * small, -sign]
            y = model.y_group(partials, [big, one, big], as_one)
            assert y == (want ^ 0x8000 if sign < 0 and want else want), (hex(big), small, sign)


@pytest.mark.parametrize("build_r", [False, True])
def test_single_group_matches_row_rule(build_r):
    """One group: RNE_24(RNE_61(P * ws)) is RNE_24(P * ws), so y is the per-row y.
    A zero product is the exception, because +0 + -0 is +0."""
    rng = random.Random(6 + build_r)
    frac = 9 if build_r else 0
    for _ in range(3000):
        partial = Fraction(random_span(rng) >> (0 if build_r else 8), 1 << frac)
        ws = random_bf16(rng, -60, 60)
        absmax = random_bf16(rng, -20, 20, positive=True)
        y = model.y_group([partial], [ws], absmax, build_r)
        if partial == 0:
            assert y == 0x0000 and model.y_row(partial, ws, absmax) == ws & 0x8000
        else:
            assert y == model.y_row(partial, ws, absmax), (partial, ws, absmax)
    assert model.y_group([0], [0xBF80], 0x3F80, build_r) == 0x0000
    assert model.y_row(0, 0xBF80, 0x3F80) == 0x8000


def test_group_zero_signs():
    """acc starts at +0, so zero products and exact cancellation give +0."""
    as_one = 0x42FE
    assert model.y_group([0, 0], [0xBF80, 0x8001], as_one) == 0x0000
    assert model.y_group([5, -5], [0xBF80, 0xBF80], as_one) == 0x0000
    assert model.y_group([-3], [0x3F80], 0x0000) == 0x8000
    assert model.y_group([3], [0x3F80], 0x0000) == 0x0000
    assert model.y_group([3, -2], [0xBF80, 0xBF80], 0x0000) == 0x8000


def test_cancellation_recovers_the_exact_sum():
    """Big terms that cancel leave the exact small remainder in both builds."""
    one, as_one = 0x3F80, 0x42FE
    big = 127 << 28
    cases = [
        ([big, 1, -big], 1),
        ([big + 1, -big], 1),
        ([(1 << 39) - 1, -((1 << 39) - 2)], 1),
        ([big + 7, 3, -big], 10),
    ]
    for partials, exact in cases:
        assert sum(partials) == exact
        for build_r in (False, True):
            unit = FRAC if build_r else 1
            terms = [p * unit for p in partials]
            bits = model.y_group(terms, [one] * len(terms), as_one, build_r)
            assert bits == model.bf16_encode(model.Num(exact * unit)), (partials, build_r)


def test_subnormal_results():
    """Tiny products land on the 2^-133 quantum, and half of it rounds to even."""
    absmax = 0x3F80
    as_value = model.act_scale(absmax).value
    quantum = Fraction(1, 1 << 133)
    for fixed in [1, 255, 256, 257, 511, 512, 768, 1280, 100 << 9, 126 << 9, -(77 << 9) - 3]:
        ws = 0x0080  # 2^-126
        bits = model.y_row(Fraction(fixed) * FRAC, ws, absmax)
        y24 = model.rne(model.rne(Fraction(fixed) * FRAC * Fraction(1, 1 << 126)) * as_value)
        magnitude = abs(y24) / quantum
        whole = int(magnitude)
        rest = magnitude - whole
        if rest > Fraction(1, 2) or (rest == Fraction(1, 2) and whole % 2):
            whole += 1
        assert whole < 128, "the case is not subnormal"
        assert bits == (0x8000 if fixed < 0 else 0) | whole, (fixed, hex(bits), whole)
