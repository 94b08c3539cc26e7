"""Reference values for the rotation unit, from exact fractions and float64.

Nothing here reads the design. The rounding rules are those of the specification: round to
nearest even at 24 significant bits, flushed below 2^-126 and saturated above the largest finite
value in the wide format, with the extended exponent range (bias 511) for the products of the
threshold test.
"""

from fractions import Fraction
import math
import struct

FRAC_W = 23
WIDE_BIAS = 127
XWIDE_BIAS = 511


def wide_value(bits):
    """Exact value of a wide pattern; saturation raises."""
    exp = (bits >> FRAC_W) & 0xFF
    if exp == 0:
        return Fraction(0)
    if exp == 255:
        raise ValueError(f"saturated pattern {bits:#x}")
    mag = Fraction((1 << FRAC_W) | (bits & ((1 << FRAC_W) - 1))) * Fraction(2) ** (exp - WIDE_BIAS - FRAC_W)
    return -mag if bits >> 31 else mag


def ulp_exp(x):
    """floor(log2 |x|) of a nonzero fraction."""
    x = abs(Fraction(x))
    e = x.numerator.bit_length() - x.denominator.bit_length()
    if x < Fraction(2) ** e:
        e -= 1
    return e


def round24(x):
    """Round to 24 significant bits, nearest even, unbounded exponent."""
    x = Fraction(x)
    if x == 0:
        return x
    sign = -1 if x < 0 else 1
    mag = abs(x)
    e = ulp_exp(mag)
    scaled = mag / Fraction(2) ** (e - FRAC_W)
    q = math.floor(scaled)
    rest = scaled - q
    if rest > Fraction(1, 2) or (rest == Fraction(1, 2) and q & 1):
        q += 1
    return sign * q * Fraction(2) ** (e - FRAC_W)


def round_wide(x):
    """Round to the wide format: flush below 2^-126; saturation is an error here."""
    r = round24(x)
    if r == 0 or ulp_exp(r) < 1 - WIDE_BIAS:
        return Fraction(0)
    if ulp_exp(r) > 254 - WIDE_BIAS:
        raise OverflowError("wide saturation")
    return r


def to_wide(x):
    """Pattern of an exactly representable wide value."""
    x = Fraction(x)
    if x == 0:
        return 0
    sign = 1 if x < 0 else 0
    mag = abs(x)
    e = ulp_exp(mag)
    mant = mag / Fraction(2) ** (e - FRAC_W)
    assert mant.denominator == 1 and (1 << FRAC_W) <= mant < (1 << (FRAC_W + 1)), x
    assert 1 <= e + WIDE_BIAS <= 254, x
    return (sign << 31) | ((e + WIDE_BIAS) << FRAC_W) | (int(mant) - (1 << FRAC_W))


def float_to_wide(value):
    """Wide pattern of a float rounded to the wide format."""
    return to_wide(round_wide(Fraction(value)))


def f32_bits(value):
    return struct.unpack("<I", struct.pack("<f", value))[0]


# threshold test and tiny-rotation rule as the specification evaluates them

def gate(alpha, beta, gamma, tau):
    """(rotate, tiny, d) for exact wide inputs; gamma is a complex pair of fractions."""
    gr, gi = gamma
    g2 = round24(round24(gr * gr) + round24(gi * gi))
    t2 = round24(tau * tau)
    ab = round24(alpha * beta)
    rotate = g2 > t2 * ab
    d = round24(beta - alpha)
    tiny = d != 0 and 4 * g2 < Fraction(1, 1 << 24) * d * d
    return rotate, tiny, d


def exact_rotation(alpha, beta, gamma):
    """c and s of the exact rotation in float64."""
    a = float(alpha)
    b = float(beta)
    gr, gi = float(gamma[0]), float(gamma[1])
    d = b - a
    g = math.hypot(gr, gi)
    if g == 0:
        return 1.0, 0.0, 0.0
    h = math.hypot(d, 2 * g)
    q = 1 / math.sqrt(2 * h * (h + abs(d)))
    c = (h + abs(d)) * q
    sign = -1.0 if d < 0 else 1.0
    return c, sign * 2 * q * gr, sign * 2 * q * gi


def norm_error(c, sr, si):
    """c^2 + |s|^2 - 1 exactly."""
    return c * c + sr * sr + si * si - 1


def residual_exact(gram, c, sr, si):
    """a_p'^H a_q' = c s alpha + c^2 gamma - s^2 conj(gamma) - c s beta, in fractions."""
    alpha, beta, (gr, gi) = gram
    s2r = sr * sr - si * si
    s2i = 2 * sr * si
    # s^2 conj(gamma)
    tr = s2r * gr + s2i * gi
    ti = s2i * gr - s2r * gi
    real = c * sr * (alpha - beta) + c * c * gr - tr
    imag = c * si * (alpha - beta) + c * c * gi - ti
    return real, imag


def sqrt_ulps(value, want):
    """Distance of a wide value from a positive real, in ulps of the real."""
    e = math.floor(math.log2(want))
    return abs(float(value) - want) / 2.0 ** (e - FRAC_W)
