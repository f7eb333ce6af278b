from fractions import Fraction

import ml_dtypes
import numpy as np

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


def test_dequant_groups_follows_two_sum_order():
    scales = [nm.bf16_value(bf16(v)) for v in (1, Fraction(1, 1 << 30), -1)]
    partials = [1 << 24, 3, 1 << 24]
    y = nm.dequant_groups(partials, scales, Fraction(1))
    assert y == nm.to_bf16(nm.num(Fraction(3, 1 << 30)))


def test_dequant_groups_zero_row_is_positive_zero():
    minus = nm.bf16_value(bf16(-1))
    assert nm.dequant_groups([0, 0], [minus, minus], Fraction(1)) == 0x0000
    assert nm.dequant_groups([-3], [nm.bf16_value(0x3F80)], Fraction(0)) == 0x8000
