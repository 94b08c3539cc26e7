import random
import re
from fractions import Fraction
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

import lib_ref
import ust_fp

CLOCK_NS = 2.5


def header_latencies():
    """Pipeline latencies as the shared format header defines them."""
    text = (Path(__file__).resolve().parents[3] / "rtl" / "include" / "ust_fmt.vh").read_text()
    values = {}
    for name, expr in re.findall(r"localparam\s+(UST_\w+_LAT)\s*=\s*([^;]+);", text):
        for known, value in values.items():
            expr = re.sub(rf"\b{known}\b", str(value), expr)
        if not re.fullmatch(r"[0-9+\s]+", expr):
            raise ValueError(f"cannot read {name} = {expr}")
        values[name] = sum(int(term) for term in expr.split("+"))
    return values


LATENCY = header_latencies()
ADD_LAT = LATENCY["UST_ADD_LAT"]
MUL_LAT = LATENCY["UST_MUL_LAT"]
CMUL_LAT = LATENCY["UST_CMUL_LAT"]
RSQRT_LAT = LATENCY["UST_RSQRT_LAT"]
LOG2_LAT = LATENCY["UST_LOG2_LAT"]
RECIP_RSQRT_LAT = LATENCY["UST_RECIP_RSQRT_LAT"]
FMS_LAT = LATENCY["UST_FMS_LAT"]

WIDE_MIN = 0x0080_0000
WIDE_MAX = 0x7F7F_FFFF
WIDE_SAT_POS = 0x7F80_0000
WIDE_SAT_NEG = 0xFF80_0000


def wide(sign, exp, frac):
    assert 0 <= exp <= 255 and 0 <= frac < 1 << 23 and sign in (0, 1)
    return (sign << 31) | (exp << 23) | frac


def one_at(power, frac=0, sign=0):
    return wide(sign, power + 127, frac)


def random_wide(rng, special=0.03):
    """Wide pattern over the whole exponent range, with zeros and saturation now and then."""
    pick = rng.random()
    if pick < special:
        return wide(rng.getrandbits(1), 0, rng.getrandbits(23))
    if pick < 2 * special:
        return wide(rng.getrandbits(1), 255, rng.getrandbits(23) if rng.random() < 0.5 else 0)
    return wide(rng.getrandbits(1), rng.randint(1, 254), rng.getrandbits(23))


def random_mid(rng, low=-40, high=40):
    return wide(rng.getrandbits(1), 127 + rng.randint(low, high), rng.getrandbits(23))


def near_pair(rng):
    """Two addends of close magnitude, mostly of opposite sign."""
    a = random_wide(rng, special=0.0)
    exp = (a >> 23) & 0xFF
    frac = a & 0x7F_FFFF
    step = rng.choice([0, 1, 2, 3, rng.getrandbits(4), rng.getrandbits(12)])
    frac_b = (frac + rng.choice([-1, 1]) * step) & 0x7F_FFFF
    exp_b = min(254, max(1, exp + rng.choice([0, 0, 0, 1, -1])))
    sign_b = (a >> 31) ^ (1 if rng.random() < 0.8 else 0)
    return a, wide(sign_b, exp_b, frac_b)


def ieee_add(a, b):
    x = np.array([a, b], dtype=np.uint32).view(np.float32)
    return int(np.array([x[0] + x[1]], dtype=np.float32).view(np.uint32)[0])


def ieee_mul(a, b):
    x = np.array([a, b], dtype=np.uint32).view(np.float32)
    return int(np.array([x[0] * x[1]], dtype=np.float32).view(np.uint32)[0])


def ieee_comparable(a, b, y):
    """IEEE single rounding agrees with the wide rules for normal operands and a mid-range result."""
    for v in (a, b, y):
        exp = (v >> 23) & 0xFF
        if exp < 2 or exp > 253:
            return False
    return True


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
    await FallingEdge(dut.clk)


async def stream(dut, inputs, outputs, vectors, latency):
    """Drive one vector a cycle and return the outputs of each, latency cycles later."""
    results = []
    depth = max(latency, 1)
    for cycle in range(len(vectors) + depth):
        await FallingEdge(dut.clk)
        if cycle >= depth:
            results.append(tuple(o.value.to_unsigned() for o in outputs))
        if cycle < len(vectors):
            for handle, data in zip(inputs, vectors[cycle]):
                handle.value = data
    return results


class Tally:
    def __init__(self, dut, name):
        self.dut = dut
        self.name = name
        self.count = 0
        self.cross = 0
        self.errors = []

    def check(self, vector, got, want, model, what=""):
        self.count += 1
        if got != want or model != want:
            self.errors.append(f"{what} in={[hex(v) for v in vector]} rtl={got:#x} ref={want:#x} model={model:#x}")

    def done(self):
        cross = f", {self.cross} also checked against IEEE single" if self.cross else ""
        self.dut._log.info(f"{self.name}: {self.count} vectors{cross}, {len(self.errors)} mismatches")
        for line in self.errors[:20]:
            self.dut._log.error(f"{self.name}: {line}")
        assert self.count > 0, f"{self.name}: no vectors"
        assert not self.errors, f"{self.name}: {len(self.errors)} mismatches"


def add_directed():
    zeros = [0x0000_0000, 0x8000_0000, 0x0000_0001, 0x807F_FFFF, 0x0040_0000, 0x8012_3456]
    sats = [WIDE_SAT_POS, WIDE_SAT_NEG, 0x7FFF_FFFF, 0xFF81_2345]
    nums = [one_at(0), one_at(0, sign=1), WIDE_MIN, WIDE_MAX, WIDE_MAX | 1 << 31, one_at(-100, 0x12345)]
    vectors = []
    for group_a in (zeros, sats, nums):
        for group_b in (zeros, sats, nums):
            vectors += [(x, y) for x in group_a for y in group_b]
    vectors += [
        # overflow and the tie at the top
        (WIDE_MAX, WIDE_MAX),
        (WIDE_MAX, one_at(127 - 24)),
        (WIDE_MAX, one_at(127 - 24, 1)),
        (WIDE_MAX, one_at(127 - 25, 0x7F_FFFF)),
        (one_at(127, 0, 1), one_at(127, 0, 1)),
        # underflow and the smallest normal
        (one_at(-126, 1), one_at(-126, 0, 1)),
        (one_at(-126, 0x40_0000), one_at(-126, 0, 1)),
        (WIDE_MIN, one_at(-126, 1, 1)),
        (one_at(-125), one_at(-126, 0, 1)),
        (one_at(-125, 1), one_at(-126, 0, 1)),
        (one_at(-124), one_at(-125, 0x7F_FFFF, 1)),
        (one_at(-125), one_at(-126, 0x7F_FFFF, 1)),
        (one_at(-125, 1), one_at(-126, 0x7F_FFFF, 1)),
        # ties to even
        (one_at(0), one_at(-24)),
        (one_at(0, 1), one_at(-24)),
        (one_at(0, 2), one_at(-24)),
        (one_at(0), one_at(-24, 1)),
        (one_at(0, 0x7F_FFFF), one_at(-24)),
        (one_at(0, 0x7F_FFFF), one_at(-23)),
        (one_at(1), one_at(-24, 0, 1)),
        (one_at(1), one_at(-25, 0, 1)),
        (one_at(1, 1), one_at(-23, 0, 1)),
        # exact and massive cancellation
        (one_at(5, 0x12345), one_at(5, 0x12345, 1)),
        (one_at(5, 0x12345, 1), one_at(5, 0x12345)),
        (one_at(0, 1), one_at(0, 0, 1)),
        (one_at(0), one_at(-1, 0x7F_FFFF, 1)),
        (one_at(-1, 0x7F_FFFF, 1), one_at(0)),
        (one_at(-120, 0x40_0000), one_at(-120, 0x3F_FFFF, 1)),
        (one_at(-126, 0x7F_FFFF), one_at(-126, 0x7F_FFFE, 1)),
    ]
    # far-apart exponents on both sides of the sticky limit
    for shift in list(range(20, 32)) + [40, 100, 200, 252]:
        base = max(0, shift - 126)
        for frac in (0, 1, 0x7F_FFFF, 0x40_0000):
            for sign in (0, 1):
                vectors.append((one_at(base, frac), one_at(base - shift, 0x55_5555, sign)))
                vectors.append((one_at(base - shift, 0x40_0000, sign), one_at(base, frac)))
    vectors.append((one_at(100), one_at(-100, 0, 1)))
    vectors.append((one_at(127, 0x7F_FFFF), one_at(-126, 0, 1)))
    return vectors


@cocotb.test()
async def test_add(dut):
    rng = random.Random(11)
    vectors = add_directed()
    vectors += [(random_wide(rng), random_wide(rng)) for _ in range(6000)]
    vectors += [near_pair(rng) for _ in range(6000)]
    vectors += [(random_mid(rng), random_mid(rng, -30, 30)) for _ in range(4000)]
    await start(dut)
    results = await stream(dut, [dut.add_a, dut.add_b], [dut.add_y], vectors, ADD_LAT)
    tally = Tally(dut, "ust_fp_add")
    for (a, b), (y,) in zip(vectors, results):
        want = lib_ref.add(a, b)
        tally.check((a, b), y, want, ust_fp.wide_add(a, b))
        if ieee_comparable(a, b, want):
            tally.cross += 1
            if ieee_add(a, b) != want:
                tally.errors.append(f"IEEE disagrees with reference for {a:#x} + {b:#x}")
    assert tally.cross > 1000
    tally.done()


def product_near(rng, target, rounds_up):
    """Operands whose product lies just below 2^target, within half an ulp of it or beyond."""
    while True:
        ma = rng.randint(1 << 23, (1 << 24) - 1)
        mb = ((1 << 47) - 1) // ma
        short = (1 << 47) - ma * mb
        if (short < 1 << 22) != rounds_up or short == 1 << 22 or mb < 1 << 23:
            continue
        exp_a = rng.randint(max(-126, target - 128), min(127, target + 125))
        exp_b = target - 1 - exp_a
        return (wide(0, exp_a + 127, ma - (1 << 23)),
                wide(rng.getrandbits(1), exp_b + 127, mb - (1 << 23)))


def product_tie(rng):
    """Operands whose exact product lies halfway between two neighbours."""
    while True:
        zeros = rng.randint(6, 18)
        odd = rng.randrange(1, 1 << (24 - zeros), 2)
        ma = odd << zeros
        if ma < 1 << 23:
            continue
        keep = rng.choice([23, 24])
        free = keep - zeros
        low = (pow(odd, -1, 1 << free) << (keep - 1 - zeros)) % (1 << free)
        mb = low + (rng.randrange(1 << (24 - free)) << free)
        if not (1 << 23) <= mb < (1 << 24):
            continue
        product = ma * mb
        low_w = 24 if product >> 47 else 23
        if product & ((1 << low_w) - 1) == 1 << (low_w - 1):
            return (wide(rng.getrandbits(1), 127, ma - (1 << 23)),
                    wide(rng.getrandbits(1), 127 + rng.randint(-5, 5), mb - (1 << 23)))


def mul_directed(rng):
    zeros = [0x0000_0000, 0x8000_0000, 0x0000_0001, 0x807F_FFFF]
    sats = [WIDE_SAT_POS, WIDE_SAT_NEG, 0x7FFF_FFFF, 0xFF81_2345]
    nums = [one_at(0), one_at(0, sign=1), WIDE_MIN, WIDE_MAX, one_at(-100, 0x12345, 1)]
    vectors = []
    for group_a in (zeros, sats, nums):
        for group_b in (zeros, sats, nums):
            vectors += [(x, y) for x in group_a for y in group_b]
    vectors += [
        (one_at(127), one_at(1)),
        (one_at(64), one_at(64, 0, 1)),
        (one_at(63, 0x7F_FFFF), one_at(64)),
        (WIDE_MAX, one_at(0, 1)),
        (one_at(-63), one_at(-63)),
        (one_at(-63), one_at(-64)),
        (one_at(-100), one_at(-100)),
        (WIDE_MIN, one_at(-1, 0x7F_FFFF)),
        (WIDE_MIN, one_at(0, 0, 1)),
    ]
    for target in (-126, 128, 0):
        for rounds_up in (True, False):
            vectors += [product_near(rng, target, rounds_up) for _ in range(8)]
    vectors += [product_tie(rng) for _ in range(40)]
    return vectors


@cocotb.test()
async def test_mul(dut):
    rng = random.Random(12)
    vectors = mul_directed(rng)
    vectors += [(random_wide(rng), random_wide(rng)) for _ in range(6000)]
    vectors += [(random_mid(rng, -80, 80), random_mid(rng, -80, 80)) for _ in range(6000)]
    await start(dut)
    results = await stream(dut, [dut.mul_a, dut.mul_b], [dut.mul_y], vectors, MUL_LAT)
    tally = Tally(dut, "ust_fp_mul")
    for (a, b), (y,) in zip(vectors, results):
        want = lib_ref.mul(a, b)
        tally.check((a, b), y, want, ust_fp.wide_mul(a, b))
        if ieee_comparable(a, b, want):
            tally.cross += 1
            if ieee_mul(a, b) != want:
                tally.errors.append(f"IEEE disagrees with reference for {a:#x} * {b:#x}")
    assert tally.cross > 1000
    tally.done()


def cpair(real, imag):
    return (imag << 32) | real


def random_complex(rng, mid):
    if mid:
        return cpair(random_mid(rng, -20, 20), random_mid(rng, -20, 20))
    return cpair(random_wide(rng), random_wide(rng))


@cocotb.test()
async def test_cadd(dut):
    rng = random.Random(13)
    vectors = []
    for _ in range(3000):
        a, b = near_pair(rng)
        c, d = random_wide(rng), random_wide(rng)
        vectors.append((cpair(a, c), cpair(b, d)) if rng.random() < 0.5 else (cpair(c, a), cpair(d, b)))
    vectors += [(cpair(WIDE_SAT_POS, 0x8000_0001), cpair(WIDE_SAT_NEG, 0x0000_0000)),
                (cpair(one_at(3), one_at(3)), cpair(one_at(3, 0, 1), one_at(-21, 0, 1)))]
    await start(dut)
    results = await stream(dut, [dut.cadd_a, dut.cadd_b], [dut.cadd_y], vectors, ADD_LAT)
    tally = Tally(dut, "ust_cadd")
    for (a, b), (y,) in zip(vectors, results):
        tally.check((a, b), y, lib_ref.cadd(a, b), ust_fp.cadd(a, b))
    tally.done()


@cocotb.test()
async def test_cmul(dut):
    rng = random.Random(14)
    vectors = []
    specials = [0, 0x8000_0000, WIDE_SAT_POS, WIDE_SAT_NEG, one_at(0), one_at(0, 0, 1), WIDE_MAX, WIDE_MIN]
    for real in specials:
        for imag in specials:
            for conj in (0, 1):
                vectors.append((cpair(real, imag), cpair(imag, real), conj))
                vectors.append((cpair(one_at(2, 0x1234), one_at(-3, 0x55)), cpair(real, imag), conj))
    # a times its own conjugate has an exactly cancelling imaginary part
    for _ in range(200):
        z = random_complex(rng, True)
        vectors.append((z, z, 1))
    for _ in range(6000):
        vectors.append((random_complex(rng, rng.random() < 0.6), random_complex(rng, rng.random() < 0.6),
                        rng.getrandbits(1)))
    await start(dut)
    results = await stream(dut, [dut.cmul_a, dut.cmul_b, dut.cmul_conj_b], [dut.cmul_y], vectors, CMUL_LAT)
    tally = Tally(dut, "ust_cmul")
    for (a, b, conj), (y,) in zip(vectors, results):
        tally.check((a, b, conj), y, lib_ref.cmul(a, b, conj), ust_fp.cmul(a, b, bool(conj)))
    tally.done()


@cocotb.test()
async def test_narrow_widen(dut):
    rng = random.Random(15)
    vectors = []
    for low in (0x00, 0x7F, 0x80, 0x81, 0xFF, 0x180, 0x17F, 0x181):
        for exp in (0, 1, 2, 127, 253, 254, 255):
            for top in (0, 0x7FFF, 0x4000, 0x7FFE):
                frac = ((top << 8) | (low & 0xFF)) ^ ((low >> 8) << 8)
                vectors.append((wide(rng.getrandbits(1), exp, frac & 0x7F_FFFF),))
    vectors += [(random_wide(rng),) for _ in range(3000)]
    await start(dut)
    results = await stream(dut, [dut.narrow_a], [dut.narrow_y], vectors, 0)
    tally = Tally(dut, "ust_fp_narrow")
    for (a,), (y,) in zip(vectors, results):
        tally.check((a,), y, lib_ref.narrow(a), ust_fp.narrow(a))
    tally.done()

    fp24 = [(rng.getrandbits(24),) for _ in range(2000)]
    fp24 += [(0x000000,), (0x800000,), (0x00FFFF,), (0x7F8000,), (0xFFFFFF,), (0x7F7FFF,), (0x008000,)]
    results = await stream(dut, [dut.widen_a], [dut.widen_y], fp24, 0)
    tally = Tally(dut, "ust_fp_widen")
    for (a,), (y,) in zip(fp24, results):
        tally.check((a,), y, lib_ref.widen(a), ust_fp.widen(a))
    tally.done()


@cocotb.test()
async def test_bf_converters(dut):
    rng = random.Random(16)
    mants = [0x0000, 0x0001, 0xFFFF, 0x7FFF, 0x8000, 0x8001, 0x4000, 0xC000, 0x0100, 0xFF00, 0x1234, 0xEDCC]
    vectors = [(m, e) for m in mants for e in range(256)]
    vectors += [(rng.getrandbits(16), rng.getrandbits(8)) for _ in range(3000)]
    await start(dut)
    results = await stream(dut, [dut.bf_mant, dut.bf_exp], [dut.bf_y], vectors, 0)
    tally = Tally(dut, "ust_bf_to_fp")
    for (m, e), (y,) in zip(vectors, results):
        tally.check((m, e), y, lib_ref.bf_to_fp(m, e), ust_fp.bf_to_fp(m, e))
    tally.done()

    vectors = []
    for e in (0, 1, 0x7F, 0x80, 0xFF, 0x10, 0xF0):
        for a in (0, 0x8000_0001, WIDE_SAT_POS, WIDE_SAT_NEG, 0x7FFF_FFFF, WIDE_MAX, WIDE_MIN, one_at(0), one_at(0, 0, 1)):
            vectors.append((a, e))
    # values around the ends of the range and the rounding ties, at several block exponents
    for e in (-128, -20, -1, 0, 3, 127):
        for n in (32767, 32766, 32768, 32769, 1, 2, 3, 0):
            for half in (0, 1):
                for sign in (0, 1):
                    x = (2 * n + half) * 2 ** (e - 16)
                    bits = ust_fp.round_fraction(-x if sign else x) if x else 0
                    vectors.append((bits, e & 0xFF))
                    vectors.append(((bits + 1) & 0xFFFF_FFFF, e & 0xFF))
                    vectors.append(((bits - 1) & 0xFFFF_FFFF, e & 0xFF))
    for _ in range(3000):
        e = rng.randint(-128, 127)
        exp_a = min(254, max(0, 127 + e - 15 + rng.randint(-4, 17)))
        vectors.append((wide(rng.getrandbits(1), exp_a, rng.getrandbits(23)), e & 0xFF))
    vectors += [(random_wide(rng), rng.getrandbits(8)) for _ in range(1000)]
    results = await stream(dut, [dut.tobf_a, dut.tobf_exp], [dut.tobf_mant], vectors, 0)
    tally = Tally(dut, "ust_fp_to_bf")
    for (a, e), (y,) in zip(vectors, results):
        tally.check((a, e), y, lib_ref.fp_to_bf(a, e), ust_fp.fp_to_bf(a, e))
    tally.done()


def positive_vectors(rng, count):
    vectors = [(wide(0, exp, 0),) for exp in range(1, 255)]
    vectors += [(wide(0, exp, 0x7F_FFFF),) for exp in range(1, 255)]
    vectors += [(wide(0, 127, f),) for f in range(0, 64)]
    vectors += [(wide(0, 126, 0x7F_FFFF - f),) for f in range(0, 64)]
    vectors += [(wide(0, 127, 1 << k),) for k in range(23)]
    vectors += [(wide(0, 126, 0x7F_FFFF ^ ((1 << k) - 1)),) for k in range(23)]
    vectors += [(wide(0, rng.randint(1, 254), rng.getrandbits(23)),) for _ in range(count)]
    vectors += [(wide(0, rng.choice([126, 127, 128]), rng.getrandbits(23)),) for _ in range(count // 4)]
    return vectors


SPECIAL_INPUTS = [0x0000_0000, 0x8000_0000, 0x0012_3456, 0x8076_5432, WIDE_SAT_POS, WIDE_SAT_NEG,
                  0x7FFF_FFFF, 0xFF81_0000, 0xBF80_0000, 0x8080_0000, 0xFF7F_FFFF]


@cocotb.test()
async def test_rsqrt(dut):
    rng = random.Random(17)
    vectors = positive_vectors(rng, 4000)
    # both ends of every table segment, for both exponent parities
    for exp in (100, 101):
        for segment in range(128):
            vectors.append((wide(0, exp, segment << 16),))
            vectors.append((wide(0, exp, (segment << 16) | 0xFFFF),))
    vectors += [(v,) for v in SPECIAL_INPUTS]
    await start(dut)
    results = await stream(dut, [dut.rsqrt_a], [dut.rsqrt_y], vectors, RSQRT_LAT)
    count = worst = 0
    errors = []
    for (a,), (y,) in zip(vectors, results):
        count += 1
        sign, exp, _ = lib_ref.split(a, 23)
        if y != ust_fp.fp_rsqrt(a):
            errors.append(f"rsqrt({a:#x}) = {y:#x}, model gives {ust_fp.fp_rsqrt(a):#x}")
        if sign or exp == 0:
            want = 0x7F80_0000
        elif exp == 255:
            want = 0
        else:
            error = lib_ref.rsqrt_error(a, y)
            worst = max(worst, error)
            if y >> 31 or lib_ref.kind(y) != "num" or error > 2.0:
                errors.append(f"rsqrt({a:#x}) = {y:#x}, {error:.3f} ulp")
            continue
        if y != want:
            errors.append(f"rsqrt({a:#x}) = {y:#x}, expected {want:#x}")
    dut._log.info(f"ust_fp_rsqrt: {count} vectors, largest error {worst:.3f} ulp, {len(errors)} failures")
    for line in errors[:20]:
        dut._log.error(line)
    assert count > 0 and not errors


@cocotb.test()
async def test_recip_rsqrt(dut):
    rng = random.Random(19)
    vectors = positive_vectors(rng, 4000)
    # both ends of every segment of both tables
    for exp in (100, 101):
        for segment in range(128):
            vectors.append((wide(0, exp, segment << 16),))
            vectors.append((wide(0, exp, (segment << 16) | 0xFFFF),))
    for segment in range(256):
        vectors.append((wide(0, rng.randint(1, 254), segment << 15),))
        vectors.append((wide(0, rng.randint(1, 254), (segment << 15) | 0x7FFF),))
    # reciprocals below the wide format's range, which the extended format keeps
    vectors += [(wide(0, exp, f),) for exp in (252, 253, 254) for f in (0, 1, 0x40_0000, 0x7F_FFFF)]
    vectors += [(v,) for v in SPECIAL_INPUTS]
    await start(dut)
    results = await stream(dut, [dut.rr_a], [dut.rr_r, dut.rr_q], vectors, RECIP_RSQRT_LAT)
    count = worst_r = worst_q = 0
    errors = []
    for (a,), (r, q) in zip(vectors, results):
        count += 1
        sign, exp, _ = lib_ref.split(a, 23)
        if sign or exp == 0 or exp == 255:
            want = 0x7F80_0000 if (sign or exp == 0) else 0
            want_q = lib_ref.x_saturated(0) if (sign or exp == 0) else 0
            if r != want or q != want_q:
                errors.append(f"recip_rsqrt({a:#x}) = {r:#x}, {q:#x}, expected {want:#x} and {want_q:#x}")
            continue
        error_r = lib_ref.rsqrt_error(a, r)
        worst_r = max(worst_r, error_r)
        if r >> 31 or lib_ref.kind(r) != "num" or error_r > 2.0:
            errors.append(f"rsqrt({a:#x}) = {r:#x}, {error_r:.3f} ulp")
        # the reciprocal is in the extended format and never flushes
        error_q = lib_ref.x_recip_error(a, q)
        worst_q = max(worst_q, error_q)
        if q >> lib_ref.X_SIGN_SHIFT or lib_ref.x_kind(q) != "num" or error_q > 1.0:
            errors.append(f"recip({a:#x}) = {q:#x}, {error_q:.3f} ulp")
    # q_next gives each reciprocal a cycle ahead of q
    early = await stream(dut, [dut.rr_a], [dut.rr_q_next], vectors, RECIP_RSQRT_LAT - 1)
    for (a,), (_, q), (q_next,) in zip(vectors, results, early):
        if q_next != q:
            errors.append(f"q_next({a:#x}) = {q_next:#x}, q a cycle later {q:#x}")
    dut._log.info(
        f"ust_fp_recip_rsqrt: {count} vectors, largest error {worst_r:.3f} ulp (rsqrt), "
        f"{worst_q:.3f} ulp (reciprocal), {len(errors)} failures"
    )
    for line in errors[:20]:
        dut._log.error(line)
    assert count > 0 and not errors


def fms_directed(rng):
    """Cancellation, far exponents, zeros, saturation and the ends of the range."""
    vectors = []
    specials = [0x0000_0000, 0x8000_0000, 0x0012_3456, WIDE_SAT_POS, WIDE_SAT_NEG, 0xFF81_2345,
                one_at(0), one_at(0, sign=1), one_at(-126), one_at(127, 0x7F_FFFF)]
    for c in specials:
        for a in specials:
            for b in specials[:6]:
                vectors.append((c, a, b))
    for _ in range(3000):
        a = random_mid(rng, -60, 60)
        b = random_mid(rng, -60, 60)
        product = lib_ref.mul(a, b)
        # c next to the product, so most of it cancels
        frac = (product + rng.choice([-3, -1, 0, 1, 2, rng.getrandbits(10)])) & 0x7F_FFFF
        exp = ((product >> 23) & 0xFF) + rng.choice([0, 0, 0, 1, -1])
        vectors.append((wide(product >> 31, min(254, max(1, exp)), frac), a, b))
    for _ in range(3000):
        a = random_mid(rng)
        b = random_mid(rng)
        shift = rng.choice([-80, -52, -50, -27, -26, -25, -2, -1, 1, 2, 24, 25, 26, 27, 28, 50, 53, 80])
        exp = min(254, max(1, ((a >> 23) & 0xFF) + ((b >> 23) & 0xFF) - 127 + shift))
        vectors.append((wide(rng.getrandbits(1), exp, rng.getrandbits(23)), a, b))
    for _ in range(2000):
        # results near the bottom and the top of the range
        a = wide(rng.getrandbits(1), rng.randint(1, 40), rng.getrandbits(23))
        b = wide(rng.getrandbits(1), rng.randint(1, 40), rng.getrandbits(23))
        c = wide(rng.getrandbits(1), rng.randint(1, 3), rng.getrandbits(23))
        vectors.append((c, a, b))
        a = wide(rng.getrandbits(1), rng.randint(215, 254), rng.getrandbits(23))
        b = wide(rng.getrandbits(1), rng.randint(215, 254), rng.getrandbits(23))
        c = wide(rng.getrandbits(1), rng.randint(250, 254), rng.getrandbits(23))
        vectors.append((c, a, b))
    return vectors


@cocotb.test()
async def test_fms(dut):
    rng = random.Random(23)
    vectors = fms_directed(rng)
    vectors += [(random_wide(rng), random_wide(rng), random_wide(rng)) for _ in range(6000)]
    vectors += [(random_mid(rng), random_mid(rng, -30, 30), random_mid(rng, -30, 30)) for _ in range(4000)]
    await start(dut)
    results = await stream(dut, [dut.fms_c, dut.fms_a, dut.fms_b], [dut.fms_y], vectors, FMS_LAT)
    count = 0
    errors = []
    for (c, a, b), (y,) in zip(vectors, results):
        count += 1
        want = lib_ref.fms(c, a, b)
        if y != want:
            errors.append(f"{c:#x} - {a:#x} {b:#x} = {y:#x}, expected {want:#x}")
    dut._log.info(f"ust_fp_fms: {count} vectors, {len(errors)} mismatches")
    for line in errors[:20]:
        dut._log.error(line)
    assert count > 0 and not errors


def x_word(sign, exp, frac):
    assert 0 <= exp <= lib_ref.X_SAT_EXP and 0 <= frac < 1 << 23 and sign in (0, 1)
    return (sign << lib_ref.X_SIGN_SHIFT) | (exp << 23) | frac


def random_x(rng, low=1, high=1022, special=0.03):
    """Extended pattern with an exponent field from low to high, zeros and saturation now and then."""
    pick = rng.random()
    if pick < special:
        return x_word(rng.getrandbits(1), 0, rng.getrandbits(23))
    if pick < 2 * special:
        return x_word(rng.getrandbits(1), lib_ref.X_SAT_EXP, rng.getrandbits(23) if rng.random() < 0.5 else 0)
    return x_word(rng.getrandbits(1), rng.randint(low, high), rng.getrandbits(23))


def x_product(rng):
    """A product of two wide values as the complex multiplier gives it, often outside the wide range."""
    a = random_wide(rng, 0.0)
    b = random_wide(rng, 0.0)
    return lib_ref.mul_x(a, b)


@cocotb.test()
async def test_mul_x(dut):
    rng = random.Random(41)
    specials = [0x0000_0000, 0x8000_0000, 0x0012_3456, WIDE_SAT_POS, WIDE_SAT_NEG, WIDE_MIN, WIDE_MAX,
                WIDE_MAX | 1 << 31, one_at(0), one_at(-126, 0x7F_FFFF), one_at(127, 0x7F_FFFF, 1)]
    vectors = [(a, b) for a in specials for b in specials]
    # products far below and above the wide range
    vectors += [(wide(rng.getrandbits(1), rng.randint(1, 40), rng.getrandbits(23)),
                 wide(rng.getrandbits(1), rng.randint(1, 40), rng.getrandbits(23))) for _ in range(2000)]
    vectors += [(wide(rng.getrandbits(1), rng.randint(215, 254), rng.getrandbits(23)),
                 wide(rng.getrandbits(1), rng.randint(215, 254), rng.getrandbits(23))) for _ in range(2000)]
    vectors += [(random_wide(rng), random_wide(rng)) for _ in range(4000)]
    vectors += [product_tie(rng) for _ in range(500)]
    await start(dut)
    results = await stream(dut, [dut.mulx_a, dut.mulx_b], [dut.mulx_y], vectors, MUL_LAT)
    tally = Tally(dut, "ust_fp_mul, extended result")
    for (a, b), (y,) in zip(vectors, results):
        want = lib_ref.mul_x(a, b)
        tally.check((a, b), y, want, want)
    tally.done()


def x_rsqrt_model(a):
    """ust_fp_rsqrt at the extended exponent, from the same table as ust_fp.fp_rsqrt."""
    sign, exp, frac = lib_ref.x_split(a)
    if sign or exp == 0:
        return lib_ref.x_saturated(0)
    if exp == lib_ref.X_SAT_EXP:
        return 0
    index = ((1 - (exp & 1)) << 7) | (frac >> 16)
    value = ust_fp._quadratic(ust_fp._table("ust_fp_rsqrt_table")[index], frac & 0xFFFF, 16)
    half = (exp - lib_ref.X_BIAS) >> 1
    return lib_ref.x_finish(Fraction(value, 1 << 30) / Fraction(2) ** half)


@cocotb.test()
async def test_mul_xx(dut):
    rng = random.Random(59)
    top = lib_ref.X_SAT_EXP - 1
    specials = [0, x_word(1, 0, 5), x_word(0, lib_ref.X_SAT_EXP, 0), x_word(1, lib_ref.X_SAT_EXP, 7),
                x_word(0, 1, 0), x_word(1, 1, 0x7F_FFFF), x_word(0, top, 0x7F_FFFF), x_word(0, 511, 0),
                x_word(1, 511, 0x40_0000), x_word(0, 255, 0x12345), x_word(0, 767, 0x54321)]
    vectors = [(a, b) for a in specials for b in specials]
    # products that flush, saturate or land next to either end
    for _ in range(2000):
        vectors.append((random_x(rng, 1, 300, 0.0), random_x(rng, 1, 300, 0.0)))
        vectors.append((random_x(rng, 700, top, 0.0), random_x(rng, 700, top, 0.0)))
        a = random_x(rng, 1, top, 0.0)
        exp = lib_ref.x_split(a)[1]
        target = rng.choice([1, 2, top - 1, top])
        low = min(top, max(1, target - exp + 510))
        vectors.append((a, random_x(rng, low, min(top, max(1, target - exp + 512)), 0.0)))
    vectors += [(random_x(rng), random_x(rng)) for _ in range(4000)]
    # ties and widened wide operands, which must give the product of the wide multiplier
    widened = [product_tie(rng) for _ in range(500)]
    widened += [(random_wide(rng), random_wide(rng)) for _ in range(1000)]
    vectors += [(lib_ref.x_from_wide(a), lib_ref.x_from_wide(b)) for a, b in widened]
    await start(dut)
    results = await stream(dut, [dut.mulxx_a, dut.mulxx_b], [dut.mulxx_y], vectors, MUL_LAT)
    tally = Tally(dut, "ust_fp_mul, extended operands")
    for (a, b), (y,) in zip(vectors, results):
        want = lib_ref.mul_xx(a, b)
        tally.check((a, b), y, want, want)
    start_widened = len(vectors) - len(widened)
    for (a, b), (y,) in zip(widened, results[start_widened:]):
        want = lib_ref.mul_x(a, b)
        tally.check((a, b), y, want, want, "widened")
    tally.done()


@cocotb.test()
async def test_rsqrt_x(dut):
    rng = random.Random(61)
    top = lib_ref.X_SAT_EXP - 1
    vectors = [(x_word(0, exp, frac),) for exp in range(1, top + 1) for frac in (0, 0x7F_FFFF)]
    for exp in (300, 301, 700, 701):
        for segment in range(128):
            vectors.append((x_word(0, exp, segment << 16),))
            vectors.append((x_word(0, exp, (segment << 16) | 0xFFFF),))
    vectors += [(random_x(rng, 1, top, 0.0) & ~(1 << lib_ref.X_SIGN_SHIFT),) for _ in range(4000)]
    specials = [0, x_word(1, 0, 3), x_word(1, 511, 0), x_word(1, top, 5), x_word(0, lib_ref.X_SAT_EXP, 0),
                x_word(1, lib_ref.X_SAT_EXP, 0), x_word(0, lib_ref.X_SAT_EXP, 0x12345)]
    vectors += [(v,) for v in specials]
    # wide operands, widened, give the wide root widened
    wide_inputs = [(wide(0, rng.randint(1, 254), rng.getrandbits(23)),) for _ in range(1000)]
    vectors += [(lib_ref.x_from_wide(a),) for (a,) in wide_inputs]
    await start(dut)
    results = await stream(dut, [dut.rsqrtx_a], [dut.rsqrtx_y], vectors, RSQRT_LAT)
    count = worst = 0
    errors = []
    for (a,), (y,) in zip(vectors, results):
        count += 1
        sign, exp, _ = lib_ref.x_split(a)
        if y != x_rsqrt_model(a):
            errors.append(f"rsqrt_x({a:#x}) = {y:#x}, model gives {x_rsqrt_model(a):#x}")
        if sign or exp == 0:
            if y != lib_ref.x_saturated(0):
                errors.append(f"rsqrt_x({a:#x}) = {y:#x}, expected saturation")
        elif exp == lib_ref.X_SAT_EXP:
            if y != 0:
                errors.append(f"rsqrt_x({a:#x}) = {y:#x}, expected zero")
        else:
            error = lib_ref.x_rsqrt_error(a, y)
            worst = max(worst, error)
            if y >> lib_ref.X_SIGN_SHIFT or lib_ref.x_kind(y) != "num" or error > 2.0:
                errors.append(f"rsqrt_x({a:#x}) = {y:#x}, {error:.3f} ulp")
    for (a,), (y,) in zip(wide_inputs, results[len(vectors) - len(wide_inputs):]):
        if y != lib_ref.x_from_wide(ust_fp.fp_rsqrt(a)):
            errors.append(f"rsqrt_x of wide {a:#x} = {y:#x}, wide root {ust_fp.fp_rsqrt(a):#x}")
    dut._log.info(f"ust_fp_rsqrt, extended: {count} vectors, largest error {worst:.3f} ulp, "
                  f"{len(errors)} failures")
    for line in errors[:20]:
        dut._log.error(line)
    assert count > 0 and not errors


def power_four_pairs(rng, top, count):
    """(x, k, x 4^k) with both exponent fields from 1 to top, k never zero."""
    pairs = []

    def add(exp, frac, k):
        if k != 0 and 1 <= exp + 2 * k <= top:
            pairs.append((exp, frac, k))
            return True
        return False

    # the ends of the range, next to each other and across the whole range
    ends = (1, 2, 3, 4, top - 3, top - 2, top - 1, top)
    for exp in ends:
        for frac in (0, 1, 0x40_0000, 0x7F_FFFF, rng.getrandbits(23)):
            for k in (-2, -1, 1, 2):
                add(exp, frac, k)
            far = top - ((top - exp) & 1) if exp < top // 2 else 1 + ((exp - 1) & 1)
            add(exp, frac, (far - exp) // 2)
    taken = 0
    while taken < count:
        exp = rng.randint(1, top)
        if rng.random() < 0.2:
            k = rng.choice([-3, -2, -1, 1, 2, 3])
        else:
            k = (rng.randint(1, top) - exp) // 2
        taken += add(exp, rng.getrandbits(23), k)
    return pairs


@cocotb.test()
async def test_rsqrt_power_of_four(dut):
    """rsqrt(x 4^k) is exactly 2^-k rsqrt(x), on the wide root, the extended one and the root of
    the reciprocal unit, from the unit's own outputs."""
    rng = random.Random(67)
    units = [
        ("ust_fp_rsqrt", dut.rsqrt_a, dut.rsqrt_y, RSQRT_LAT, 254, 8),
        ("ust_fp_rsqrt, extended", dut.rsqrtx_a, dut.rsqrtx_y, RSQRT_LAT, lib_ref.X_SAT_EXP - 1,
         lib_ref.X_EXP_W),
        ("ust_fp_recip_rsqrt", dut.rr_a, dut.rr_r, RECIP_RSQRT_LAT, 254, 8),
    ]
    await start(dut)
    failures = 0
    for name, port_a, port_y, latency, top, exp_w in units:
        pairs = power_four_pairs(rng, top, 3000)
        word = [(exp << 23) | frac for exp, frac, _ in pairs]
        scaled = [((exp + 2 * k) << 23) | frac for exp, frac, k in pairs]
        results = await stream(dut, [port_a], [port_y], [(a,) for a in word + scaled], latency)
        base = [y for (y,) in results[:len(pairs)]]
        moved = [y for (y,) in results[len(pairs):]]
        exp_mask = (1 << exp_w) - 1
        errors = []
        for a, b, (_, _, k), y, y_scaled in zip(word, scaled, pairs, base, moved):
            exp_y = (y >> 23) & exp_mask
            if y >> (23 + exp_w) or not 1 <= exp_y <= exp_mask - 1:
                errors.append(f"rsqrt({a:#x}) = {y:#x} is not a positive finite value")
                continue
            if not 1 <= exp_y - k <= exp_mask - 1:
                errors.append(f"rsqrt({a:#x}) = {y:#x} times 2^{-k} leaves the range")
                continue
            want = ((exp_y - k) << 23) | (y & 0x7F_FFFF)
            if y_scaled != want:
                errors.append(f"rsqrt({b:#x}) = {y_scaled:#x}, 2^{-k} rsqrt({a:#x}) = {want:#x}")
        signs = sum(k < 0 for _, _, k in pairs), sum(k > 0 for _, _, k in pairs)
        dut._log.info(f"{name}: {len(pairs)} pairs ({signs[0]} with k < 0, {signs[1]} with k > 0), "
                      f"{len(errors)} failures")
        for line in errors[:20]:
            dut._log.error(f"{name}: {line}")
        assert len(pairs) >= 3000
        failures += len(errors)
    assert failures == 0, f"{failures} pairs are not exact multiples"


@cocotb.test()
async def test_add_x(dut):
    rng = random.Random(43)
    top = lib_ref.X_SAT_EXP - 1
    vectors = []
    specials = [0, x_word(1, 0, 0), x_word(0, lib_ref.X_SAT_EXP, 0), x_word(1, lib_ref.X_SAT_EXP, 5),
                x_word(0, 1, 0), x_word(1, 1, 1), x_word(0, top, 0x7F_FFFF), x_word(1, top, 0x7F_FFFF),
                x_word(0, 511, 0), x_word(1, 511, 0x40_0000)]
    vectors += [(a, b) for a in specials for b in specials]
    # cancellation next to each other, overflow at the top and underflow at the bottom
    for _ in range(3000):
        a = random_x(rng, 1, top, 0.0)
        exp = (a >> 23) & lib_ref.X_SAT_EXP
        b = x_word(rng.getrandbits(1), min(top, max(1, exp + rng.choice([-30, -25, -1, 0, 0, 1, 2]))),
                   (a + rng.choice([-1, 0, 1, rng.getrandbits(12)])) & 0x7F_FFFF)
        vectors.append((a, b))
    for _ in range(1000):
        vectors.append((random_x(rng, top - 2, top, 0.0), random_x(rng, top - 2, top, 0.0)))
        vectors.append((random_x(rng, 1, 3, 0.0), random_x(rng, 1, 3, 0.0)))
    vectors += [(random_x(rng), random_x(rng)) for _ in range(4000)]
    vectors += [(x_product(rng), x_product(rng)) for _ in range(3000)]
    await start(dut)
    results = await stream(dut, [dut.addx_a, dut.addx_b], [dut.addx_y], vectors, ADD_LAT)
    tally = Tally(dut, "ust_fp_add, extended")
    for (a, b), (y,) in zip(vectors, results):
        want = lib_ref.add_x(a, b)
        tally.check((a, b), y, want, want)
    tally.done()


@cocotb.test()
async def test_cmul_x(dut):
    rng = random.Random(47)
    vectors = []
    specials = [0, 0x8000_0000, WIDE_SAT_POS, WIDE_SAT_NEG, one_at(0), WIDE_MAX, WIDE_MIN]
    for real in specials:
        for imag in specials:
            for conj in (0, 1):
                vectors.append((cpair(real, imag), cpair(imag, real), conj))
    # a times its own conjugate at the ends of the wide range, where the wide product flushes or saturates
    for _ in range(400):
        exp = rng.choice([rng.randint(1, 50), rng.randint(200, 254)])
        z = cpair(wide(rng.getrandbits(1), exp, rng.getrandbits(23)),
                  wide(rng.getrandbits(1), min(254, max(1, exp + rng.randint(-3, 3))), rng.getrandbits(23)))
        vectors.append((z, z, 1))
    for _ in range(4000):
        vectors.append((random_complex(rng, rng.random() < 0.5), random_complex(rng, rng.random() < 0.5),
                        rng.getrandbits(1)))
        vectors.append((cpair(random_wide(rng), random_wide(rng)), cpair(random_wide(rng), random_wide(rng)),
                        rng.getrandbits(1)))
    await start(dut)
    results = await stream(dut, [dut.cmulx_a, dut.cmulx_b, dut.cmulx_conj_b], [dut.cmulx_y], vectors, CMUL_LAT)
    tally = Tally(dut, "ust_cmul, extended result")
    for (a, b, conj), (y,) in zip(vectors, results):
        want = lib_ref.cmul_x(a, b, conj)
        tally.check((a, b, conj), y, want, want)
    tally.done()


@cocotb.test()
async def test_fms_x(dut):
    rng = random.Random(53)
    top = lib_ref.X_SAT_EXP - 1
    vectors = []
    wide_specials = [0x0000_0000, 0x8000_0000, WIDE_SAT_POS, WIDE_SAT_NEG, one_at(0), one_at(-126),
                     one_at(127, 0x7F_FFFF, 1)]
    x_specials = [0, x_word(1, 0, 3), x_word(0, lib_ref.X_SAT_EXP, 0), x_word(1, lib_ref.X_SAT_EXP, 0),
                  x_word(0, 511, 0), x_word(1, 1, 0), x_word(0, top, 0x7F_FFFF), x_word(0, 200, 0),
                  x_word(1, 800, 0x12345)]
    vectors += [(c, a, b) for c in wide_specials for a in x_specials for b in x_specials]
    # a product out of the wide range scaled back into it, as q conj(a_ki) a_kj is
    for _ in range(3000):
        d = wide(0, rng.choice([rng.randint(1, 60), rng.randint(190, 254)]), rng.getrandbits(23))
        row = wide(rng.getrandbits(1), min(254, max(1, ((d >> 23) & 0xFF) + rng.randint(-2, 2))),
                   rng.getrandbits(23))
        product = lib_ref.mul_x(row, row)
        q = lib_ref.x_finish(1 / lib_ref.exact(d))
        c_exp = min(254, max(1, ((d >> 23) & 0xFF) + rng.choice([-30, -1, 0, 0, 1, 30])))
        vectors.append((wide(rng.getrandbits(1), c_exp, rng.getrandbits(23)), product, q))
    # products whose result leaves the wide range at either end
    for _ in range(2000):
        vectors.append((wide(rng.getrandbits(1), rng.randint(1, 3), rng.getrandbits(23)),
                        random_x(rng, 300, 400, 0.0), random_x(rng, 300, 400, 0.0)))
        vectors.append((wide(rng.getrandbits(1), rng.randint(250, 254), rng.getrandbits(23)),
                        random_x(rng, 620, 760, 0.0), random_x(rng, 500, 520, 0.0)))
    vectors += [(random_wide(rng), random_x(rng), random_x(rng)) for _ in range(3000)]
    vectors += [(random_wide(rng), x_product(rng), random_x(rng, 380, 640)) for _ in range(3000)]
    await start(dut)
    results = await stream(dut, [dut.fmsx_c, dut.fmsx_a, dut.fmsx_b], [dut.fmsx_y], vectors, FMS_LAT)
    tally = Tally(dut, "ust_fp_fms, extended product")
    for (c, a, b), (y,) in zip(vectors, results):
        want = lib_ref.fms_x(c, a, b)
        tally.check((c, a, b), y, want, want)
    tally.done()


@cocotb.test()
async def test_log2(dut):
    rng = random.Random(18)
    vectors = positive_vectors(rng, 4000)
    for segment in range(64):
        vectors.append((wide(0, 127, segment << 17),))
        vectors.append((wide(0, 126, (segment << 17) | 0x1_FFFF),))
    vectors += [(v,) for v in SPECIAL_INPUTS]
    await start(dut)
    results = await stream(dut, [dut.log2_a], [dut.log2_y], vectors, LOG2_LAT)
    count = 0
    worst = 0.0
    errors = []
    for (a,), (y,) in zip(vectors, results):
        count += 1
        sign, exp, frac = lib_ref.split(a, 23)
        if y != ust_fp.fp_log2(a):
            errors.append(f"log2({a:#x}) = {y:#x}, model gives {ust_fp.fp_log2(a):#x}")
        if sign or exp == 0:
            want = 0xFF80_0000
        elif exp == 255:
            want = 0x7F80_0000
        elif frac == 0:
            # powers of two are exact
            want = lib_ref.finish(Fraction(exp - 127))
        else:
            distance, allowed = lib_ref.log2_error(a, y)
            worst = max(worst, distance / allowed)
            if distance > allowed:
                errors.append(f"log2({a:#x}) = {y:#x}, off by {distance:.3e}, allowed {allowed:.3e}")
            continue
        if y != want:
            errors.append(f"log2({a:#x}) = {y:#x}, expected {want:#x}")
    dut._log.info(f"ust_fp_log2: {count} vectors, largest error {worst:.3f} of the bound, {len(errors)} failures")
    for line in errors[:20]:
        dut._log.error(line)
    assert count > 0 and not errors
