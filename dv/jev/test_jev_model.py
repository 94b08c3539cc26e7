import struct
from fractions import Fraction

import numpy as np
import pytest

import bf
import jev_cases as jc
import jev_model as jm
import ust_fp as fp


# ordering

@pytest.mark.parametrize("m", range(2, 65))
def test_every_pair_once_per_sweep(m):
    mp = jm.padded(m)
    start = ([2 * i for i in range(mp // 2)], [2 * i + 1 for i in range(mp // 2)])
    arrangement = start
    for _ in range(3):
        steps, arrangement = jm.sweep_steps(mp, arrangement)
        assert len(steps) == mp - 1
        seen = []
        for pairs in steps:
            columns = [c for pair in pairs for c in pair]
            assert sorted(columns) == list(range(mp)), "a step is not a set of disjoint pairs"
            seen += [tuple(sorted(pair)) for pair in pairs]
        assert len(seen) == len(set(seen)) == mp * (mp - 1) // 2
        assert arrangement == start


def test_ordering_first_steps_m4():
    steps, _ = jm.sweep_steps(4)
    assert steps == [[(0, 1), (2, 3)], [(0, 3), (1, 2)], [(0, 2), (3, 1)]]


# rotation

def random_pairs(rng, count, length=16):
    a_p = rng.standard_normal((length, count)) + 1j * rng.standard_normal((length, count))
    a_q = rng.standard_normal((length, count)) + 1j * rng.standard_normal((length, count))
    a_q *= rng.uniform(0.01, 10, count)
    return a_p, a_q


@pytest.mark.parametrize("rounded", [False, True])
def test_rotation_makes_pair_orthogonal(rounded):
    rng = np.random.default_rng(5)
    arith = jm.Arith(rounded)
    a_p, a_q = random_pairs(rng, 500)
    # near-parallel and equal-norm pairs too
    a_q[:, :50] = a_p[:, :50] * (1 + 1e-3j) + 1e-4 * a_q[:, :50]
    a_q[:, 50:100] = a_p[:, 50:100] * np.exp(1j * rng.uniform(0, 6, 50))[None, :] + 0.3 * a_q[:, 50:100]
    alpha, beta, gamma = jm.gram(a_p, a_q, arith)
    c, s = jm.rotation(alpha, beta, gamma)
    c, s = arith.r(c), arith.c(s)
    new_p, new_q = jm.rotate(a_p, a_q, c, s, arith)
    cos_after = np.abs(np.sum(new_p.conj() * new_q, axis=0)) / np.sqrt(
        np.sum(np.abs(new_p) ** 2, axis=0) * np.sum(np.abs(new_q) ** 2, axis=0))
    # near-parallel pairs leave a short column whose own rounding is large, so they are held to
    # the rounding of the pair as a whole
    limit = 2.0**-20 if rounded else 1e-9
    assert np.max(cos_after[100:]) < limit
    leftover = np.abs(np.sum(new_p.conj() * new_q, axis=0)) / (alpha + beta)
    assert np.max(leftover) < (2.0**-21 if rounded else 1e-14)
    # unitary: the pair's total energy is kept
    before = np.sum(np.abs(a_p) ** 2 + np.abs(a_q) ** 2, axis=0)
    after = np.sum(np.abs(new_p) ** 2 + np.abs(new_q) ** 2, axis=0)
    assert np.max(np.abs(after / before - 1)) < (2.0**-20 if rounded else 1e-12)
    assert np.max(np.abs(c**2 + np.abs(s) ** 2 - 1)) <= (2.0**-22 if rounded else 1e-14)
    # the angle is at most pi/4
    assert np.all(c >= np.abs(s) * (1 - 1e-12))


def test_rotation_sign_and_c_one_rule():
    # d < 0 flips s; a tiny gamma against a large d sets c to one
    c, s = jm.rotation(np.array([4.0]), np.array([1.0]), np.array([0.5 + 0.5j]))
    assert s[0].real < 0 and s[0].imag < 0
    c, s = jm.rotation(np.array([1.0]), np.array([4.0]), np.array([0.5 + 0.5j]))
    assert s[0].real > 0 and s[0].imag > 0
    c, s = jm.rotation(np.array([1.0]), np.array([2.0]), np.array([2.0**-14]))
    assert c[0] == 1.0 and s[0] != 0
    c, s = jm.rotation(np.array([1.0]), np.array([2.0]), np.array([2.0**-12]))
    assert c[0] < 1.0
    # d = 0 takes sign +1 and the angle pi/4
    c, s = jm.rotation(np.array([1.0]), np.array([1.0]), np.array([0.5]))
    assert abs(c[0] - 2**-0.5) < 1e-15 and abs(s[0] - 2**-0.5) < 1e-15


# load

def test_load_scaling_conjugation_and_flags():
    exps = [3, -2, 1]
    mant = np.array([[-100, 5 + 7j, 32767 - 32768j],
                     [9 - 1j, 200 + 50j, 3j],
                     [1, 2, 3]], dtype=np.complex128)
    a, e_max, not_psd = jm.load(jm.r_image(exps, mant), 3)
    assert e_max == 3 and not_psd
    assert a.shape == (3, 4) and not np.any(a[:, 3])
    # column 0 is row 0 conjugated at 2^(3 - 3 - 15)
    assert a[1, 0] == (5 - 7j) * 2.0**-15
    assert a[2, 0] == (32767 + 32768j) * 2.0**-15
    # row 1 sits 5 octaves below e_max, and its diagonal loses its imaginary part
    assert a[0, 1] == (9 + 1j) * 2.0**-20
    assert a[1, 1] == 200 * 2.0**-20
    assert np.max(np.abs(a.real)) <= 1 and np.max(np.abs(a.imag)) <= 1


def test_load_flushes_below_min_normal():
    # row 1 at exponent -120 against e_max 0: 1 x 2^-135 flushes, 2^14 x 2^-135 stays
    exps = [0, -120]
    mant = np.array([[16384, 0], [1 + 16384j, 5]], dtype=np.complex128)
    a, e_max, not_psd = jm.load(jm.r_image(exps, mant), 2)
    assert e_max == 0 and not not_psd
    assert a[0, 1].real == 0.0 and a[0, 1].imag == -(2.0**-121)
    assert a[1, 1] == 0.0


def test_hermitian_quantizer_is_exact():
    rng = np.random.default_rng(2)
    r = jc.covariance(rng, 12, rank=12, spread_db=60)
    exps, mant = jm.quantize_hermitian(r)
    a, _, _ = jm.load(jm.r_image(exps, mant), 12)
    assert np.array_equal(a[:, :12], a[:, :12].conj().T)
    assert np.max(np.abs(a[:, :12] - r / 2.0 ** max(exps))) < 2.0**-14


# validation

def test_reject_reasons_in_order():
    good = jm.Desc(m=8, b_max=4, sweeps=8, frac=0x3F000000, tau=jm.TAU_DEFAULT,
                   r_addr=0x1000, vec_addr=0x2000, val_addr=0x3000, rec_addr=0x4000)
    assert jm.reject_reason(good) == 0
    cases = [
        (dict(m=1), 1), (dict(m=65), 1), (dict(m=0, b_max=0, sweeps=0), 1),
        (dict(b_max=0), 2), (dict(b_max=9), 2), (dict(b_max=9, sweeps=0), 2),
        (dict(sweeps=0), 3),
        (dict(frac=0x3F800001), 4), (dict(frac=0xBF000000), 4), (dict(frac=0x7F800000), 4),
        (dict(tau=0xB7800000), 5), (dict(tau=0x7F800000), 5), (dict(tau=0xFF800000), 5),
        (dict(r_addr=0x1020), 6), (dict(vec_addr=0x2004), 7), (dict(val_addr=0x3001), 8),
        (dict(rec_addr=0x4010), 9), (dict(rec_addr=0x4010, r_addr=0x1001), 6),
    ]
    for change, reason in cases:
        desc = jm.Desc(**{**good.__dict__, **change})
        assert jm.reject_reason(desc) == reason, change
    # zero in any encoding, and f of exactly one, are accepted
    for change in (dict(frac=0x807FFFFF), dict(frac=0x3F800000), dict(tau=0x80000001), dict(sweeps=15),
                   dict(b_max=8), dict(m=64, b_max=64), dict(m=2, b_max=1)):
        assert jm.reject_reason(jm.Desc(**{**good.__dict__, **change})) == 0, change


def test_misaligned_record_never_written():
    good = jm.Desc(m=8, b_max=4, sweeps=8, tag=0x55, tau=jm.TAU_DEFAULT,
                   r_addr=0x1000, vec_addr=0x2000, val_addr=0x3000, rec_addr=0x4199)
    changes = [dict(m=0), dict(b_max=0), dict(sweeps=0), dict(frac=0x3F800001), dict(tau=0x7F800000),
               dict(r_addr=0x103F), dict(vec_addr=0x2020), dict(val_addr=0x3004), dict()]
    for reason, change in enumerate(changes, start=1):
        desc = jm.Desc(**{**good.__dict__, **change})
        memory = bytearray(0x5000)
        memory[0:64] = desc.image()
        exp = jm.run_job(lambda a, n: bytes(memory[a:a + n]), 0)
        assert (exp.code, exp.reason) == (jm.ST_REJECTED, reason), change
        assert not exp.record_written and not exp.stores_written and exp.footprint() == [], change
        assert (exp.comp_tag, exp.comp_status) == (0x55, jm.ST_REJECTED | reason << 8), change
    aligned = jm.Desc(**{**good.__dict__, "sweeps": 0, "rec_addr": 0x4180})
    memory = bytearray(0x5000)
    memory[0:64] = aligned.image()
    exp = jm.run_job(lambda a, n: bytes(memory[a:a + n]), 0)
    assert exp.record_written and exp.footprint() == [(0x4180, 0x41C0)]


def test_descriptor_round_trip():
    desc = jm.Desc(m=63, b_max=17, sweeps=15, tag=0xBEEF, frac=0x3F400000, tau=5,
                   r_addr=0x40, vec_addr=0x80, val_addr=0xC0, rec_addr=0x100, extra={9: 0xFFFFFFFF})
    back = jm.Desc.from_image(desc.image())
    assert (back.m, back.b_max, back.sweeps, back.tag, back.frac, back.tau, back.rec_addr) == \
        (63, 17, 15, 0xBEEF, 0x3F400000, 5, 0x100)


# beam rule and conversion

def test_beam_rule_matches_exact_recount():
    rng = np.random.default_rng(3)
    for _ in range(50):
        values = np.sort(rng.exponential(1, 20))[::-1]
        words = [bf.wide_bits(v) for v in values]
        values = np.array([bf.wide_value(w) for w in words])
        frac = bf.wide_bits(rng.uniform(0.1, 1.0))
        b_max = int(rng.integers(1, 21))
        b_out, fraction = jm.beam_rule(values, b_max, frac, jm.Arith(True))
        b_exact, fraction_exact = jm.beam_rule_exact(words, b_max, frac)
        assert b_out == b_exact
        assert abs(fraction - float(fraction_exact)) <= 2.0**-22
    # f = 1 needs every eigenvalue, so B_max is taken when it is short of M
    ones = [jm.bf.wide_bits(1.0)] * 4
    assert jm.beam_rule_exact(ones, 3, 0x3F800000)[0] == 3
    assert jm.beam_rule_exact(ones, 4, 0x3F000000)[0] == 2
    assert jm.beam_rule_exact([0] * 4, 4, 0x3F000000) == (1, Fraction(0))


def test_column_conversion_normalizes():
    for top in (0.5 * (1 - 2.0**-12), 0.5 * (1 + 2.0**-12), 1 - 2.0**-17, 0.25):
        col = np.array([0.1, -0.02j, top + 0.01j])
        expo, re, im = jm.bf_column(col)
        largest = max(np.max(np.abs(re)), np.max(np.abs(im)))
        assert 16384 <= largest <= 32767, (top, expo, largest)
        step = 2.0 ** (expo - 15) if largest == 32767 else 2.0 ** (expo - 16)
        assert abs(bf.bf_value(re, im, expo)[2].real - top) <= step


# whole jobs against the float64 truth

def model_job(r, b_max=None, sweeps=15, tau=jm.TAU_DEFAULT, frac=0, rounded=True):
    exps, mant = jm.quantize_hermitian(r)
    m = r.shape[0]
    desc = jm.Desc(m=m, b_max=b_max or m, sweeps=sweeps, tau=tau, frac=frac)
    return jm.compute(desc, jm.r_image(exps, mant), rounded)


@pytest.mark.parametrize("rounded", [False, True])
@pytest.mark.parametrize("seed", range(6))
def test_model_against_eigh(seed, rounded):
    rng = np.random.default_rng(100 + seed)
    m = [2, 3, 7, 16, 33, 48][seed]
    r = jc.covariance(rng, m, rank=int(rng.integers(1, m + 1)), spread_db=float(rng.uniform(0, 60)))
    res = model_job(r, rounded=rounded)
    assert jm.accuracy_misses(res) == []
    assert res.bits & jm.BIT_CONVERGED


def test_model_identity_and_diagonal_rotate_nothing():
    for r in (np.eye(9), np.diag(np.arange(1.0, 11.0))):
        res = model_job(r, sweeps=8)
        assert res.sweeps_run == 1 and res.rotations == 0 and res.ratio == 0.0
        assert res.bits == jm.BIT_CONVERGED
    res = model_job(np.diag(np.arange(1.0, 11.0)))
    assert list(res.eigenvalues) == [v / 16 for v in range(10, 0, -1)]


def test_model_zero_matrix_is_rank_deficient():
    res = model_job(np.zeros((5, 5)), b_max=3, sweeps=4)
    assert res.bits == jm.BIT_CONVERGED | jm.BIT_RANK_DEFICIENT
    assert res.b_out == 3 and res.fraction == 0 and not np.any(res.eigenvalues)
    assert res.vec_image[0] == bytes(3)


def test_model_ties_rank_by_index():
    res = model_job(np.diag([1.0, 2.0, 2.0, 1.0]), b_max=4)
    # columns 1 and 2 tie, then 0 and 3
    assert np.allclose(np.abs(res.vectors), np.eye(4)[:, [1, 2, 0, 3]])


def test_model_tau_zero_runs_to_limit():
    rng = np.random.default_rng(9)
    r = jc.covariance(rng, 12, rank=12, spread_db=20)
    for limit in (1, 8):
        res = model_job(r, sweeps=limit, tau=0)
        assert res.sweeps_run == limit and res.bits & jm.BIT_NOT_CONVERGED


def test_model_not_psd_flag_and_singular_values():
    rng = np.random.default_rng(4)
    x = rng.standard_normal((6, 6))
    r = (x + x.T) / 2
    r[0, 0] = -abs(r[0, 0]) - 1
    res = model_job(r, rounded=False)
    assert res.bits & jm.BIT_NOT_PSD
    values, _, lam = jm.truth(res.a_loaded)
    assert np.min(lam) < 0
    assert np.max(np.abs(res.eigenvalues - values)) < 1e-6 * values[0]


def test_energy_rule_choices():
    r = np.diag([8.0, 4.0, 2.0, 1.0, 1.0])
    assert model_job(r, b_max=5, frac=bf.wide_bits(0.3)).b_out == 1
    assert model_job(r, b_max=3, frac=bf.wide_bits(1.0)).b_out == 3
    assert model_job(r, b_max=5, frac=bf.wide_bits(0.75)).b_out == 2


def test_run_job_error_outcomes():
    memory = bytearray(0x10000)
    r = np.diag([3.0, 2.0, 1.0])
    exps, mant = jm.quantize_hermitian(r)
    image = jm.r_image(exps, mant)
    memory[0x1000:0x1000 + len(image)] = image
    desc = jm.Desc(m=3, b_max=2, sweeps=2, tag=7, r_addr=0x1000, vec_addr=0x2000, val_addr=0x3000,
                   rec_addr=0x4000)
    memory[0:64] = desc.image()

    def read(addr, n):
        return bytes(memory[addr:addr + n])

    ok = jm.run_job(read, 0)
    assert ok.comp_status == jm.BIT_CONVERGED and ok.comp_tag == 7
    assert jm.run_job(read, 0, [(32, 33)]).comp_status == jm.ST_DESC_ERROR
    assert jm.run_job(read, 0, [(32, 33)]).comp_tag == 0
    bad = jm.run_job(read, 0, [(0x1040, 0x1041)])
    assert bad.comp_status == jm.ST_READ_ERROR and bad.footprint() == [(0x4000, 0x4040)]
    wrong = jm.run_job(read, 0, [(0x3004, 0x3005)])
    assert wrong.comp_status == jm.ST_WRITE_ERROR | jm.BIT_CONVERGED
    assert wrong.record_words()[0] == wrong.comp_status
    rec = jm.run_job(read, 0, [(0x4000, 0x4001)])
    assert rec.comp_status == jm.ST_WRITE_ERROR | jm.BIT_CONVERGED and rec.status == jm.BIT_CONVERGED
    memory[0:64] = jm.Desc(**{**desc.__dict__, "rec_addr": 0x4008}).image()
    assert jm.run_job(read, 0).footprint() == []
    assert jm.run_job(read, 0).comp_status == jm.status_word(jm.ST_REJECTED, 9)


# the wide rounding of the model against the bit-exact arithmetic library

def test_wide_rounding_matches_bit_exact_library():
    rng = np.random.default_rng(21)
    arith = jm.Arith(True)
    scale = 2.0 ** rng.integers(-30, 30, size=(4, 400))
    a = jm.wide(rng.standard_normal(400) * scale[0]) + 1j * jm.wide(rng.standard_normal(400) * scale[1])
    b = jm.wide(rng.standard_normal(400) * scale[2]) + 1j * jm.wide(rng.standard_normal(400) * scale[3])
    products = arith.cmul(a, b)
    sums = arith.add(a, b)
    for k in range(400):
        pa, pb = fp.complex_to_cwide(a[k]), fp.complex_to_cwide(b[k])
        assert fp.cwide_to_complex(fp.cmul(pa, pb)) == products[k]
        assert fp.cwide_to_complex(fp.cadd(pa, pb)) == sums[k]
        real = fp.float_to_wide(float(b[k].real))
        assert fp.wide_to_float(fp.wide_mul(real, fp.float_to_wide(float(a[k].real)))) == \
            arith.rmul(b[k].real, a[k]).real
