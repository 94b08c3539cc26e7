import os

# the matrices here are at most 64 x 64, and a threaded BLAS only adds contention
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")

import struct

import numpy as np

FP24_BITS = 16
WIDE_BITS = 24
EXP_BIAS = 127
MIN_NORMAL = 2.0**-126
WIDE_MAX = float(np.finfo(np.float32).max)
WIDE_SAT_BITS = 0x7F800000


# nearest even at bits significant bits, unbounded exponent, then flush below 2^-126
# and saturate at 2^128; saturation is held as an infinity of its sign
def round_sig(x, bits):
    x = np.asarray(x, dtype=np.float64)
    mant, expo = np.frexp(x)
    mant = np.rint(mant * 2.0**bits) / 2.0**bits
    y = np.ldexp(mant, expo)
    y = np.where(np.abs(y) < MIN_NORMAL, 0.0, y)
    y = np.where(np.abs(y) >= 2.0**128, np.copysign(np.inf, x), y)
    return y


# the extended format of the solver and the sums of squares: 24 significant bits, flushed below
# 2^-510 and saturated at 2^512
def extended(x):
    x = np.asarray(x, dtype=np.float64)
    mant, expo = np.frexp(x)
    y = np.ldexp(np.rint(mant * 2.0**WIDE_BITS) / 2.0**WIDE_BITS, expo)
    y = np.where(np.abs(y) < 2.0**-510, 0.0, y)
    return np.where(np.abs(y) >= 2.0**512, np.copysign(np.inf, x), y)


def round_cplx(z, bits):
    z = np.asarray(z, dtype=np.complex128)
    return round_sig(z.real, bits) + 1j * round_sig(z.imag, bits)


def fp24(z):
    if np.iscomplexobj(z):
        return round_cplx(z, FP24_BITS)
    return round_sig(z, FP24_BITS)


def wide(z):
    if np.iscomplexobj(z):
        return round_cplx(z, WIDE_BITS)
    return round_sig(z, WIDE_BITS)


# wide fields

def wide_value(bits):
    bits &= 0xFFFFFFFF
    expo = (bits >> 23) & 0xFF
    sign = -1.0 if bits >> 31 else 1.0
    if expo == 0:
        return 0.0
    if expo == 255:
        return sign * np.inf
    return struct.unpack("<f", struct.pack("<I", bits))[0]


def wide_bits(value):
    value = float(round_sig(value, WIDE_BITS))
    if value == 0.0:
        return 0
    if np.isinf(value):
        return WIDE_SAT_BITS | (0x80000000 if value < 0 else 0)
    return struct.unpack("<I", struct.pack("<f", value))[0]


def wide_exponent(bits):
    return (bits >> 23) & 0xFF


def wide_sign(bits):
    return (bits >> 31) & 1


def wide_positive_finite(bits):
    return wide_sign(bits) == 0 and 1 <= wide_exponent(bits) <= 254


# block-floating matrices

# biased exponent of each nonzero fp24 or wide value, 0 for zero
def biased_exponent(x):
    x = np.abs(np.asarray(x, dtype=np.float64))
    _, expo = np.frexp(x)
    return np.where(x == 0.0, 0, expo - 1 + EXP_BIAS)


# shared exponent of a row or column of fp24 values, as the output conversion sets it
def bf_exponent(values):
    values = np.asarray(values, dtype=np.complex128)
    parts = np.concatenate([values.real.ravel(), values.imag.ravel()])
    if not np.any(parts != 0.0):
        return 0
    emax = int(np.max(biased_exponent(parts)))
    return int(min(max(emax - 126, -128), 127))


# mantissas of a vector at exponent expo: nearest even, saturated to 16 bits
def bf_quantize(values, expo):
    values = np.asarray(values, dtype=np.complex128)
    scale = 2.0 ** (15 - expo)
    re = np.clip(np.rint(values.real * scale), -32768, 32767).astype(np.int64)
    im = np.clip(np.rint(values.imag * scale), -32768, 32767).astype(np.int64)
    return re, im


def bf_value(re, im, expo):
    scale = 2.0 ** (expo - 15)
    return np.asarray(re, dtype=np.float64) * scale + 1j * np.asarray(im, dtype=np.float64) * scale


def element_word(re, im):
    return (int(re) & 0xFFFF) | ((int(im) & 0xFFFF) << 16)


def word_element(word):
    re = word & 0xFFFF
    im = (word >> 16) & 0xFFFF
    re = re - 0x10000 if re & 0x8000 else re
    im = im - 0x10000 if im & 0x8000 else im
    return re, im


def signed_byte(b):
    return b - 256 if b & 0x80 else b


# fp24 value of a block-floating element: exact, with parts below 2^-126 flushed
def to_fp24_exact(z):
    z = np.asarray(z, dtype=np.complex128)
    re = np.where(np.abs(z.real) < MIN_NORMAL, 0.0, z.real)
    im = np.where(np.abs(z.imag) < MIN_NORMAL, 0.0, z.imag)
    return re + 1j * im


# (exponent bytes, element bytes) of a matrix with one exponent per row
def encode_rows(matrix):
    matrix = np.atleast_2d(np.asarray(matrix, dtype=np.complex128))
    expos = bytearray()
    elems = bytearray()
    for row in matrix:
        expo = bf_exponent(row)
        re, im = bf_quantize(row, expo)
        expos.append(expo & 0xFF)
        for a, b in zip(re, im):
            elems += struct.pack("<I", element_word(a, b))
    return bytes(expos), bytes(elems)


def decode_rows(expo_bytes, elem_bytes, rows, cols):
    out = np.zeros((rows, cols), dtype=np.complex128)
    for r in range(rows):
        expo = signed_byte(expo_bytes[r])
        for c in range(cols):
            (word,) = struct.unpack_from("<I", elem_bytes, 4 * (r * cols + c))
            re, im = word_element(word)
            out[r, c] = bf_value(re, im, expo)
    return out


# memory image with one exponent per row, so V (M x L) is passed transposed
def matrix_image(matrix):
    expos, elems = encode_rows(matrix)
    head = bytearray(64)
    head[: len(expos)] = expos
    return bytes(head) + elems


def image_matrix(image, rows, cols):
    return decode_rows(image[:rows], image[64:], rows, cols)
