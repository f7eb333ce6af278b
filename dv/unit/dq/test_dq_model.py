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

def two_sum(a, b):
    total = F32(a + b)
    b_virtual = F32(total - a)
    a_virtual = F32(total - b_virtual)
    return total, F32(F32(a - a_virtual) + F32(b - b_virtual))


def act_scale_f32(absmax_bits):
    absmax = F32(float(model.bf16_decode(absmax_bits).value))
    return F32(absmax * F32(1 / 127))


def y_group_f32(partials, scales, absmax_bits, build_r):
    s = F32(0)
    e = F32(0)
    for fixed, ws_bits in zip(partials, scales):
        exact = F64(fixed) * F64(float(FRAC)) * F64(float(model.bf16_decode(ws_bits).value))
        v_hi = F32(exact)
        v_lo = F32(exact - F64(v_hi))
        s_next, error = two_sum(s, v_hi)
        e = F32(e + error)
        if build_r:
            e = F32(e + v_lo)
        s = s_next
    return f32_bits_to_bf16(F32(F32(s + e) * act_scale_f32(absmax_bits)))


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


@pytest.mark.parametrize("build_r", [False, True])
def test_group_against_float32(build_r):
    """Random 40-bit partials and scales that keep every step in the float32 normal range."""
    rng = random.Random(2 + build_r)
    for _ in range(3000):
        count = rng.randint(1, 9)
        partials = [random_span(rng) for _ in range(count)]
        if rng.random() < 0.3:
            big = random_span(rng)
            partials[0], partials[-1] = big, -big
        scales = [random_bf16(rng, -20, 20) for _ in range(count)]
        absmax = random_bf16(rng, -20, 20, positive=True)
        got = model.y_group([Fraction(p) * FRAC for p in partials], scales, absmax, build_r)
        assert got == y_group_f32(partials, scales, absmax, build_r), (partials, scales, absmax)


def test_row_against_float32():
    rng = random.Random(4)
    for _ in range(20000):
        fixed = random_span(rng)
        ws = random_bf16(rng, -30, 30)
        absmax = random_bf16(rng, -30, 30, positive=True)
        got = model.y_row(Fraction(fixed) * FRAC, ws, absmax)
        assert got == y_row_f32(fixed, ws, absmax), (fixed, ws, absmax)


def test_pair_is_exact():
    """v_hi + v_lo is the exact product, and v_lo fits 24 significant bits."""
    rng = random.Random(5)
    wide = 0
    for _ in range(20000):
        partial = model.Num(Fraction(random_span(rng)) * FRAC)
        ws = model.bf16_decode(random_bf16(rng, -126, 127))
        v_hi, v_lo = model.split_product(partial, ws)
        assert v_hi.value + v_lo.value == partial.value * ws.value
        assert model.rne(v_lo.value) == v_lo.value
        assert abs(v_lo.value) <= abs(v_hi.value) / (1 << 24)
        wide += v_lo.value != 0
    assert wide > 10000, f"only {wide} products needed more than 24 bits"


def test_cancellation_recovers_the_exact_sum():
    """Big terms that cancel leave the exact small remainder in build R."""
    one, as_one = 0x3F80, 0x42FE  # ws = 1 and as = RNE_24(127 / 127)
    big = 127 << 28
    cases = [
        ([big, 1, -big], FRAC),
        ([big + 1, -big], FRAC),
        ([(1 << 39) - 1, -((1 << 39) - 2)], FRAC),
        ([big + 7, 3, -big], 10 * FRAC),
    ]
    as_value = model.act_scale(as_one).value
    for partials, exact in cases:
        terms = [Fraction(p) * FRAC for p in partials]
        assert sum(terms) == exact
        bits = model.y_group(terms, [one] * len(terms), as_one, build_r=True)
        assert bits == model.bf16_encode(model.Num(model.rne(exact * as_value)))
    # Build D drops the low part, so the second case comes out zero there.
    terms = [Fraction(big + 1) * FRAC, Fraction(-big) * FRAC]
    assert model.y_group(terms, [one, one], as_one, build_r=False) == 0x0000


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
