"""Block-floating and fp24 conversions of the DMA, written from the interface specification."""
import math

SAT_E = 255
FP24_FRAC_W = 15
WIDE_FRAC_W = 23
MANT_MIN = -32768
MANT_MAX = 32767


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def wide_fields(word):
    return word >> 31, (word >> WIDE_FRAC_W) & 0xFF, word & ((1 << WIDE_FRAC_W) - 1)


def wide_value(word):
    """Real value of a wide word, +-inf for saturation."""
    sign, exp, frac = wide_fields(word)
    if exp == 0:
        return 0.0
    if exp == SAT_E:
        return -math.inf if sign else math.inf
    return (-1.0) ** sign * (1.0 + frac / 2.0**WIDE_FRAC_W) * 2.0 ** (exp - 127)


def bf_to_wide(mant, exp):
    """Wide word of the fp24 value of mant x 2^(exp - 15); both arguments signed integers."""
    value = mant * 2.0 ** (exp - 15)
    if value == 0.0 or abs(value) < 2.0**-126:
        return 0
    sign = 1 if value < 0 else 0
    frac_part, power = math.frexp(abs(value))
    biased = power - 1 + 127
    frac = (frac_part * 2.0 - 1.0) * 2.0**FP24_FRAC_W
    assert frac == int(frac) and 1 <= biased <= 254, (mant, exp)
    return (sign << 31) | (biased << WIDE_FRAC_W) | (int(frac) << (WIDE_FRAC_W - FP24_FRAC_W))


def wide_to_bf(word, exp):
    """Nearest even of word x 2^(15 - exp), saturated to 16 bits."""
    sign, biased, _ = wide_fields(word)
    if biased == 0:
        return 0
    if biased == SAT_E:
        return MANT_MIN if sign else MANT_MAX
    scaled = wide_value(word) * 2.0 ** (15 - exp)
    return max(MANT_MIN, min(MANT_MAX, round(scaled)))


def column_exp(emax):
    """Column exponent from the largest biased exponent of the column, zero meaning all zero."""
    if emax == 0:
        return 0
    return max(-128, min(127, emax - 126))


def elem_word(real, imag):
    return ((imag & 0xFFFF) << 16) | (real & 0xFFFF)


def cwide(real_word, imag_word):
    return (imag_word << 32) | real_word
