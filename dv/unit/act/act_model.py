from fractions import Fraction

ERR_X_READ = 0x10
ERR_X_NONFINITE = 0x11


def bf16_fields(bits):
    return (bits >> 15) & 1, (bits >> 7) & 0xFF, bits & 0x7F


def bf16_value(bits):
    """Exact value of a BF16 pattern, subnormals as zero, None for NaN and infinity."""
    sign, exponent, mantissa = bf16_fields(bits)
    if exponent == 0xFF:
        return None
    if exponent == 0:
        return Fraction(0)
    value = Fraction(128 + mantissa) * Fraction(2) ** (exponent - 134)
    return -value if sign else value


def floor_log2(value):
    exponent = value.numerator.bit_length() - value.denominator.bit_length()
    while Fraction(2) ** exponent > value:
        exponent -= 1
    while Fraction(2) ** (exponent + 1) <= value:
        exponent += 1
    return exponent


def round_significant(value, bits):
    """RNE_p of a positive rational with an unbounded exponent."""
    shift = bits - 1 - floor_log2(value)
    scaled = value * Fraction(2) ** shift
    return Fraction(round(scaled)) / Fraction(2) ** shift


def quantize_token(values):
    """q values, BF16 absmax pattern and the sum of q for one token's K values."""
    exact = [bf16_value(bits) for bits in values]
    assert all(value is not None for value in exact), "token holds NaN or infinity"
    magnitudes = [abs(value) for value in exact]
    absmax = max(magnitudes)
    if absmax == 0:
        return [0] * len(values), 0, 0
    absmax_bits = next(bits & 0x7FFF for bits, magnitude in zip(values, magnitudes)
                       if magnitude == absmax)
    inverse = round_significant(Fraction(127) / absmax, 24)
    q = [max(-127, min(127, round(value * inverse))) for value in exact]
    return q, absmax_bits, sum(q)


def first_error(tokens, x_addr, stride, k, slverr_beats):
    """First activation error in address order: (code, location) or None."""
    beats = (2 * k + 63) // 64
    for token, values in enumerate(tokens):
        base = x_addr + token * stride
        for beat in range(beats):
            beat_addr = base + 64 * beat
            if beat_addr in slverr_beats:
                return ERR_X_READ, beat_addr
            for lane in range(32):
                index = 32 * beat + lane
                if index >= k:
                    break
                if bf16_fields(values[index])[1] == 0xFF:
                    return ERR_X_NONFINITE, beat_addr + 2 * lane
    return None
