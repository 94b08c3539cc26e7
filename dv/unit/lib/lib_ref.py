"""Reference results for the library tests, computed from Fractions apart from ust_fp."""

from decimal import Decimal, localcontext
from fractions import Fraction
import math

BIAS = 127
SAT_EXP = 255


def split(bits, frac_w):
    return (bits >> (frac_w + 8)) & 1, (bits >> frac_w) & 0xFF, bits & ((1 << frac_w) - 1)


def kind(bits, frac_w=23):
    exp = split(bits, frac_w)[1]
    return "zero" if exp == 0 else "sat" if exp == SAT_EXP else "num"


def exact(bits, frac_w=23):
    sign, exp, frac = split(bits, frac_w)
    if exp == 0:
        return Fraction(0)
    mag = Fraction(2**frac_w + frac, 2**frac_w) * Fraction(2) ** (exp - BIAS)
    return -mag if sign else mag


def saturated(sign, frac_w=23):
    return (sign << (frac_w + 8)) | (SAT_EXP << frac_w)


def encode(x, frac_w=23):
    """Pattern of a value known to be representable with E from 1 to 254."""
    sign = int(x < 0)
    mag = abs(x)
    e = math.floor(math.log2(mag))
    while Fraction(2) ** e > mag:
        e -= 1
    while Fraction(2) ** (e + 1) <= mag:
        e += 1
    steps = mag / Fraction(2) ** (e - frac_w)
    assert steps.denominator == 1 and 2**frac_w <= steps < 2 ** (frac_w + 1)
    return (sign << (frac_w + 8)) | ((e + BIAS) << frac_w) | (int(steps) - 2**frac_w)


def nearest(x, frac_w=23):
    """Nearest value with frac_w fraction bits, ties to the even neighbour, exponent unbounded."""
    if x == 0:
        return Fraction(0)
    mag = abs(x)
    e = math.floor(math.log2(mag))
    while Fraction(2) ** e > mag:
        e -= 1
    while Fraction(2) ** (e + 1) <= mag:
        e += 1
    ulp = Fraction(2) ** (e - frac_w)
    steps_low = mag // ulp
    low = steps_low * ulp
    high = low + ulp
    if mag - low < high - mag:
        pick = low
    elif high - mag < mag - low:
        pick = high
    else:
        pick = low if steps_low % 2 == 0 else high
    return pick if x > 0 else -pick


def finish(x, frac_w=23):
    """Round, then flush below the smallest normal or saturate above the largest finite value."""
    r = nearest(x, frac_w)
    largest = (2 - Fraction(1, 2**frac_w)) * Fraction(2) ** (254 - BIAS)
    if abs(r) < Fraction(2) ** (1 - BIAS):
        return 0
    if abs(r) > largest:
        return saturated(int(r < 0), frac_w)
    return encode(r, frac_w)


def add(a, b):
    if kind(a) == "sat":
        return saturated(a >> 31)
    if kind(b) == "sat":
        return saturated(b >> 31)
    return finish(exact(a) + exact(b))


def mul(a, b):
    if kind(a) == "zero" or kind(b) == "zero":
        return 0
    if kind(a) == "sat" or kind(b) == "sat":
        return saturated((a ^ b) >> 31)
    return finish(exact(a) * exact(b))


def fms(c, a, b):
    """c - a b rounded once, with the saturation rules of add and multiply."""
    if kind(a) == "zero" or kind(b) == "zero":
        product = "zero"
    elif kind(a) == "sat" or kind(b) == "sat":
        product = "sat"
    else:
        product = "num"
    if kind(c) == "sat":
        return saturated(c >> 31)
    if product == "sat":
        return saturated(((a ^ b) >> 31) ^ 1)
    if product == "zero":
        return 0 if kind(c) == "zero" else c
    return finish(exact(c) - exact(a) * exact(b))


def negate(a):
    return a ^ 0x8000_0000


def cadd(a, b):
    mask = 0xFFFF_FFFF
    return (add(a >> 32, b >> 32) << 32) | add(a & mask, b & mask)


def cmul(a, b, conj_b):
    mask = 0xFFFF_FFFF
    ar, ai, br, bi = a & mask, a >> 32, b & mask, b >> 32
    if conj_b:
        bi = negate(bi)
    real = add(mul(ar, br), negate(mul(ai, bi)))
    imag = add(mul(ar, bi), mul(ai, br))
    return (imag << 32) | real


def narrow(a):
    if kind(a) == "zero":
        return 0
    if kind(a) == "sat":
        return saturated(a >> 31, 15)
    return finish(exact(a), 15)


def widen(a):
    if kind(a, 15) == "zero":
        return 0
    if kind(a, 15) == "sat":
        return saturated(a >> 23)
    return encode(exact(a, 15))


def signed(bits, width):
    return bits - (1 << width) if bits >> (width - 1) & 1 else bits


def bf_to_fp(mant, exp):
    x = Fraction(signed(mant, 16)) * Fraction(2) ** (signed(exp, 8) - 15)
    if abs(x) < Fraction(2) ** -126:
        return 0
    return encode(x, 15)


def fp_to_bf(a, exp):
    if kind(a) == "zero":
        n = 0
    elif kind(a) == "sat":
        n = -32768 if a >> 31 else 32767
    else:
        # round() of a Fraction takes ties to even
        n = min(32767, max(-32768, round(exact(a) * Fraction(2) ** (15 - signed(exp, 8)))))
    return n & 0xFFFF


def to_decimal(x):
    return Decimal(x.numerator) / Decimal(x.denominator)


def rsqrt_error(a, y):
    """Distance of y from 1/sqrt(a) in ulp of the exact result, for positive finite a."""
    with localcontext() as ctx:
        ctx.prec = 60
        want = 1 / to_decimal(exact(a)).sqrt()
        got = to_decimal(exact(y))
        binade = math.frexp(float(want))[1] - 1
        # at a power of two the smaller ulp is taken
        binade = min(binade, split(y, 23)[1] - BIAS) if kind(y) == "num" else binade
        return float(abs(got - want) / Decimal(2) ** (binade - 23))


def recip_error(a, y):
    """Distance of y from 1/a in ulp of the exact result, for positive finite a."""
    want = 1 / exact(a)
    binade = math.floor(math.log2(want))
    while Fraction(2) ** binade > want:
        binade -= 1
    while Fraction(2) ** (binade + 1) <= want:
        binade += 1
    return float(abs(exact(y) - want) / Fraction(2) ** (binade - 23))


def log2_error(a, y):
    """Distance of y from log2(a) and the allowed distance 2^-20 + 1 ulp, for positive finite a."""
    with localcontext() as ctx:
        ctx.prec = 60
        want = to_decimal(exact(a)).ln() / Decimal(2).ln()
        got = to_decimal(exact(y)) if kind(y) != "sat" else Decimal(10) ** 40
        ulp = Decimal(0)
        if want != 0:
            ulp = Decimal(2) ** (math.frexp(float(abs(want)))[1] - 1 - 23)
        return float(abs(got - want)), float(Decimal(2) ** -20 + ulp)


# Extended format of the solver's products and reciprocals: a 10-bit exponent biased by 511,
# 0 for zero and 1023 for saturation, the same 23-bit fraction.
X_EXP_W = 10
X_BIAS = 511
X_SAT_EXP = 1023
X_SIGN_SHIFT = 23 + X_EXP_W


def x_split(bits):
    return (bits >> X_SIGN_SHIFT) & 1, (bits >> 23) & X_SAT_EXP, bits & ((1 << 23) - 1)


def x_kind(bits):
    exp = x_split(bits)[1]
    return "zero" if exp == 0 else "sat" if exp == X_SAT_EXP else "num"


def x_exact(bits):
    sign, exp, frac = x_split(bits)
    if exp == 0:
        return Fraction(0)
    mag = Fraction(2**23 + frac, 2**23) * Fraction(2) ** (exp - X_BIAS)
    return -mag if sign else mag


def x_saturated(sign):
    return (sign << X_SIGN_SHIFT) | (X_SAT_EXP << 23)


def x_finish(x):
    """Round to 23 fraction bits, then flush or saturate at the ends of the extended range."""
    r = nearest(x)
    if r == 0 or abs(r) < Fraction(2) ** (1 - X_BIAS):
        return 0
    if abs(r) > (2 - Fraction(1, 2**23)) * Fraction(2) ** (X_SAT_EXP - 1 - X_BIAS):
        return x_saturated(int(r < 0))
    mag = abs(r)
    e = math.floor(math.log2(mag))
    while Fraction(2) ** e > mag:
        e -= 1
    while Fraction(2) ** (e + 1) <= mag:
        e += 1
    steps = mag / Fraction(2) ** (e - 23)
    assert steps.denominator == 1
    return (int(r < 0) << X_SIGN_SHIFT) | ((e + X_BIAS) << 23) | (int(steps) - 2**23)


def x_from_wide(a):
    """The same value in the extended format (exact, zero and saturation kept)."""
    if kind(a) == "zero":
        return 0
    if kind(a) == "sat":
        return x_saturated(a >> 31)
    return x_finish(exact(a))


def x_negate(a):
    return a ^ (1 << X_SIGN_SHIFT)


def mul_x(a, b):
    """Product of two wide operands rounded once into the extended format."""
    if kind(a) == "zero" or kind(b) == "zero":
        return 0
    if kind(a) == "sat" or kind(b) == "sat":
        return x_saturated((a ^ b) >> 31)
    return x_finish(exact(a) * exact(b))


def mul_xx(a, b):
    """Product of two extended operands rounded once into the extended format."""
    if x_kind(a) == "zero" or x_kind(b) == "zero":
        return 0
    if x_kind(a) == "sat" or x_kind(b) == "sat":
        return x_saturated((a ^ b) >> X_SIGN_SHIFT)
    return x_finish(x_exact(a) * x_exact(b))


def x_rsqrt_error(a, y):
    """Distance of an extended y from 1/sqrt(a) in ulp of the exact result, for positive finite a."""
    with localcontext() as ctx:
        ctx.prec = 60
        value = x_exact(a)
        want = 1 / (Decimal(value.numerator) / Decimal(value.denominator)).sqrt()
        got = Decimal(x_exact(y).numerator) / Decimal(x_exact(y).denominator)
        binade = math.floor(want.ln() / Decimal(2).ln())
        while Decimal(2) ** binade > want:
            binade -= 1
        while Decimal(2) ** (binade + 1) <= want:
            binade += 1
        # at a power of two the smaller ulp is taken
        if x_kind(y) == "num":
            binade = min(binade, x_split(y)[1] - X_BIAS)
        return float(abs(got - want) / Decimal(2) ** (binade - 23))


def add_x(a, b):
    if x_kind(a) == "sat":
        return x_saturated(a >> X_SIGN_SHIFT)
    if x_kind(b) == "sat":
        return x_saturated(b >> X_SIGN_SHIFT)
    return x_finish(x_exact(a) + x_exact(b))


def cmul_x(a, b, conj_b):
    mask = 0xFFFF_FFFF
    ar, ai, br, bi = a & mask, a >> 32, b & mask, b >> 32
    if conj_b:
        bi = negate(bi)
    real = add_x(mul_x(ar, br), x_negate(mul_x(ai, bi)))
    imag = add_x(mul_x(ar, bi), mul_x(ai, br))
    return (imag << (X_SIGN_SHIFT + 1)) | real


def fms_x(c, a, b):
    """Wide c minus the product of extended a and b, rounded once into the wide format."""
    if x_kind(a) == "zero" or x_kind(b) == "zero":
        product = "zero"
    elif x_kind(a) == "sat" or x_kind(b) == "sat":
        product = "sat"
    else:
        product = "num"
    if kind(c) == "sat":
        return saturated(c >> 31)
    if product == "sat":
        return saturated(((a ^ b) >> X_SIGN_SHIFT) ^ 1)
    if product == "zero":
        return 0 if kind(c) == "zero" else c
    return finish(exact(c) - x_exact(a) * x_exact(b))


def x_recip_error(a, y):
    """Distance of an extended y from 1/a in ulp of the exact result, for positive finite a."""
    want = 1 / exact(a)
    binade = math.floor(math.log2(want))
    while Fraction(2) ** binade > want:
        binade -= 1
    while Fraction(2) ** (binade + 1) <= want:
        binade += 1
    return float(abs(x_exact(y) - want) / Fraction(2) ** (binade - 23))
