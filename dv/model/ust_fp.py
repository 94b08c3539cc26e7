"""Bit-exact model of the wide, fp24 and extended number formats and their arithmetic.

Values are bit patterns held in Python ints (32 bits for wide, 24 for fp24, 34 for extended, 64
for a complex wide value with the real part in the low half). Every result is the exact value,
taken as a Fraction, rounded to nearest even with an unbounded exponent, then flushed to +0 below a
biased exponent of 1 or saturated above 254 (1022 for extended). fp_rsqrt and fp_log2 instead follow the table-driven
datapath of ust_fp_rsqrt and ust_fp_log2, whose generated tables they read from rtl/lib.
"""

from fractions import Fraction
import math
import os
import re

EXP_W = 8
EXP_BIAS = 127
EXP_SAT = 255
EXP_MAX = 254
WIDE_FRAC_W = 23
FP24_FRAC_W = 15
WIDE_W = 32
FP24_W = 24
BF_MANT_W = 16
BF_EXP_W = 8

WIDE_ZERO = 0x0000_0000
WIDE_ONE = 0x3F80_0000
WIDE_MAX = 0x7F7F_FFFF
WIDE_SAT = 0x7F80_0000
WIDE_MASK = (1 << WIDE_W) - 1
FP24_MASK = (1 << FP24_W) - 1
BF_MASK = (1 << BF_MANT_W) - 1


# fields and classification

def fields(bits, frac_w=WIDE_FRAC_W):
    """Return (sign, biased exponent, fraction) of a pattern."""
    frac = bits & ((1 << frac_w) - 1)
    exp = (bits >> frac_w) & ((1 << EXP_W) - 1)
    sign = (bits >> (frac_w + EXP_W)) & 1
    return sign, exp, frac


def pack(sign, exp, frac, frac_w=WIDE_FRAC_W):
    return (sign << (frac_w + EXP_W)) | (exp << frac_w) | frac


def is_zero(bits, frac_w=WIDE_FRAC_W):
    return fields(bits, frac_w)[1] == 0


def is_sat(bits, frac_w=WIDE_FRAC_W):
    return fields(bits, frac_w)[1] == EXP_SAT


def sign_of(bits, frac_w=WIDE_FRAC_W):
    return fields(bits, frac_w)[0]


def sat(sign, frac_w=WIDE_FRAC_W):
    return pack(sign, EXP_SAT, 0, frac_w)


def value(bits, frac_w=WIDE_FRAC_W):
    """Exact value of a zero or finite pattern as a Fraction."""
    sign, exp, frac = fields(bits, frac_w)
    if exp == 0:
        return Fraction(0)
    if exp == EXP_SAT:
        raise ValueError("saturated pattern has no finite value")
    mag = Fraction((1 << frac_w) | frac) * Fraction(2) ** (exp - EXP_BIAS - frac_w)
    return -mag if sign else mag


def round_fraction(x, frac_w=WIDE_FRAC_W):
    """Round an exact value to a pattern: nearest even, unbounded exponent, then flush or saturate."""
    return _round(x, frac_w, EXP_W, EXP_BIAS)


def _round(x, frac_w, exp_w, bias):
    x = Fraction(x)
    if x == 0:
        return 0
    sign = 1 if x < 0 else 0
    mag = -x if sign else x
    # e = floor(log2(mag))
    e = mag.numerator.bit_length() - mag.denominator.bit_length()
    if mag < Fraction(2) ** e:
        e -= 1
    scaled = mag / Fraction(2) ** (e - frac_w)
    q = math.floor(scaled)
    rest = scaled - q
    if rest > Fraction(1, 2) or (rest == Fraction(1, 2) and q & 1):
        q += 1
    if q == 1 << (frac_w + 1):
        q >>= 1
        e += 1
    biased = e + bias
    top = (1 << exp_w) - 1
    if biased < 1:
        return 0
    if biased >= top:
        return (sign << (frac_w + exp_w)) | (top << frac_w)
    return (sign << (frac_w + exp_w)) | (biased << frac_w) | (q - (1 << frac_w))


# wide arithmetic

def wide_neg(a):
    return a ^ (1 << (WIDE_W - 1))


def wide_add(a, b):
    if is_sat(a):
        return sat(sign_of(a))
    if is_sat(b):
        return sat(sign_of(b))
    return round_fraction(value(a) + value(b))


def wide_sub(a, b):
    return wide_add(a, wide_neg(b))


def wide_mul(a, b):
    if is_zero(a) or is_zero(b):
        return 0
    if is_sat(a) or is_sat(b):
        return sat(sign_of(a) ^ sign_of(b))
    return round_fraction(value(a) * value(b))


# extended format of sums of squares and solver products: the wide fraction under a 10-bit
# exponent biased by 511, with 0 for zero and 1023 for saturation

XEXP_W = 10
XEXP_BIAS = 511
XEXP_SAT = 1023
XWIDE_W = 1 + XEXP_W + WIDE_FRAC_W


def xfields(bits):
    return (bits >> (XWIDE_W - 1)) & 1, (bits >> WIDE_FRAC_W) & XEXP_SAT, bits & ((1 << WIDE_FRAC_W) - 1)


def xsat(sign):
    return (sign << (XWIDE_W - 1)) | (XEXP_SAT << WIDE_FRAC_W)


def x_is_zero(bits):
    return xfields(bits)[1] == 0


def x_is_sat(bits):
    return xfields(bits)[1] == XEXP_SAT


def xvalue(bits):
    """Exact value of a zero or finite extended pattern as a Fraction."""
    sign, exp, frac = xfields(bits)
    if exp == 0:
        return Fraction(0)
    if exp == XEXP_SAT:
        raise ValueError("saturated pattern has no finite value")
    mag = Fraction((1 << WIDE_FRAC_W) | frac) * Fraction(2) ** (exp - XEXP_BIAS - WIDE_FRAC_W)
    return -mag if sign else mag


def xround(x):
    """Round an exact value to an extended pattern by the rules of round_fraction."""
    return _round(x, WIDE_FRAC_W, XEXP_W, XEXP_BIAS)


def xwiden(a):
    """Wide to extended, exact, with zero and saturation kept."""
    if is_zero(a):
        return 0
    if is_sat(a):
        return xsat(sign_of(a))
    return xround(value(a))


def xmul(a, b):
    """Product of two wide values rounded at the extended range."""
    if is_zero(a) or is_zero(b):
        return 0
    if is_sat(a) or is_sat(b):
        return xsat(sign_of(a) ^ sign_of(b))
    return xround(value(a) * value(b))


def xadd(a, b):
    if x_is_sat(a):
        return xsat(xfields(a)[0])
    if x_is_sat(b):
        return xsat(xfields(b)[0])
    return xround(xvalue(a) + xvalue(b))


def xwide_to_float(bits):
    """Float of an extended pattern; saturation gives an infinity of its sign."""
    if x_is_sat(bits):
        return -math.inf if xfields(bits)[0] else math.inf
    return float(xvalue(bits))


# complex wide values, real part in the low half

def cpack(real, imag):
    return ((imag & WIDE_MASK) << WIDE_W) | (real & WIDE_MASK)


def cunpack(c):
    return c & WIDE_MASK, (c >> WIDE_W) & WIDE_MASK


def cadd(a, b):
    ar, ai = cunpack(a)
    br, bi = cunpack(b)
    return cpack(wide_add(ar, br), wide_add(ai, bi))


def cmul(a, b, conj_b=False):
    ar, ai = cunpack(a)
    br, bi = cunpack(b)
    if conj_b:
        bi = wide_neg(bi)
    real = wide_add(wide_mul(ar, br), wide_neg(wide_mul(ai, bi)))
    imag = wide_add(wide_mul(ar, bi), wide_mul(ai, br))
    return cpack(real, imag)


# conversions between formats

def narrow(a):
    """Wide to fp24."""
    if is_zero(a):
        return 0
    if is_sat(a):
        return sat(sign_of(a), FP24_FRAC_W)
    return round_fraction(value(a), FP24_FRAC_W)


def widen(a):
    """fp24 to wide, exact."""
    if is_zero(a, FP24_FRAC_W):
        return 0
    if is_sat(a, FP24_FRAC_W):
        return sat(sign_of(a, FP24_FRAC_W))
    return (a & FP24_MASK) << (WIDE_FRAC_W - FP24_FRAC_W)


def to_signed(bits, width):
    bits &= (1 << width) - 1
    return bits - (1 << width) if bits >> (width - 1) else bits


def bf_to_fp(mant, exp):
    """Block-floating mantissa and exponent (patterns or signed ints) to fp24."""
    v = Fraction(to_signed(mant, BF_MANT_W)) * Fraction(2) ** (to_signed(exp, BF_EXP_W) - 15)
    if abs(v) < Fraction(2) ** (1 - EXP_BIAS):
        return 0
    return round_fraction(v, FP24_FRAC_W)


def round_half_even(x):
    q = math.floor(x)
    rest = x - q
    if rest > Fraction(1, 2) or (rest == Fraction(1, 2) and q & 1):
        q += 1
    return q


def fp_to_bf_int(a, exp):
    """Wide value and block exponent to the 16-bit mantissa as a signed int."""
    top = (1 << (BF_MANT_W - 1)) - 1
    bottom = -(1 << (BF_MANT_W - 1))
    if is_zero(a):
        return 0
    if is_sat(a):
        return bottom if sign_of(a) else top
    n = round_half_even(value(a) * Fraction(2) ** (15 - to_signed(exp, BF_EXP_W)))
    return max(bottom, min(top, n))


def fp_to_bf(a, exp):
    """As fp_to_bf_int, returned as the 16-bit pattern of the port."""
    return fp_to_bf_int(a, exp) & BF_MASK


# Python numbers to and from patterns

def float_to_wide(x):
    """Nearest even wide pattern of a float; infinities give saturation."""
    if math.isnan(x):
        raise ValueError("NaN has no wide pattern")
    if math.isinf(x):
        return sat(1 if x < 0 else 0)
    return round_fraction(Fraction(x))


def float_to_fp24(x):
    if math.isnan(x):
        raise ValueError("NaN has no fp24 pattern")
    if math.isinf(x):
        return sat(1 if x < 0 else 0, FP24_FRAC_W)
    return round_fraction(Fraction(x), FP24_FRAC_W)


def wide_to_float(bits):
    """Float of a wide pattern; saturation gives an infinity of its sign."""
    if is_sat(bits):
        return -math.inf if sign_of(bits) else math.inf
    return float(value(bits))


def fp24_to_float(bits):
    if is_sat(bits, FP24_FRAC_W):
        return -math.inf if sign_of(bits, FP24_FRAC_W) else math.inf
    return float(value(bits, FP24_FRAC_W))


def complex_to_cwide(z):
    z = complex(z)
    return cpack(float_to_wide(z.real), float_to_wide(z.imag))


def cwide_to_complex(c):
    real, imag = cunpack(c)
    return complex(wide_to_float(real), wide_to_float(imag))


def complex_to_cfp24(z):
    z = complex(z)
    return (float_to_fp24(z.imag) << FP24_W) | float_to_fp24(z.real)


def cfp24_to_complex(c):
    return complex(fp24_to_float(c & FP24_MASK), fp24_to_float(c >> FP24_W))


def cwiden(c):
    """Complex fp24 to complex wide, exact."""
    return cpack(widen(c & FP24_MASK), widen(c >> FP24_W))


def cnarrow(c):
    real, imag = cunpack(c)
    return (narrow(imag) << FP24_W) | narrow(real)


# reciprocal square root and log2, bit-exact to the table-driven datapath

_TABLE_DIR = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "rtl", "lib")
_tables = {}


def _table(name):
    """Coefficients (c0, c1, c2) of a generated table, read from its Verilog file."""
    if name not in _tables:
        with open(os.path.join(_TABLE_DIR, name + ".v")) as handle:
            text = handle.read()
        widths = [int(re.search(rf"localparam {field} = (\d+);", text).group(1)) for field in ("C0_W", "C1_W", "C2_W")]
        rows = []
        for match in re.finditer(r"'d(\d+):\s+table_word = \d+'h([0-9a-f]+);", text):
            word = int(match.group(2), 16)
            c2 = to_signed(word, widths[2])
            c1 = to_signed(word >> widths[2], widths[1])
            c0 = to_signed(word >> (widths[1] + widths[2]), widths[0])
            assert int(match.group(1)) == len(rows)
            rows.append((c0, c1, c2))
        _tables[name] = rows
    return _tables[name]


def _quadratic(coefs, t, t_w):
    c0, c1, c2 = coefs
    inner = c1 + ((c2 * t) >> t_w)
    return c0 + ((inner * t) >> t_w)


def fp_rsqrt(a):
    """Reciprocal square root as ust_fp_rsqrt computes it (within 2 ulp of the exact value)."""
    sign, exp, frac = fields(a)
    if sign or exp == 0:
        return WIDE_SAT
    if exp == EXP_SAT:
        return WIDE_ZERO
    index = ((1 - (exp & 1)) << 7) | (frac >> 16)
    value = _quadratic(_table("ust_fp_rsqrt_table")[index], frac & 0xFFFF, 16)
    half = (exp - EXP_BIAS) >> 1
    return round_fraction(Fraction(value, 1 << 30) / Fraction(2) ** half)


def fp_log2(a):
    """log2 as ust_fp_log2 computes it (within 2^-20 plus one ulp of the exact value)."""
    sign, exp, frac = fields(a)
    if sign or exp == 0:
        return sat(1)
    if exp == EXP_SAT:
        return WIDE_SAT
    value = _quadratic(_table("ust_fp_log2_table")[frac >> 17], frac & 0x1_FFFF, 17)
    return round_fraction(Fraction(((exp - EXP_BIAS) << 30) + value, 1 << 30))
