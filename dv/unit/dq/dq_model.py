from fractions import Fraction

import ml_dtypes
import numpy as np


class Num:
    """Exact real value that also keeps the IEEE sign of a zero."""

    __slots__ = ("value", "negative")

    def __init__(self, value, negative=False):
        self.value = Fraction(value)
        self.negative = bool(negative) if self.value == 0 else self.value < 0

    def __repr__(self):
        if self.value == 0:
            return "-0" if self.negative else "+0"
        return f"{float(self.value)!r}"


POS_ZERO = Num(0)


def rne(value, bits=24):
    """Round a Fraction to `bits` significant bits, ties to even, unbounded exponent."""
    if value == 0:
        return Fraction(0)
    sign = -1 if value < 0 else 1
    mag = abs(value)
    exp = mag.numerator.bit_length() - mag.denominator.bit_length()
    if Fraction(2) ** exp > mag:
        exp -= 1
    quantum = Fraction(2) ** (exp - bits + 1)
    scaled = mag / quantum
    whole = scaled.numerator // scaled.denominator
    rest = scaled - whole
    if rest > Fraction(1, 2) or (rest == Fraction(1, 2) and whole % 2 == 1):
        whole += 1
    return sign * whole * quantum


def mul(a, b, bits=24):
    """RNE_bits of an exact product (exact for bits None), with the IEEE sign of a zero."""
    product = a.value * b.value
    if product == 0:
        return Num(0, a.negative != b.negative)
    return Num(product if bits is None else rne(product, bits))


def add(a, b, bits=24):
    """RNE_bits of an exact sum, with the IEEE sign of a zero."""
    total = a.value + b.value
    if total == 0:
        if a.value == 0 and b.value == 0:
            return Num(0, a.negative and b.negative)
        return POS_ZERO
    return Num(rne(total, bits))


def bf16_decode(bits):
    """Value of a BF16 pattern, with subnormals counted as zero."""
    sign = (bits >> 15) & 1
    field = (bits >> 7) & 0xFF
    if field == 0:
        return Num(0, sign == 1)
    assert field != 0xFF, "NaN or infinity never reaches the datapath"
    mant = 128 | (bits & 0x7F)
    value = Fraction(mant) * Fraction(2) ** (field - 127 - 7)
    return Num(-value if sign else value)


def bf16_encode(num):
    """Round to BF16: nearest even, gradual underflow, overflow to infinity."""
    sign = 0x8000 if num.negative else 0
    mag = abs(num.value)
    if mag == 0:
        return sign
    if mag < Fraction(2) ** -126:
        scaled = mag / Fraction(2) ** -133
        whole = scaled.numerator // scaled.denominator
        rest = scaled - whole
        if rest > Fraction(1, 2) or (rest == Fraction(1, 2) and whole % 2 == 1):
            whole += 1
        return sign | whole
    rounded = rne(mag, 8)
    if rounded >= Fraction(2) ** 128:
        return sign | 0x7F80
    exp = rounded.numerator.bit_length() - rounded.denominator.bit_length()
    if Fraction(2) ** exp > rounded:
        exp -= 1
    mant = int(rounded / Fraction(2) ** (exp - 7)) & 0x7F
    return sign | ((exp + 127) << 7) | mant


def bf16_cross_check(num, bits):
    """Compare with ml_dtypes where the value converts to float32 exactly."""
    mag = abs(num.value)
    if mag != 0 and not (Fraction(2) ** -126 <= mag < Fraction(2) ** 127):
        return
    as_f32 = np.float32(float(num.value) if mag != 0 else (-0.0 if num.negative else 0.0))
    if Fraction(float(as_f32)) != num.value:
        return
    ref = int(np.array([as_f32]).astype(ml_dtypes.bfloat16).view(np.uint16)[0])
    assert ref == bits, f"model BF16 {bits:#06x} disagrees with ml_dtypes {ref:#06x} for {num}"


INV127 = Num(rne(Fraction(1, 127)))


def act_scale(absmax_bits):
    return mul(bf16_decode(absmax_bits), INV127)


def y_row(total, ws_bits, absmax_bits):
    """Per tensor and per row: BF16(RNE_24(RNE_24(A * ws) * as))."""
    scaled = mul(Num(total), bf16_decode(ws_bits))
    y24 = mul(scaled, act_scale(absmax_bits))
    bits = bf16_encode(y24)
    bf16_cross_check(y24, bits)
    return bits


SUM_BITS = 61
FIXED_FRAC = 9


def group_sum(partials, ws_bits_list):
    """acc = RNE_61(acc + P_g * ws_g) in ascending K from +0, each product exact."""
    acc = POS_ZERO
    for partial, ws_bits in zip(partials, ws_bits_list):
        acc = add(acc, mul(Num(partial), bf16_decode(ws_bits), bits=None), bits=SUM_BITS)
    return acc


def y_group(partials, ws_bits_list, absmax_bits, build_r=False):
    """Per row and group: BF16(RNE_24(RNE_24(acc) * as)), the same rule in both builds.

    partials are the exact P_g, integers in build D and multiples of 2^-9 in build R.
    """
    unit = 1 << FIXED_FRAC if build_r else 1
    for partial in partials:
        assert (Fraction(partial) * unit).denominator == 1, f"P_g {partial} is off the build's grid"
    acc = group_sum(partials, ws_bits_list)
    y24 = mul(Num(rne(acc.value), acc.negative), act_scale(absmax_bits))
    bits = bf16_encode(y24)
    bf16_cross_check(y24, bits)
    return bits
