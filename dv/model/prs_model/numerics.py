from fractions import Fraction
from typing import NamedTuple

BF16_EXP_MASK = 0x7F80
BF16_MANT_MASK = 0x007F
BF16_SIGN = 0x8000
BF16_INF = 0x7F80

FP32_BITS = 24
SUM_BITS = 61
QMAX = 127


class Num(NamedTuple):
    """Exact real with the sign of zero kept, for IEEE 754 zero rules."""

    value: Fraction
    neg: bool


POS_ZERO = Num(Fraction(0), False)


def num(value, neg=None):
    value = Fraction(value)
    if value != 0:
        neg = value < 0
    return Num(value, bool(neg))


def mul(a, b):
    return Num(a.value * b.value, a.neg != b.neg)


def add(a, b):
    total = a.value + b.value
    if total != 0:
        return Num(total, total < 0)
    # an exact zero sum is +0 unless both terms are -0
    return Num(total, a.neg and b.neg)


# ROUNDING

def floor_log2(value):
    """floor(log2(value)) for a positive Fraction."""
    n, d = value.numerator, value.denominator
    e = n.bit_length() - d.bit_length()
    if e >= 0:
        if n < d << e:
            e -= 1
    elif n << -e < d:
        e -= 1
    return e


def round_half_even(value):
    """Round a Fraction to the nearest integer, ties to even."""
    q, r = divmod(value.numerator, value.denominator)
    twice = 2 * r
    if twice > value.denominator or (twice == value.denominator and q & 1):
        q += 1
    return q


def pow2(e):
    return Fraction(1 << e) if e >= 0 else Fraction(1, 1 << -e)


def rne(value, bits=FP32_BITS):
    """RNE_p with an unbounded exponent, on a Fraction."""
    if value == 0:
        return Fraction(0)
    magnitude = abs(value)
    quantum = floor_log2(magnitude) - (bits - 1)
    rounded = round_half_even(magnitude / pow2(quantum)) * pow2(quantum)
    return -rounded if value < 0 else rounded


def rne_num(a, bits=FP32_BITS):
    return Num(rne(a.value, bits), a.neg)


# BF16

def bf16_is_nonfinite(bits):
    return (bits & BF16_EXP_MASK) == BF16_EXP_MASK


def bf16_is_nan(bits):
    return bf16_is_nonfinite(bits) and (bits & BF16_MANT_MASK) != 0


def bf16_value(bits):
    """Value of a finite BF16 pattern with subnormals taken as signed zero."""
    assert not bf16_is_nonfinite(bits), "non-finite BF16 has no value"
    neg = bool(bits & BF16_SIGN)
    exponent = (bits >> 7) & 0xFF
    if exponent == 0:
        return Num(Fraction(0), neg)
    mantissa = (bits & BF16_MANT_MASK) | 0x80
    value = mantissa * pow2(exponent - 127 - 7)
    return Num(-value if neg else value, neg)


def to_bf16(a):
    """BF16 rounding, nearest even, gradual underflow, overflow to infinity."""
    sign = BF16_SIGN if a.neg else 0
    if a.value == 0:
        return sign
    magnitude = abs(a.value)
    e = floor_log2(magnitude)
    if e < -126:
        mantissa = round_half_even(magnitude * pow2(133))
        # 128 encodes 2^-126, the smallest normal, with the same bits
        return sign | mantissa
    mantissa = round_half_even(magnitude / pow2(e - 7))
    if mantissa == 256:
        e += 1
        mantissa = 128
    if e > 127:
        return sign | BF16_INF
    return sign | ((e + 127) << 7) | (mantissa - 128)


def fraction_to_bf16_exact(value):
    """BF16 bits of a value that BF16 holds exactly, for building inputs."""
    bits = to_bf16(num(value))
    assert bf16_value(bits).value == value, "value is not a BF16"
    return bits


# ACTIVATION QUANTIZATION

INV_127 = rne(Fraction(1, 127))


class TokenQuant(NamedTuple):
    q: list
    scale: Fraction
    absmax: Fraction
    inv: Fraction


def quantize_token(values):
    """Quantize one token's finite BF16 patterns (list of ints)."""
    xs = [bf16_value(bits).value for bits in values]
    absmax = max((abs(x) for x in xs), default=Fraction(0))
    if absmax == 0:
        return TokenQuant([0] * len(xs), Fraction(0), absmax, Fraction(0))
    inv = rne(Fraction(QMAX) / absmax)
    q = []
    for x in xs:
        level = round_half_even(x * inv)
        q.append(max(-QMAX, min(QMAX, level)))
    return TokenQuant(q, rne(absmax * INV_127), absmax, inv)


# DEQUANTIZATION

def dequant_single(total, weight_scale, act_scale):
    """Per tensor and per row: BF16(RNE24(RNE24(A * ws) * as))."""
    a = num(total, False)
    scaled = rne_num(mul(a, weight_scale))
    return to_bf16(rne_num(mul(scaled, Num(act_scale, False))))


def group_sum(partials, weight_scales):
    """Per row and group: acc = RNE_61(acc + P_g * ws_g) in ascending K, from +0."""
    acc = POS_ZERO
    for partial, ws in zip(partials, weight_scales):
        acc = rne_num(add(acc, mul(num(partial, False), ws)), SUM_BITS)
    return acc


def dequant_groups(partials, weight_scales, act_scale):
    """Per row and group in both builds. partials are exact values of P_g."""
    total = rne_num(group_sum(partials, weight_scales))
    return to_bf16(rne_num(mul(total, Num(act_scale, False))))


# E4M3 RESIDUALS AND FIXED POINT, BUILD R

FIXED_FRAC = 9
OFFSET_FRAC = 6


def e4m3_is_nan(byte):
    return byte & 0x7F == 0x7F


def e4m3_value(byte):
    """Value of an E4M3 byte as a signed Num. NaN has no value."""
    assert not e4m3_is_nan(byte), "E4M3 NaN has no value"
    neg = bool(byte & 0x80)
    exponent = (byte >> 3) & 0xF
    mantissa = byte & 0x7
    if exponent == 0:
        magnitude = mantissa * pow2(-9)
    else:
        magnitude = (8 + mantissa) * pow2(exponent - 10)
    return Num(-magnitude if neg else magnitude, neg)


def e4m3_fixed(byte):
    """E4M3 value in units of 2^-9, which hold every E4M3 number exactly."""
    value = e4m3_value(byte).value * (1 << FIXED_FRAC)
    assert value.denominator == 1
    return int(value)


def offset_fixed(raw):
    """Signed 8-bit offset with 6 fraction bits, in units of 2^-9."""
    raw = raw - 256 if raw > 127 else raw
    return raw << (FIXED_FRAC - OFFSET_FRAC)


def fixed_value(units):
    return Fraction(units, 1 << FIXED_FRAC)

