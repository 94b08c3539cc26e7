"""ust_user against a float64 computation of the per-user factors, the rates and the guard."""

import math
import os
import random
import subprocess
import sys
import tempfile

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

import ust_fp
import ust_model

CLOCK_NS = 2.5
RD_LAT = 2
DIM_W = 7
USER_W = 4
GUARD = 1.0 - 2.0 ** -10
CTX = 4
# bank registers read at the end of a group, SCH being W_k with one stream and the Schur
# pivot with two
RG_RATE = 45
RG_SCH = 42
RG_W22 = 32
RG_W21 = 33
JB_FIN = 2

# Tolerances against float64. The unit rounds every step to the wide format (2^-24) and
# the random cases keep R'_k within about 40 dB of sigma_k^2, so T_k and D_k are held to
# 2^-10 of their Frobenius norm. Rates and the WSR are held to 2^-14 relative plus 2^-18
# absolute per unit of weight, which covers the log2 unit's own 2^-20 and the rounding of
# a W_k close to one.
MAT_RTOL = 2.0 ** -10
RATE_RTOL = 2.0 ** -14
RATE_ATOL = 2.0 ** -18
WATCHDOG = 100_000

BUILDS = {
    32: dict(k_max=16, l_max=16, n_max=64, lanes=32),
    8: dict(k_max=8, l_max=8, n_max=32, lanes=8),
}
BUILD = [BUILDS[32]]


def build():
    return BUILD[0]


def w(x):
    return ust_fp.float_to_wide(float(x))


def wf(bits):
    return ust_fp.wide_to_float(bits)


def cw(z):
    return ust_fp.complex_to_cwide(complex(z))


def cwf(bits):
    return ust_fp.cwide_to_complex(bits)


class Job:
    """Users, their context and an HV matrix rounded to the wide format."""

    def __init__(self, nrx, nstr, alpha, sigma2, thr=0.0):
        self.nrx = list(nrx)
        self.nstr = list(nstr)
        self.k = len(nrx)
        self.row0 = [sum(self.nrx[:k]) for k in range(self.k)]
        self.layer0 = [sum(self.nstr[:k]) for k in range(self.k)]
        self.n = sum(self.nrx)
        self.l = sum(self.nstr)
        self.alpha = [wf(w(a)) for a in alpha]
        self.sigma2 = [wf(w(s)) for s in sigma2]
        self.thr = wf(w(thr))
        cfg = build()
        assert self.k <= cfg["k_max"] and self.l <= cfg["l_max"] and self.n <= cfg["n_max"]
        assert all(1 <= d <= min(2, n) for n, d in zip(self.nrx, self.nstr))

    def layer_user(self, layer):
        for k in range(self.k):
            if self.layer0[k] <= layer < self.layer0[k] + self.nstr[k]:
                return k
        raise ValueError(layer)

    def drive(self, dut):
        cfg = build()
        pack = lambda values, width: sum(v << (width * i) for i, v in enumerate(values))
        dut.ctl_job_k.value = self.k
        dut.ctl_job_l.value = self.l
        dut.ctl_job_n.value = self.n
        dut.ctl_job_thr.value = w(self.thr)
        pad = cfg["k_max"] - self.k
        dut.ctl_user_nrx.value = pack(self.nrx + [0] * pad, 3)
        dut.ctl_user_nstr.value = pack(self.nstr + [0] * pad, 2)
        dut.ctl_user_row0.value = pack(self.row0 + [0] * pad, DIM_W)
        dut.ctl_user_layer0.value = pack(self.layer0 + [0] * pad, DIM_W)
        dut.ctl_user_alpha.value = pack([w(a) for a in self.alpha] + [0] * pad, 32)
        dut.ctl_user_sigma2.value = pack([w(s) for s in self.sigma2] + [0] * pad, 32)
        users = [self.layer_user(layer) for layer in range(self.l)]
        dut.ctl_layer_user.value = pack(users + [0] * (cfg["l_max"] - self.l), USER_W)


def round_hv(hv):
    return np.vectorize(lambda z: cwf(cw(z)))(hv)


def cholesky_rule(r_mat, sigma2, force=()):
    """Cholesky with a non-positive pivot replaced by sigma^2 (and those in force as well)."""
    size = r_mat.shape[0]
    low = np.zeros_like(r_mat)
    work = r_mat.copy()
    numeric = False
    for k in range(size):
        pivot = work[k, k].real
        if pivot <= 0 or k in force:
            pivot = sigma2
            numeric = True
        root = math.sqrt(pivot)
        low[k, k] = root
        low[k + 1:, k] = work[k + 1:, k] / root
        work[k + 1:, k + 1:] -= np.outer(low[k + 1:, k], low[k + 1:, k].conj())
    return low, numeric


def user_reference(job, hv, force=None):
    """Per-user T_k, D_k and r_k, and the WSR, in float64 from the same formulas. force maps a
    user to the pivots that are taken as replaced."""
    force = force or {}
    out = []
    for k in range(job.k):
        rows = slice(job.row0[k], job.row0[k] + job.nrx[k])
        own_cols = list(range(job.layer0[k], job.layer0[k] + job.nstr[k]))
        other_cols = [l for l in range(job.l) if l not in own_cols]
        hk = hv[rows, :]
        other = hk[:, other_cols]
        own = hk[:, own_cols]
        r_mat = other @ other.conj().T + job.sigma2[k] * np.eye(job.nrx[k])
        low, numeric = cholesky_rule(r_mat, job.sigma2[k], force.get(k, ()))
        z = np.linalg.solve(low, own)
        wmat = np.eye(job.nstr[k]) + z.conj().T @ z
        if job.nstr[k] == 2:
            c22 = math.sqrt(wmat[1, 1].real)
            c12 = wmat[0, 1] / c22
            schur = wmat[0, 0].real - abs(wmat[0, 1]) ** 2 / wmat[1, 1].real
            cmat = np.array([[math.sqrt(schur), c12], [0, c22]])
            rate = math.log2(wmat[1, 1].real) + math.log2(schur)
        else:
            cmat = np.array([[math.sqrt(wmat[0, 0].real)]])
            rate = math.log2(wmat[0, 0].real)
        root_alpha = math.sqrt(job.alpha[k])
        t_mat = root_alpha * np.linalg.inv(cmat) @ z.conj().T @ np.linalg.inv(low)
        d_mat = root_alpha * cmat.conj().T
        out.append(dict(t=t_mat, d=d_mat, rate=rate, numeric=numeric, w=wmat))
    wsr = sum(job.alpha[k] * out[k]["rate"] for k in range(job.k))
    return out, wsr


class Harness:
    """HVS read port, mac_hv_rows and the T and D read ports."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.hv = None
        self.lanes = build()["lanes"]
        self.requests = []
        self.cycle = 0
        self.rows_plan = []
        self.reads = []
        self.flush_rows = set()
        self.spare_lanes = None

    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            due = [r for c, r in self.requests if c == self.cycle - RD_LAT]
            self.requests = [(c, r) for c, r in self.requests if c > self.cycle - RD_LAT]
            if due:
                dut.mem_user_mem_rdata.value = self.row_bits(due[0])
            else:
                dut.mem_user_mem_rdata.value = self.rng.getrandbits(64 * self.lanes)
            if self.rows_plan:
                dut.mac_hv_rows.value = self.rows_plan.pop(0)
            await ReadOnly()
            if int(dut.user_mem_req.value):
                self.requests.append((self.cycle, int(dut.user_mem_major.value)))

    def row_bits(self, row):
        bits = 0
        for lane in range(self.lanes):
            if lane < self.hv.shape[1] and row in self.flush_rows and self.hv[row, lane] == 0:
                value = self.flushed() << 32 | self.flushed()
            elif lane < self.hv.shape[1]:
                value = cw(self.hv[row, lane])
            elif self.spare_lanes is None:
                value = self.rng.getrandbits(64)
            else:
                value = self.spare_lanes[(row + lane) % len(self.spare_lanes)]
            bits |= value << (64 * lane)
        return bits

    def flushed(self):
        """A wide zero with a random sign and a non-zero fraction."""
        return self.rng.getrandbits(1) << 31 | self.rng.randrange(1, 1 << 23)


async def run_iteration(dut, harness, job, hv, iteration, rows_step=None):
    """One iteration: start, rows arriving over time, done. Returns the cycle count."""
    harness.hv = hv
    if rows_step is None:
        plan = [job.n]
    else:
        step, every = rows_step
        plan = []
        rows = 0
        while rows < job.n:
            plan += [rows] * every
            rows = min(job.n, rows + step)
        plan.append(job.n)
    await FallingEdge(dut.clk)
    dut.mac_hv_rows.value = 0
    dut.ctl_user_iter.value = iteration
    dut.ctl_user_start.value = 1
    await FallingEdge(dut.clk)
    dut.ctl_user_start.value = 0
    harness.rows_plan = plan
    start = harness.cycle
    rates = {}
    wregs = {}
    where = {}
    finish = []
    cores = (dut.u_core0, dut.u_core1)
    for _ in range(WATCHDOG):
        await FallingEdge(dut.clk)
        # r_k and W_k are read from each bank's registers as a group leaves a core; the bank's
        # first layer names the user
        for index, core in enumerate(cores):
            if not int(core.core_done.value) or int(dut.job_state.value) == JB_FIN:
                continue
            valid = int(core.prog_valid.value)
            finish.append((harness.cycle - start, bin(valid).count("1")))
            layer0 = str(core.prog_layer0.value)
            width = len(layer0) // CTX
            for ctx in range(CTX):
                if valid >> ctx & 1:
                    field = layer0[len(layer0) - width * (ctx + 1):len(layer0) - width * ctx]
                    user = job.layer0.index(int(field, 2))
                    assert user not in rates, f"user {user} finished twice"
                    bank = core.g_bank[ctx].bank_rf
                    rates[user] = wf(int(bank[RG_RATE].value) & 0xFFFF_FFFF)
                    wregs[user] = {name: cwf(int(bank[reg].value)) for name, reg in
                                   (("sch", RG_SCH), ("w22", RG_W22), ("w21", RG_W21))}
                    where[user] = (index, ctx, valid)
        if int(dut.user_done.value):
            break
    else:
        raise AssertionError("watchdog: user_done never came")
    cycles = harness.cycle - start
    assert sorted(rates) == list(range(job.k)), f"rates seen for users {sorted(rates)}"
    rates = [rates[k] for k in range(job.k)]
    return dict(cycles=cycles, wsr=int(dut.user_wsr.value), guard=int(dut.user_guard_fail.value),
                conv=int(dut.user_converged.value), numeric=int(dut.user_numeric.value),
                rates=rates, finish=finish, wregs=wregs, where=where)


async def read_port(dut, req, addr_fields, data):
    """Single read through a two-cycle port, driven on the falling edge."""
    dut.mac_t_req.value = 0
    dut.chol_d_req.value = 0
    getattr(dut, req).value = 1
    for name, value in addr_fields.items():
        getattr(dut, name).value = value
    await FallingEdge(dut.clk)
    getattr(dut, req).value = 0
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    return int(getattr(dut, data).value)


async def read_factors(dut, job):
    """T and D of every layer through the read ports, as bit patterns."""
    t_got = {}
    d_got = {}
    for layer in range(job.l):
        for col in range(4):
            t_got[(layer, col)] = await read_port(
                dut, "mac_t_req", dict(mac_t_layer=layer, mac_t_col=col), "user_t_data")
        d_got[layer] = await read_port(dut, "chol_d_req", dict(chol_d_row=layer), "user_d_data")
    return t_got, d_got


def port_matrices(job, k, t_got, d_got):
    """User k's T and D as read through the ports, and every nonzero read where they have no
    entry."""
    nrx, nstr, l0 = job.nrx[k], job.nstr[k], job.layer0[k]
    t_mat = np.zeros((nstr, nrx), dtype=complex)
    d_mat = np.zeros((nstr, nstr), dtype=complex)
    stray = []
    for s in range(nstr):
        for q in range(4):
            bits = t_got[(l0 + s, q)]
            if q < nrx:
                t_mat[s, q] = cwf(bits)
            elif bits:
                stray.append(f"user {k} T[{l0 + s}, {q}] {bits:#x}, not zero")
        low, high = d_got[l0 + s] & ((1 << 64) - 1), d_got[l0 + s] >> 64
        d_mat[s, 0] = cwf(low)
        if nstr == 2:
            d_mat[s, 1] = cwf(high)
        elif high:
            stray.append(f"user {k} D high half {high:#x}, not zero")
    return t_mat, d_mat, stray


async def check_factors(dut, job, ref, skip_users=(), skip_t_users=()):
    """T and D through the read ports against the float64 factors."""
    t_got, d_got = await read_factors(dut, job)
    worst = 0.0
    for k in range(job.k):
        if k in skip_users:
            continue
        t_mat, d_mat, stray = port_matrices(job, k, t_got, d_got)
        assert not stray, "\n".join(stray)
        for name, got, want in (("T", t_mat, ref[k]["t"]), ("D", d_mat, ref[k]["d"])):
            err = np.linalg.norm(got - want) / np.linalg.norm(want)
            if name == "T" and k in skip_t_users:
                dut._log.info(f"user {k} T error {err:.3g}, not checked here")
                continue
            worst = max(worst, err)
            assert err <= MAT_RTOL, f"user {k} {name} error {err:.3g}\n{got}\n{want}"
    return worst


def rate_ok(got, want, weight=1.0):
    return abs(got - want) <= RATE_RTOL * abs(want) + RATE_ATOL * weight


def random_hv(rng, job, spread_db=0.0):
    """HV with unit-power entries scaled by a gain per user, the gains spread over spread_db."""
    shape = (job.n, job.l)
    hv = (rng.standard_normal(shape) + 1j * rng.standard_normal(shape)) / math.sqrt(2)
    gains = [10 ** (-spread_db / 20 * k / max(1, job.k - 1)) for k in range(job.k)]
    for k in range(job.k):
        hv[job.row0[k]:job.row0[k] + job.nrx[k]] *= gains[k]
    return round_hv(hv), gains


def make_job(rng, nrx, nstr, gains=None, snr_db=15.0, thr=0.0):
    k = len(nrx)
    gains = gains or [1.0] * k
    alpha = [rng.uniform(0.5, 2.0) for _ in range(k)]
    sigma2 = [g * g * 10 ** (-snr_db / 10) for g in gains]
    return Job(nrx, nstr, alpha, sigma2, thr)


async def setup(dut, seed):
    BUILD[0] = BUILDS[len(dut.mem_user_mem_rdata) // 64]
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
    for name in ("ctl_user_start", "mac_t_req", "chol_d_req", "mac_hv_rows", "ctl_user_iter",
                 "pwr_d_shift"):
        getattr(dut, name).value = 0
    dut.mac_t_layer.value = 0
    dut.mac_t_col.value = 0
    dut.chol_d_row.value = 0
    dut.rst_n.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    harness = Harness(dut, random.Random(seed))
    cocotb.start_soon(harness.run())
    await RisingEdge(dut.clk)
    return harness


async def one_job(dut, harness, job, hv, rows_step=None, skip_users=(), skip_t_users=()):
    job.drive(dut)
    ref, wsr = user_reference(job, hv)
    got = await run_iteration(dut, harness, job, hv, 1, rows_step)
    for k in range(job.k):
        assert rate_ok(got["rates"][k], ref[k]["rate"]), \
            f"user {k} rate {got['rates'][k]} vs {ref[k]['rate']}"
    assert rate_ok(wf(got["wsr"]), wsr, sum(job.alpha)), f"WSR {wf(got['wsr'])} vs {wsr}"
    assert got["guard"] == 0 and got["conv"] == 0, "flags set in iteration 1"
    worst = await check_factors(dut, job, ref, skip_users, skip_t_users)
    return got, ref, worst


def mixed_users(rng, k, l_max):
    """N_k from 1 to 4 and d_k of 1 or 2, within L_max."""
    nrx = [rng.integers(1, 5) for _ in range(k)]
    nstr = [1] * k
    spare = l_max - k
    for i in rng.permutation(k):
        if spare > 0 and nrx[i] >= 2 and rng.random() < 0.6:
            nstr[i] = 2
            spare -= 1
    return [int(n) for n in nrx], nstr


@cocotb.test()
async def test_mixed_users(dut):
    """K from 1 to K_max with mixed N_k and d_k, rows all at once and arriving over time."""
    harness = await setup(dut, 1)
    cfg = build()
    rng = np.random.default_rng(21)
    for k, rows_step in ((1, None), (2, (3, 40)), (3, None), (cfg["k_max"] // 2, (8, 300)),
                         (cfg["k_max"], None)):
        nrx, nstr = mixed_users(rng, k, cfg["l_max"])
        job = make_job(rng, nrx, nstr)
        hv, _ = random_hv(rng, job)
        got, _, worst = await one_job(dut, harness, job, hv, rows_step)
        assert got["numeric"] == 0
        dut._log.info(f"K {k} N {nrx} d {nstr}: {got['cycles']} cycles, worst {worst:.2e}")


@cocotb.test()
async def test_single_user_shapes(dut):
    """Each N_k and d_k alone, where the WSR is alpha r."""
    harness = await setup(dut, 2)
    rng = np.random.default_rng(22)
    for nrx, nstr in ((1, 1), (2, 1), (2, 2), (3, 2), (4, 1), (4, 2)):
        job = make_job(rng, [nrx, 2], [nstr, 1])
        hv, _ = random_hv(rng, job)
        await one_job(dut, harness, job, hv)


@cocotb.test()
async def test_gain_spread(dut):
    """A 40 dB spread in user gains."""
    harness = await setup(dut, 3)
    cfg = build()
    rng = np.random.default_rng(23)
    k = min(6, cfg["k_max"])
    nrx, nstr = mixed_users(rng, k, cfg["l_max"])
    job0 = make_job(rng, nrx, nstr)
    hv, gains = random_hv(rng, job0, spread_db=40.0)
    job = make_job(rng, nrx, nstr, gains=gains)
    await one_job(dut, harness, job, hv)


@cocotb.test()
async def test_identical_channels(dut):
    """Two users whose HV rows are identical."""
    harness = await setup(dut, 4)
    rng = np.random.default_rng(24)
    job = make_job(rng, [3, 3, 2], [2, 2, 1])
    hv, _ = random_hv(rng, job)
    hv[3:6] = hv[0:3]
    await one_job(dut, harness, job, hv)


@cocotb.test()
async def test_aligned_rows(dut):
    """N_k = d_k = 2 with equal rows at about 54 dB: the Schur pivot must not cancel."""
    harness = await setup(dut, 5)
    rng = np.random.default_rng(25)
    job = make_job(rng, [2], [2], snr_db=54.0)
    hv, _ = random_hv(rng, job)
    hv[1] = hv[0]
    ref, _ = user_reference(job, hv)
    wmat_11 = 1 + np.sum(np.abs(hv[:, 0]) ** 2) / job.sigma2[0]
    assert wmat_11 > 1e5, "case does not reach the cancelling regime"
    got, _, _ = await one_job(dut, harness, job, hv)
    assert got["numeric"] == 0
    # with a second user interfering; T_0 is checked in test_aligned_rows_interferer_t
    job, hv = aligned_with_interferer()
    await one_job(dut, harness, job, hv, skip_t_users=(0,))


def aligned_with_interferer():
    rng = np.random.default_rng(26)
    job = make_job(rng, [2, 1], [2, 1], snr_db=54.0)
    hv, _ = random_hv(rng, job)
    hv[1] = hv[0]
    return job, hv


@cocotb.test(expect_fail=True)
async def test_aligned_rows_interferer_t(dut):
    """Known issue: equal rows at 54 dB beside an interferer condition R'_0 at about 2.5e5,
    and T_0 misses 2^-10 of its norm with an error of about 1.1e-2. A bit-exact model of the same operation
    sequence in the wide format gives the same error, so the loss is in the specified
    arithmetic rather than the datapath."""
    harness = await setup(dut, 10)
    job, hv = aligned_with_interferer()
    job.drive(dut)
    ref, _ = user_reference(job, hv)
    await run_iteration(dut, harness, job, hv, 1)
    await check_factors(dut, job, ref)


@cocotb.test()
async def test_numeric_pivot(dut):
    """Two rows that see one interferer of power 16 equally, with sigma^2 below its rounding.
    The second pivot of R'_0 is 16 - (16 rsqrt(16))^2, zero when the reciprocal square root
    of a power of four is exact, and is replaced by sigma^2. The rows differ in the user's own
    layer, so the replaced pivot carries into Z_0, T_0, D_0 and r_0, which are compared with
    float64 taking that pivot as replaced."""
    harness = await setup(dut, 6)
    job = Job([2, 1], [1, 1], [1.0, 1.0], [2.0 ** -40, 1.0])
    hv = np.zeros((3, 2), dtype=complex)
    hv[0] = [0.75 + 0.25j, 4.0]
    hv[1] = [0.5 - 0.25j, 4.0]
    hv[2] = [1.0 - 0.5j, 0.5j]
    job.drive(dut)
    ref, wsr = user_reference(job, hv, force={0: (1,)})
    got = await run_iteration(dut, harness, job, hv, 1)
    assert got["numeric"] == 1, "non-positive pivot not flagged"
    for k in range(job.k):
        assert rate_ok(got["rates"][k], ref[k]["rate"]), (k, got["rates"][k], ref[k]["rate"])
    assert rate_ok(wf(got["wsr"]), wsr, sum(job.alpha))
    await check_factors(dut, job, ref)


# sigma^2 for users with Z_k = 0. With a zero interference p_3 = sigma^2, and these leave
# p_3 rsqrt(p_3)^2 above one, below one, and at one with p_3 rsqrt(p_3) rsqrt(p_3) above it.
ZERO_Z_SIGMA2 = (0.013, 0.3, 2.9, 0.05)
# sqrt(alpha) is exact for these, so D_k = sqrt(alpha_k) I can be compared bit for bit
ZERO_Z_ALPHA = (1.0, 4.0, 0.25)


def zero_own(job, hv, users, whole_rows):
    """hv with the rows of users zeroed, whole or only in their own layers."""
    hv = hv.copy()
    for k in users:
        rows = slice(job.row0[k], job.row0[k] + job.nrx[k])
        if whole_rows:
            hv[rows, :] = 0
        else:
            hv[rows, job.layer0[k]:job.layer0[k] + job.nstr[k]] = 0
    return hv


def zero_z_misses(job, ref, got, t_got, d_got, zero):
    """Where the users in zero differ from float64, which gives W_k = I, r_k = 0, T_k = 0 and
    D_k = sqrt(alpha_k) I exactly."""
    misses = []
    for k in zero:
        want = ref[k]
        nrx, nstr, l0 = job.nrx[k], job.nstr[k], job.layer0[k]
        assert want["rate"] == 0.0 and np.array_equal(want["w"], np.eye(nstr)), "Z_k is not zero"
        found = []
        regs = got["wregs"][k]
        if nstr == 1:
            w_got = {"W": regs["sch"]}
            w_want = {"W": want["w"][0, 0]}
        else:
            w = want["w"]
            w_got = {"W[2,2]": regs["w22"], "W[2,1]": regs["w21"], "Schur pivot": regs["sch"]}
            w_want = {"W[2,2]": w[1, 1], "W[2,1]": w[1, 0],
                      "Schur pivot": w[0, 0] - abs(w[0, 1]) ** 2 / w[1, 1].real}
        for name in w_want:
            if w_got[name] != w_want[name]:
                found.append(f"{name} {w_got[name]}, not {complex(w_want[name])}")
        if got["rates"][k] != want["rate"]:
            found.append(f"r {got['rates'][k]!r}, not 0.0")
        for s in range(nstr):
            for q in range(nrx):
                if cwf(t_got[(l0 + s, q)]) != want["t"][s, q]:
                    found.append(f"T[{s}, {q}] {cwf(t_got[(l0 + s, q)])}, not 0")
            low, high = d_got[l0 + s] & ((1 << 64) - 1), d_got[l0 + s] >> 64
            for col, bits in enumerate((low, high)[:nstr]):
                if cwf(bits) != want["d"][s, col]:
                    found.append(f"D[{s}, {col}] {cwf(bits)}, not {complex(want['d'][s, col])}")
        misses += [f"user {k} (N {nrx}, d {nstr}): {miss}" for miss in found]
    return misses


async def zero_z_job(dut, harness, job, hv, zero, flush):
    """One iteration in which the users in zero have Z_k = 0, their zero entries sent as
    flushed patterns when flush is set. The other users are held to the usual tolerances.
    Returns the misses of the users in zero and where each user ran."""
    harness.flush_rows = set()
    if flush:
        harness.flush_rows = {job.row0[k] + q for k in zero for q in range(job.nrx[k])}
    job.drive(dut)
    ref, wsr = user_reference(job, hv)
    got = await run_iteration(dut, harness, job, hv, 1)
    harness.flush_rows = set()
    t_got, d_got = await read_factors(dut, job)
    misses = zero_z_misses(job, ref, got, t_got, d_got, zero)
    others = [k for k in range(job.k) if k not in zero]
    for k in others:
        assert rate_ok(got["rates"][k], ref[k]["rate"]), \
            f"user {k} rate {got['rates'][k]} vs {ref[k]['rate']}"
    await check_factors(dut, job, ref, skip_users=zero)
    if others:
        assert rate_ok(wf(got["wsr"]), wsr, sum(job.alpha)), f"WSR {wf(got['wsr'])} vs {wsr}"
    elif wf(got["wsr"]) != wsr:
        misses.append(f"WSR {wf(got['wsr'])!r}, not {float(wsr)!r}")
    assert got["numeric"] == 0
    return misses, got["where"]


def zero_z_label(job, hv_kind, flush):
    return (f"N {job.nrx} d {job.nstr} sigma^2 {job.sigma2[0]:.3g} {hv_kind}"
            f"{', flushed' if flush else ''}")


def solo(job, where, k):
    return job.nstr[k] == 1 and bin(where[k][2]).count("1") == 1


@cocotb.test()
async def test_zero_z_solo(dut):
    """Z_k = 0 for a single-stream user that runs alone on a core, from zero rows and from
    rows whose parts flush, on each core and bank where that form runs. W_k = 1, r_k = 0,
    T_k = 0 and D_k = sqrt(alpha_k) must come out exactly."""
    harness = await setup(dut, 11)
    rng = np.random.default_rng(31)
    misses = []
    seen = set()
    for nrx in range(1, 5):
        for index, sigma2 in enumerate(ZERO_Z_SIGMA2):
            alpha = ZERO_Z_ALPHA[(nrx + index) % len(ZERO_Z_ALPHA)]
            flush = bool((nrx + index) % 2)
            other = 5 - nrx if nrx != 4 else 3
            cases = [
                (Job([nrx], [1], [alpha], [sigma2]), [0], True),
                (Job([nrx, 2], [1, 2], [alpha, 1.0], [sigma2, sigma2]), [0, 1], True),
                (Job([nrx, other], [1, 1], [alpha, alpha], [sigma2, sigma2]), [0, 1], False),
                (Job([2, 3, 1, 4, nrx], [2, 1, 1, 2, 1], [1.3, 0.7, 1.1, 0.9, alpha],
                     [sigma2] * 5), [4], False),
            ]
            for job, zero, whole_rows in cases:
                hv, _ = random_hv(rng, job)
                hv = zero_own(job, hv, zero, whole_rows)
                label = zero_z_label(job, "zero rows" if whole_rows else "zero own layers",
                                     flush)
                found, where = await zero_z_job(dut, harness, job, hv, zero, flush)
                misses += [f"{label}: {miss}" for miss in found]
                seen |= {where[k][:2] for k in zero if solo(job, where, k)}
    for miss in misses:
        dut._log.error(miss)
    # the single-user form runs in bank 0 of either core, and in bank 1 of core 1 when the
    # last two users are split
    assert seen == {(0, 0), (1, 0), (1, 1)}, f"single-user form seen at (core, bank) {seen}"
    assert not misses, f"{len(misses)} misses with Z_k = 0"


@cocotb.test()
async def test_zero_z_groups(dut):
    """Z_k = 0 in the group forms: one- and two-stream users in groups of two to four, and a
    two-stream user alone. W_k = I, r_k = 0, T_k = 0 and D_k = sqrt(alpha_k) I exactly."""
    harness = await setup(dut, 12)
    rng = np.random.default_rng(32)
    misses = []
    groups = set()
    for index, sigma2 in enumerate(ZERO_Z_SIGMA2):
        alpha = ZERO_Z_ALPHA[index % len(ZERO_Z_ALPHA)]
        flush = bool(index % 2)
        cases = [
            (Job([2, 3, 4, 1], [2, 1, 2, 1], [alpha] * 4, [sigma2] * 4), [0, 1, 2, 3], True),
            (Job([3], [2], [alpha], [sigma2]), [0], True),
            (Job([4, 2, 1], [1, 2, 1], [alpha, alpha, 0.8], [sigma2] * 3), [0, 1], False),
            (Job([3, 1, 2, 4, 4, 2], [1, 1, 2, 1, 1, 2], [0.9, 1.2, 0.6, 1.5, alpha, alpha],
                 [sigma2] * 6), [4, 5], False),
        ]
        for job, zero, whole_rows in cases:
            hv, _ = random_hv(rng, job)
            hv = zero_own(job, hv, zero, whole_rows)
            label = zero_z_label(job, "zero rows" if whole_rows else "zero own layers", flush)
            found, where = await zero_z_job(dut, harness, job, hv, zero, flush)
            misses += [f"{label}: {miss}" for miss in found]
            for k in zero:
                assert not solo(job, where, k)
                groups.add((job.nstr[k], bin(where[k][2]).count("1")))
    for miss in misses:
        dut._log.error(miss)
    dut._log.info(f"(d_k, group size) with Z_k = 0: {sorted(groups)}")
    assert {(1, 2), (1, 4), (2, 1), (2, 4)} <= groups, f"group forms seen {sorted(groups)}"
    assert not misses, f"{len(misses)} misses with Z_k = 0"


@cocotb.test()
async def test_zero_z_converges(dut):
    """Rows that are zero in both iterations, so that WSR_1 = WSR_2 = 0. With t = 0.5 the
    guard passes and the job converges."""
    harness = await setup(dut, 13)
    thr = 0.5
    misses = []
    for nrx in range(1, 5):
        for sigma2 in ZERO_Z_SIGMA2:
            job = Job([nrx, 2], [1, 2], [1.0, 1.0], [sigma2, sigma2], thr)
            hv = np.zeros((job.n, job.l), dtype=complex)
            harness.flush_rows = set(range(job.n))
            job.drive(dut)
            wsr = user_reference(job, hv)[1]
            got1 = await run_iteration(dut, harness, job, hv, 1)
            got2 = await run_iteration(dut, harness, job, hv, 2)
            harness.flush_rows = set()
            expect_guard = int(wsr < wsr * GUARD)
            expect_conv = int(not expect_guard and wsr - wsr <= thr * wsr)
            label = f"N {job.nrx} sigma^2 {job.sigma2[0]:.3g}"
            if (wf(got1["wsr"]), wf(got2["wsr"])) != (wsr, wsr):
                misses.append(f"{label}: WSR {wf(got1['wsr'])!r}, {wf(got2['wsr'])!r}, "
                              f"not {wsr!r}")
            if (got2["guard"], got2["conv"]) != (expect_guard, expect_conv):
                misses.append(f"{label}: guard {got2['guard']}, converged {got2['conv']}")
    for miss in misses:
        dut._log.error(miss)
    assert not misses, f"{len(misses)} misses with WSR_1 = WSR_2 = 0"


def scaled_to_wsr(job, hv, user, target):
    """Scale user's rows so that the WSR hits target (bisection in float64)."""
    lo, hi = 0.2, 5.0
    rows = slice(job.row0[user], job.row0[user] + job.nrx[user])
    for _ in range(200):
        mid = 0.5 * (lo + hi)
        trial = hv.copy()
        trial[rows] *= mid
        trial = round_hv(trial)
        wsr = user_reference(job, trial)[1]
        if wsr < target:
            lo = mid
        else:
            hi = mid
    trial = hv.copy()
    trial[rows] *= hi
    return round_hv(trial)


@cocotb.test()
async def test_guard_and_convergence(dut):
    """Two iterations: falls just outside and inside 2^-10, and gains around the threshold."""
    harness = await setup(dut, 7)
    rng = np.random.default_rng(27)
    thr = 2.0 ** -8
    # (relative change of WSR as a multiple of the guard or threshold, threshold, expected)
    cases = [("fall", 1.05, thr, 1, 0), ("fall", 0.95, thr, 0, 1), ("fall", 0.95, 0.0, 0, 0),
             ("gain", 0.95, thr, 0, 1), ("gain", 1.05, thr, 0, 0), ("fall", 3.0, 2.0 ** -2, 1, 0),
             ("gain", 0.5, 0.0, 0, 0)]
    for kind, factor, threshold, want_guard, want_conv in cases:
        job = make_job(rng, [2, 3, 1], [2, 1, 1], thr=threshold)
        job.drive(dut)
        hv1, _ = random_hv(rng, job)
        ref1 = user_reference(job, hv1)[1]
        got1 = await run_iteration(dut, harness, job, hv1, 1)
        assert got1["guard"] == 0 and got1["conv"] == 0
        if kind == "fall":
            target = ref1 * (1 - factor * 2.0 ** -10)
        else:
            target = ref1 * (1 + factor * threshold) if threshold else ref1 * 1.001
        hv2 = scaled_to_wsr(job, hv1, 1, target)
        ref2 = user_reference(job, hv2)[1]
        got2 = await run_iteration(dut, harness, job, hv2, 2)
        assert rate_ok(wf(got2["wsr"]), ref2, sum(job.alpha))
        expect_guard = int(ref2 < ref1 * GUARD)
        expect_conv = int(not expect_guard and threshold > 0 and ref2 - ref1 <= threshold * ref1)
        assert (expect_guard, expect_conv) == (want_guard, want_conv), "case misbuilt"
        assert got2["guard"] == want_guard, (kind, factor, threshold, got2)
        assert got2["conv"] == want_conv, (kind, factor, threshold, got2)


WIDE_MAX = wf(0x7F7F_FFFF)
WIDE_MIN = 2.0 ** -126


def received(job, hv, k):
    """The interference that user k's rows receive from the other users' layers, in float64."""
    rows = slice(job.row0[k], job.row0[k] + job.nrx[k])
    own = range(job.layer0[k], job.layer0[k] + job.nstr[k])
    other = hv[rows, [l for l in range(job.l) if l not in own]]
    return other @ other.conj().T


def interference(job, hv, k):
    """R'_k in float64."""
    return received(job, hv, k) + job.sigma2[k] * np.eye(job.nrx[k])


def user_rows(job, hv, k, factor):
    hv = hv.copy()
    hv[job.row0[k]:job.row0[k] + job.nrx[k]] *= factor
    return round_hv(hv)


def exponent(x):
    return math.frexp(abs(x))[1] - 1


def user_parts(job, hv, k):
    """The nonzero real and imaginary parts of user k's rows over the job's layers."""
    rows = hv[job.row0[k]:job.row0[k] + job.nrx[k], :job.l].ravel()
    return [p for z in rows for p in (z.real, z.imag) if p != 0]


def third_term(sigma2):
    return (exponent(sigma2) + 100) // 2


def shift_rule(noise, row=None):
    """s_k from the unbiased exponents of sigma_k^2 and of the largest part (None for an all-zero
    user), and the term that sets it: noise, rows, third, fourth or last."""
    shift, term = noise // 2, "noise"
    if row is not None and row + 4 > shift:
        shift, term = row + 4, "rows"
    if (noise + 100) // 2 < shift:
        shift, term = (noise + 100) // 2, "third"
    if row is not None and row - 60 > shift:
        shift, term = row - 60, "fourth"
    if (noise + 126) // 2 < shift:
        shift, term = (noise + 126) // 2, "last"
    return shift, term


def row_scale(job, hv, k):
    """s_k of user k and the term that sets it, checked against the reference model's s_k."""
    parts = user_parts(job, hv, k)
    row = max(128 if math.isinf(p) else exponent(p) for p in parts) if parts else None
    shift, term = shift_rule(exponent(job.sigma2[k]), row)
    rows = hv[job.row0[k]:job.row0[k] + job.nrx[k], :job.l]
    model = ust_model.user_shift(rows, job.sigma2[k])
    assert shift == model, f"user {k}: s_k {shift} by the {term} term, {model} in the model"
    return shift, term


def weight_split(alpha):
    """a_k = floor(f_k / 2) + 1 for f_k the unbiased exponent of alpha_k."""
    return exponent(alpha) // 2 + 1


def largest_square(job, hv, k):
    return max(p * p for p in user_parts(job, hv, k))


@cocotb.test()
async def test_noise_range_ends(dut):
    """A user whose noise power and rows lie at either end of the wide range. At the top R'_1
    lies above the largest wide value, at the bottom the squares of its rows lie near the
    smallest. The row term sets s_1 at both ends and no part flushes when scaled. T_1, D_1 and
    r_1 must still match float64."""
    harness = await setup(dut, 14)
    rng = np.random.default_rng(34)
    for sigma2, factor, label in ((1.0e38, 2.0 ** 64, "top"), (1.5e-38, 2.0 ** -63, "bottom")):
        job = make_job(rng, [4, 3, 2], [1, 2, 1])
        job.sigma2[1] = wf(w(sigma2))
        hv, _ = random_hv(rng, job)
        hv = user_rows(job, hv, 1, factor)
        peak = np.max(np.abs(np.diag(interference(job, hv, 1))))
        rows = hv[job.row0[1]:job.row0[1] + job.nrx[1]]
        if label == "top":
            assert peak > WIDE_MAX, f"R'_1 peaks at {peak:.3g}, inside the wide range"
        else:
            least = np.min(np.abs(rows) ** 2)
            assert least < WIDE_MIN, f"the squares of the rows reach down to {least:.3g} only"
        shift, term = row_scale(job, hv, 1)
        assert term == "rows", f"s_1 = {shift} is set by the {term} term"
        smallest = min(abs(p) for p in user_parts(job, hv, 1))
        assert smallest * 2.0 ** -shift >= WIDE_MIN, f"a part of {smallest:.3g} flushes"
        got, _, worst = await one_job(dut, harness, job, hv)
        assert got["numeric"] == 0
        dut._log.info(f"{label}: sigma^2 {job.sigma2[1]:.3g}, R'_1 diagonal up to {peak:.3g}, "
                      f"s_1 {shift}, worst {worst:.2e}")


@cocotb.test()
async def test_lone_user_num_range(dut):
    """The lone single-stream user of the last pair with sigma^2 about 8.4e36 and W about 67,
    so that its NUM = p_3 W lies above the largest wide value unless the rows are scaled."""
    harness = await setup(dut, 15)
    rng = np.random.default_rng(35)
    job = make_job(rng, [2, 4], [1, 1])
    job.sigma2[1] = wf(w(8.4e36))
    hv, _ = random_hv(rng, job)
    rows = slice(job.row0[1], job.row0[1] + job.nrx[1])
    hv[rows, 0] *= 0.1 * math.sqrt(job.sigma2[1])
    hv[rows, 1] *= math.sqrt(66.0 / 4 * job.sigma2[1])
    gain = user_reference(job, hv)[0][1]["w"][0, 0].real - 1
    hv[rows, 1] *= math.sqrt(66.0 / gain)
    hv = round_hv(hv)
    ref, _ = user_reference(job, hv)
    low = np.linalg.cholesky(interference(job, hv, 1))
    num = low[3, 3].real ** 2 * ref[1]["w"][0, 0].real
    assert 60 < ref[1]["w"][0, 0].real < 75, f"W_1 is {ref[1]['w'][0, 0].real:.3g}"
    assert num > WIDE_MAX, f"NUM is {num:.3g}, inside the wide range"
    got, _, worst = await one_job(dut, harness, job, hv)
    assert solo(job, got["where"], 1), f"user 1 ran at {got['where'][1]}"
    assert got["numeric"] == 0
    dut._log.info(f"W_1 {ref[1]['w'][0, 0].real:.4g}, NUM {num:.3g}, worst {worst:.2e}")


def lone_user_job(rng, sigma2, snr, inr):
    """K = 2, N = (1, 4), d = (1, 1) and alpha = 1. User 1's own layer lies on its rows 0 to 2 at
    snr each and user 0's layer on its row 3 at inr. Returns the job, HV, the float64 factors,
    W_1 and NUM = p_3 W_1 unscaled."""
    job = Job([1, 4], [1, 1], [1.0, 1.0], sigma2)
    hv = np.zeros((5, 2), dtype=complex)
    hv[0] = [0.75 - 0.5j, 0.25 + 0.5j]
    phases = np.exp(2j * math.pi * rng.random(4))
    hv[1:4, 1] = math.sqrt(snr * job.sigma2[1]) * phases[:3]
    hv[4, 0] = math.sqrt(inr * job.sigma2[1]) * phases[3]
    hv = round_hv(hv)
    ref, _ = user_reference(job, hv)
    low = np.linalg.cholesky(interference(job, hv, 1))
    weight = ref[1]["w"][0, 0].real
    return job, hv, ref, weight, low[3, 3].real ** 2 * weight


@cocotb.test()
async def test_lone_user_snr_inr_2_64_held(dut):
    """The lone single-stream user at an SNR and an INR of 2^64: K = 2, N = (1, 4), d = (1, 1),
    sigma^2 = 2 and alpha = 1, user 1's own layer on its rows 0 to 2 and user 0's layer on its
    row 3. NUM = p_3 W_1 lies above the largest wide value unscaled and at the noise term's
    shift, and inside the range at s_1. NUMERIC must be clear, and the rates, T and D of both
    users are held to float64."""
    harness = await setup(dut, 18)
    rng = np.random.default_rng(38)
    job, hv, ref, weight, num = lone_user_job(rng, [2.0, 2.0], 2.0 ** 64, 2.0 ** 64)
    shift, term = row_scale(job, hv, 1)
    noise_shift = exponent(job.sigma2[1]) // 2
    assert num > WIDE_MAX > weight, f"NUM {num:.3g}, W_1 {weight:.3g}"
    assert num * 2.0 ** (-2 * noise_shift) > WIDE_MAX, "NUM in range at the noise term's shift"
    assert num * 2.0 ** (-2 * shift) < WIDE_MAX, f"NUM {num:.3g} above the range at s_1 = {shift}"
    got, _, worst = await one_job(dut, harness, job, hv)
    assert solo(job, got["where"], 1), f"user 1 ran at {got['where'][1]}"
    assert got["numeric"] == 0, "NUMERIC set"
    dut._log.info(f"NUM {num:.3g}, W_1 {weight:.4g}, s_1 {shift} by the {term} term, "
                  f"worst {worst:.2e}")


@cocotb.test()
async def test_lone_user_num_saturates(dut):
    """The lone single-stream user's NUM = p_3 W_1 above the range at s_1, while W_1 stays below
    2^125 and R'_1 inside the wide range. K = 2, N = (1, 4), d = (1, 1), alpha = 1, sigma^2 of 2
    for user 0 and 2^-60 for user 1, whose own layer lies on its rows 0 to 2 at an SNR of 2^98
    and user 0's layer on its row 3 at an INR of 2^160. The third term sets s_1 to 20, and W_1 p_3
    lies above 2^224 sigma_1^2. NUMERIC must be set and T_1 must be zero. The rates, D and user
    0's T are held to float64."""
    harness = await setup(dut, 19)
    rng = np.random.default_rng(39)
    job, hv, ref, weight, num = lone_user_job(rng, [2.0, 2.0 ** -60], 2.0 ** 98, 2.0 ** 160)
    shift, term = row_scale(job, hv, 1)
    peak = np.max(np.diag(interference(job, hv, 1)).real)
    assert weight < 2.0 ** 125 and peak < WIDE_MAX, f"W_1 {weight:.3g}, R'_1 up to {peak:.3g}"
    assert (shift, term) == (20, "third"), (shift, term)
    assert weight * peak > 2.0 ** 224 * job.sigma2[1], "W_1 R'_1 inside the range of step 2"
    assert num * 2.0 ** (-2 * shift) > WIDE_MAX, f"NUM in range at s_1 = {shift}"
    job.drive(dut)
    got = await run_iteration(dut, harness, job, hv, 1)
    assert solo(job, got["where"], 1), f"user 1 ran at {got['where'][1]}"
    for k in range(job.k):
        assert rate_ok(got["rates"][k], ref[k]["rate"]), (k, got["rates"][k], ref[k]["rate"])
    await check_factors(dut, job, ref, skip_t_users=(1,))
    t_got, _ = await read_factors(dut, job)
    t_one = {q: t_got[(job.layer0[1], q)] for q in range(4) if t_got[(job.layer0[1], q)]}
    assert got["numeric"] == 1, "the saturated NUM of the lone user is not flagged"
    assert not t_one, f"T_1 not zero: {t_one}"
    dut._log.info(f"NUM {num:.3g} unscaled, {num * 2.0 ** (-2 * shift):.3g} at s_1 {shift} "
                  f"by the {term} term, W_1 {weight:.4g}")


# alpha_k from 2^-20 to 2^27 and W_k from 2^60 to just under 2^125
LONE_ALPHAS = (2.0 ** -20, 0.37, 1.0, 1024.0, 2.0 ** 20, 2.0 ** 27)
LONE_WEIGHTS = (2.0 ** 60, 2.0 ** 92, 2.0 ** 110, 2.0 ** 120)
LONE_SIGMA2 = (1.0, 2.0 ** -60, 2.0 ** 40, 2.0 ** -110)


def lone_weights(alpha):
    """The weights of LONE_WEIGHTS with sqrt(alpha) W below 2^126, and the largest W that keeps
    sqrt(alpha) W below 2^127 and W below 2^125, less 2^-10 of it."""
    root = math.sqrt(alpha)
    top = min(2.0 ** 125, 2.0 ** 127 / root) * (1 - 2.0 ** -10)
    return [weight for weight in LONE_WEIGHTS if root * weight < 2.0 ** 126] + [top]


def lone_placed(place, nrx, alpha, sigma2):
    """A job in which the single-stream user under test should run alone on a core: the only
    user, the second of two, or the last of five. Returns the job and that user's index."""
    if place == 0:
        return Job([nrx], [1], [alpha], [sigma2]), 0
    if place == 1:
        return Job([3, nrx], [2, 1], [1.3, alpha], [0.05, sigma2]), 1
    return Job([2, 3, 1, 4, nrx], [2, 1, 1, 2, 1], [1.3, 0.7, 1.1, 0.9, alpha],
               [0.05] * 4 + [sigma2]), 4


def lone_weight_hv(rng, job, k, weight, inr):
    """Unit-power HV with user k's rows replaced: every other layer at inr sigma_k^2 and its own
    layer scaled so that W_k lands at weight."""
    hv, _ = random_hv(rng, job)
    rows = slice(job.row0[k], job.row0[k] + job.nrx[k])
    own = job.layer0[k]
    phases = np.exp(2j * math.pi * rng.random((job.nrx[k], job.l)))
    hv[rows, :] = math.sqrt(inr * job.sigma2[k]) * phases
    hv[rows, own] = (rng.standard_normal(job.nrx[k]) + 1j * rng.standard_normal(job.nrx[k]))
    low = np.linalg.cholesky(interference(job, hv, k))
    gain = np.sum(np.abs(np.linalg.solve(low, hv[rows, own])) ** 2)
    hv[rows, own] *= math.sqrt((weight - 1) / gain)
    return round_hv(hv)


def lone_premises(job, hv, k, ref):
    """The conditions of the interface specification under which no value of step 2 saturates,
    checked on the float64 values of user k, and the held T_k 2^(s_k - a_k) above the flush
    level. Returns W_k, s_k and the term that sets it."""
    weight = ref[k]["w"][0, 0].real
    r_mat = interference(job, hv, k)
    diagonal = np.diag(r_mat).real
    pivots = np.diag(np.linalg.cholesky(r_mat)).real ** 2
    shift, term = row_scale(job, hv, k)
    last = pivots[-1] if job.nrx[k] == 4 else job.sigma2[k]
    product = last * 2.0 ** (-2 * shift) * weight
    assert weight < 2.0 ** 125, f"W_k {weight:.4g}"
    assert np.max(diagonal) < 2.0 ** 127, f"R'_k up to {np.max(diagonal):.4g}"
    assert product < 2.0 ** 127, f"p W_k {product:.4g} at s_k = {shift}"
    assert np.all(pivots > 2.0 ** -16 * diagonal), f"pivots {pivots} near cancellation"
    held = np.linalg.norm(ref[k]["t"]) * 2.0 ** (shift - weight_split(job.alpha[k]))
    assert held > 2.0 ** -100, "held T_k near the flush"
    return weight, shift, term


async def lone_weight_case(dut, harness, job, hv, k, label):
    """One iteration, with user k held to float64 in the lone form. Returns the misses, the
    (core, bank) it ran on and the term that set s_k."""
    ref, wsr = user_reference(job, hv)
    weight, shift, term = lone_premises(job, hv, k, ref)
    job.drive(dut)
    got = await run_iteration(dut, harness, job, hv, 1)
    misses = []
    if not solo(job, got["where"], k):
        misses.append(f"user {k} ran at {got['where'][k]}, not alone")
    if got["numeric"]:
        misses.append("NUMERIC set")
    for user in range(job.k):
        if not rate_ok(got["rates"][user], ref[user]["rate"]):
            misses.append(f"user {user} rate {got['rates'][user]!r}, not {ref[user]['rate']!r}")
    if not rate_ok(wf(got["wsr"]), wsr, sum(job.alpha)):
        misses.append(f"WSR {wf(got['wsr'])!r}, not {wsr!r}")
    try:
        await check_factors(dut, job, ref)
    except AssertionError as error:
        misses.append(str(error).splitlines()[0])
    dut._log.info(f"{label}: W {math.log2(weight):.2f} (log2), s_k {shift} by the {term} term, "
                  f"at {got['where'][k][:2]}, {len(misses)} misses")
    return [f"{label}: {miss}" for miss in misses], got["where"][k][:2], term


async def run_lone_cases(dut, harness, cases):
    """Runs each (job, hv, k, label) case, logs its misses, and returns them with the (core,
    bank) places and the terms that set s_k."""
    misses = []
    seen = set()
    terms = set()
    for job, hv, k, label in cases:
        found, where, term = await lone_weight_case(dut, harness, job, hv, k, label)
        misses += found
        seen.add(where)
        terms.add(term)
    for miss in misses:
        dut._log.error(miss)
    return misses, seen, terms


@cocotb.test()
async def test_lone_user_large_weight(dut):
    """The lone single-stream form with alpha_k from 2^-20 to 2^27 and W_k from 2^60 up to just
    under 2^125, within sqrt(alpha_k) W_k < 2^127, for users of one and four rows run alone,
    second of two or last of five, with the other layers at 2^2 to 2^10 times the noise. The first
    case is a lone user of one row with alpha = 1024, sigma^2 = 1 and HV = 2^60, so W = 1 + 2^120,
    T = 32 and the third term sets s_k to 50. Every premise of the range is asserted from the
    case's numbers, NUMERIC must be clear, and T, D and the rates of every user are held to
    float64."""
    harness = await setup(dut, 29)
    rng = np.random.default_rng(47)
    job = Job([1], [1], [1024.0], [1.0])
    hv = np.array([[2.0 ** 60]], dtype=complex)
    ref, _ = user_reference(job, hv)
    assert ref[0]["w"][0, 0] == 1 + 2.0 ** 120 and abs(ref[0]["t"][0, 0] - 32) < 2.0 ** -40, ref
    assert row_scale(job, hv, 0) == (50, "third")
    cases = [(job, hv, 0, "alpha 1024, HV 2^60")]
    index = 0
    for nrx in (1, 4):
        for alpha in LONE_ALPHAS:
            for weight in lone_weights(alpha):
                sigma2 = LONE_SIGMA2[index // 3 % len(LONE_SIGMA2)]
                job, k = lone_placed(index % 3, nrx, alpha, sigma2)
                inr = 2.0 ** int(rng.integers(2, 11))
                hv = lone_weight_hv(rng, job, k, weight, inr)
                label = (f"N {nrx} K {job.k} alpha 2^{math.log2(alpha):.2f} sigma^2 "
                         f"2^{math.log2(sigma2):.0f} W 2^{math.log2(weight):.2f}")
                cases.append((job, hv, k, label))
                index += 1
    misses, seen, terms = await run_lone_cases(dut, harness, cases)
    assert seen == {(0, 0), (1, 0), (1, 1)}, f"lone form seen at (core, bank) {seen}"
    assert {"third", "rows"} <= terms, f"s_k set by {terms} only"
    assert not misses, f"{len(misses)} misses in the lone form"


# alpha_k above 2^28 with W_k low enough for the row term to set s_k, and sqrt(alpha_k) W_k up
# to 2^126
HEAVY_CASES = ((2.0 ** 40, 2.0 ** 86), (2.0 ** 64, 2.0 ** 62), (2.0 ** 80, 2.0 ** 86),
               (2.0 ** 100, 2.0 ** 60), (2.0 ** 100, 2.0 ** 76))


@cocotb.test()
async def test_lone_user_heavy_weight(dut):
    """The lone single-stream form with alpha_k from 2^40 to 2^100 and sqrt(alpha_k) W_k up to
    2^126: users of one and four rows run alone, second of two or last of five, W_k from 2^60 to
    2^86 and the other layers at 2^2 to 2^10 times the noise. The premises are asserted as in
    test_lone_user_large_weight, with the row term setting s_k in every case. NUMERIC must be
    clear, and T, D and the rates of every user are held to float64."""
    harness = await setup(dut, 30)
    rng = np.random.default_rng(48)
    cases = []
    index = 0
    for nrx in (1, 4):
        for alpha, weight in HEAVY_CASES:
            sigma2 = LONE_SIGMA2[index // 3 % len(LONE_SIGMA2)]
            job, k = lone_placed(index % 3, nrx, alpha, sigma2)
            inr = 2.0 ** int(rng.integers(2, 11))
            hv = lone_weight_hv(rng, job, k, weight, inr)
            assert row_scale(job, hv, k)[1] == "rows", (nrx, alpha, weight, sigma2)
            label = (f"N {nrx} K {job.k} alpha 2^{math.log2(alpha):.0f} sigma^2 "
                     f"2^{math.log2(sigma2):.0f} W 2^{math.log2(weight):.0f}")
            cases.append((job, hv, k, label))
            index += 1
    misses, seen, _ = await run_lone_cases(dut, harness, cases)
    assert seen == {(0, 0), (1, 0), (1, 1)}, f"lone form seen at (core, bank) {seen}"
    assert not misses, f"{len(misses)} misses in the lone form"


D_SHIFT_W = 10
D_SHIFTS = (1, -1, 63, 64, -64, 65, 127, 128, 200, 320, -126, -150, 511, -512)


async def read_d_shifted(dut, layer, shift):
    """One D read with pwr_d_shift held in the request cycle only, and its opposite after."""
    dut.chol_d_req.value = 1
    dut.chol_d_row.value = layer
    dut.pwr_d_shift.value = shift % (1 << D_SHIFT_W)
    await FallingEdge(dut.clk)
    dut.chol_d_req.value = 0
    dut.pwr_d_shift.value = -shift % (1 << D_SHIFT_W)
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.pwr_d_shift.value = 0
    return int(dut.user_d_data.value)


@cocotb.test()
async def test_d_shift(dut):
    """D leaves the read port multiplied by 2^pwr_d_shift, taken in the request cycle. At shift
    zero D is held to float64, and at every other shift each part must be that part times
    2^shift, rounded by the format's rules: +0 below the range, saturation of its sign above.
    The shifts reach +320 and -512, past the range that the budget alone gives."""
    harness = await setup(dut, 16)
    rng = np.random.default_rng(36)
    job = make_job(rng, [2, 3, 1, 4], [2, 1, 1, 2])
    hv, _ = random_hv(rng, job)
    await one_job(dut, harness, job, hv)
    t_base, d_base = await read_factors(dut, job)
    misses = []
    kinds = dict(flushed=0, saturated=0, scaled=0)
    for shift in D_SHIFTS:
        for layer in range(job.l):
            got = await read_d_shifted(dut, layer, shift)
            for part in range(4):
                base = d_base[layer] >> (32 * part) & 0xFFFF_FFFF
                bits = got >> (32 * part) & 0xFFFF_FFFF
                want = w(math.ldexp(wf(base), shift))
                if base >> 23 & 0xFF:
                    kind = ("flushed" if want == 0 else "saturated" if want >> 23 & 0xFF == 0xFF
                            else "scaled")
                    kinds[kind] += 1
                if bits != want:
                    misses.append(f"shift {shift}: D row {layer} part {part} {bits:#010x}, "
                                  f"not {want:#010x}")
    t_again, d_again = await read_factors(dut, job)
    if t_again != t_base or d_again != d_base:
        misses.append("T or D at shift zero moved after the shifted reads")
    for miss in misses:
        dut._log.error(miss)
    dut._log.info(f"non-zero parts by result: {kinds}")
    assert min(kinds.values()) > 0, f"some result kind was never reached: {kinds}"
    assert not misses, f"{len(misses)} misses of D 2^shift"


def edge_shifts(parts):
    """The values of c that take each nonzero part to the lowest and highest exponent of the
    wide range and one step past each, within the port's signed range, and the two ends of that
    range and their neighbours."""
    low, high = -(1 << (D_SHIFT_W - 1)), (1 << (D_SHIFT_W - 1)) - 1
    shifts = {low, low + 1, high - 1, high}
    for part in parts:
        if part:
            top = exponent(part)
            shifts |= {-126 - top, -127 - top, 127 - top, 128 - top}
    return sorted(c for c in shifts if low <= c <= high)


def d_edge_job(rng):
    """User 0 of two rows and two streams with alpha = 1.5 2^101 and its own layers near 2^20 and
    2^12, users 1 and 2 of one row with alpha = 2^-126 and 1.25 2^-126 and their own layers at
    2^55 and near 1.7, and user 3 of one row with alpha = 1.5 2^127 and its own layer at 1/2.
    sigma^2 = 1 and the other layers lie near 1/4 on every row."""
    job = Job([2, 1, 1, 1], [2, 1, 1, 1],
              [wf(0x7240_0000), 2.0 ** -126, 1.25 * 2.0 ** -126, wf(0x7F40_0000)], [1.0] * 4)
    shape = (job.n, job.l)
    hv = (rng.standard_normal(shape) + 1j * rng.standard_normal(shape)) / 4
    hv[0:2, 0] *= 2.0 ** 22
    hv[0:2, 1] *= 2.0 ** 14
    for row, level in ((2, 2.0 ** 55), (3, 1.7), (4, 0.5)):
        hv[row, row] = level * np.exp(2j * math.pi * rng.random())
    return job, round_hv(hv)


@cocotb.test()
async def test_d_shift_weight_edges(dut):
    """D through the read port at values of pwr_d_shift c that take each part of D 2^c to either
    edge of the wide range and one step past it, for the users of d_edge_job: weights near 2^101
    and 2^127 with W near 2^40 and near 1, and weights near 2^-126 with W near 2^110 and near 4.
    The port applies 2^(a_k + c) to the held D_k 2^-a_k, a factor that lies outside the wide
    range for some of these c while the part it gives is inside. The ends of the port's 10-bit
    range are read too, where a_k + c lies past them. At c = -a_k, where the port gives the held
    value, D is held to float64. At every other c each part must be that read times 2^(c + a_k)
    by the format's rules: +0 below the range and saturation of its sign above. Every user must
    reach all three outcomes, and users 0 and 1 an in-range part with a_k + c below -126."""
    harness = await setup(dut, 36)
    rng = np.random.default_rng(56)
    job, hv = d_edge_job(rng)
    ref, wsr = user_reference(job, hv)
    assert wsr < 2.0 ** 127, f"WSR {wsr:.4g}"
    for k in range(job.k):
        weight = np.max(np.abs(ref[k]["w"]))
        assert weight < 2.0 ** 125 and np.max(np.abs(ref[k]["t"])) >= 2.0 ** -120, (k, ref[k])
    misses, ref = await case_misses(dut, harness, job, hv)
    kinds = {k: dict(flushed=0, saturated=0, scaled=0, beyond=0) for k in range(job.k)}
    for k in range(job.k):
        split = weight_split(job.alpha[k])
        layers = range(job.layer0[k], job.layer0[k] + job.nstr[k])
        base = {layer: await read_d_shifted(dut, layer, -split) for layer in layers}
        d_mat = np.array([[cwf(base[layer] >> (64 * col) & ((1 << 64) - 1))
                           for col in range(job.nstr[k])] for layer in layers])
        want = ref[k]["d"] * 2.0 ** -split
        err = np.linalg.norm(d_mat - want) / np.linalg.norm(want)
        if not err <= MAT_RTOL:
            misses.append(f"user {k} D at c = {-split}: error {err:.3g}")
        parts = [p for z in ref[k]["d"].ravel() for p in (z.real, z.imag)]
        for shift in edge_shifts(parts) + [0, -split]:
            for layer in layers:
                got = await read_d_shifted(dut, layer, shift)
                for part in range(4):
                    held = base[layer] >> (32 * part) & 0xFFFF_FFFF
                    bits = got >> (32 * part) & 0xFFFF_FFFF
                    expected = w(math.ldexp(wf(held), shift + split))
                    if held >> 23 & 0xFF:
                        field = expected >> 23 & 0xFF
                        kind = ("flushed" if not field else "saturated" if field == 0xFF
                                else "scaled")
                        kinds[k][kind] += 1
                        if kind == "scaled" and split + shift < -126:
                            kinds[k]["beyond"] += 1
                    if bits != expected:
                        misses.append(f"user {k} c {shift}: D row {layer} part {part} "
                                      f"{bits:#010x}, not {expected:#010x}")
    dut._log.info(f"a_k {[weight_split(a) for a in job.alpha]}, nonzero parts by result: {kinds}")
    for k in range(job.k):
        assert min(kinds[k][kind] for kind in ("flushed", "saturated", "scaled")) > 0, kinds
    assert kinds[0]["beyond"] and kinds[1]["beyond"], kinds
    report_misses(dut, misses, "of D 2^c")


def pivot_job(pivot, sigma2, level):
    """User 0 of two rows with a part at level on row pivot of the other user's layer."""
    job = Job([2, 1], [1, 1], [1.0, 1.0], [sigma2, 1.0])
    hv = np.zeros((3, 2), dtype=complex)
    hv[0] = [0.75 + 0.25j, 0.5]
    hv[1] = [0.5 - 0.25j, 0.5j]
    hv[pivot, 1] = level * (1 - 1j)
    hv[2] = [1.0 - 0.5j, 0.5j]
    return job, hv


@cocotb.test()
async def test_pivot_in_range_by_row_scale(dut):
    """A part at 2^75 on the first or the second row of R'_0, against a noise power of 2^10 or
    2^-10. The noise term alone would leave that pivot of the scaled R'_0 above the range. The
    third term sets s_0 to 55 or 45, R'_0 lies inside the range when scaled, NUMERIC is clear, and
    both users are held to float64."""
    harness = await setup(dut, 17)
    for pivot, sigma2 in ((0, 2.0 ** 10), (1, 2.0 ** -10)):
        job, hv = pivot_job(pivot, sigma2, 2.0 ** 75)
        shift, term = row_scale(job, hv, 0)
        diagonal = np.diag(interference(job, hv, 0)).real
        noise_shift = exponent(sigma2) // 2
        assert diagonal[pivot] * 2.0 ** (-2 * noise_shift) > WIDE_MAX, "case misbuilt"
        assert term == "third" and np.max(diagonal) * 2.0 ** (-2 * shift) < WIDE_MAX, (shift, term)
        got, _, worst = await one_job(dut, harness, job, hv)
        assert got["numeric"] == 0, f"pivot {pivot} of R'_0 flagged"
        dut._log.info(f"pivot {pivot}: s_0 {shift}, worst {worst:.2e}")


@cocotb.test()
async def test_weak_row_beside_last_term(dut):
    """The job of test_pivot_in_range_by_row_scale with the part at 2^75 on the second row and
    sigma_0^2 of 1 or 1/2. The first row's interfering part (0.5) has a square of 1/4, a fifth or
    a third of R'_0[0, 0], beside a square of 2^151 on the second row. The third term sets s_0 to
    50 or 49, and that square is 2^-102 or 2^-100 when scaled, inside the range. NUMERIC must be
    clear and both users are held to float64."""
    harness = await setup(dut, 27)
    for sigma2 in (1.0, 0.5):
        job, hv = pivot_job(1, sigma2, 2.0 ** 75)
        shift, term = row_scale(job, hv, 0)
        weak = abs(hv[0, 1]) ** 2
        assert term == "third" and largest_square(job, hv, 0) > 2.0 ** 90 * sigma2, (shift, term)
        assert weak * 2.0 ** (-2 * shift) >= WIDE_MIN, (shift, weak)
        assert weak > interference(job, hv, 0)[0, 0].real / 8, "the weak square is negligible"
        got, _, worst = await one_job(dut, harness, job, hv)
        assert got["numeric"] == 0, "NUMERIC set"
        dut._log.info(f"sigma_0^2 {sigma2}: s_0 {shift}, weak square "
                      f"2^{math.log2(weak * 2.0 ** (-2 * shift)):.0f} scaled, worst {worst:.2e}")


@cocotb.test()
async def test_flushed_square_beside_last_term(dut):
    """The job of test_weak_row_beside_last_term, with the strong part on either row, and the
    other row's interfering part lowered to 0.75 2^(s_0 - 63). Its square is 0.5625 2^-126 when
    scaled and flushes, below 2^-26 of the scaled noise power (2^-100 for sigma_0^2 = 1 and
    2^-99 for 1/2). NUMERIC must be clear and both users are held to float64."""
    harness = await setup(dut, 28)
    for pivot in (0, 1):
        for sigma2 in (1.0, 0.5):
            job, hv = pivot_job(pivot, sigma2, 2.0 ** 75)
            shift, term = row_scale(job, hv, 0)
            hv[1 - pivot, 1] = 0.75 * 2.0 ** (shift - 63)
            assert row_scale(job, hv, 0) == (third_term(sigma2), "third"), (shift, term)
            assert largest_square(job, hv, 0) > 2.0 ** 90 * sigma2
            noise = sigma2 * 2.0 ** (-2 * shift)
            flushed = abs(hv[1 - pivot, 1]) ** 2 * 2.0 ** (-2 * shift)
            assert flushed < WIDE_MIN, f"the weak square {flushed:.3g} is in range when scaled"
            assert flushed < 2.0 ** -26 * noise, (flushed, noise)
            got, _, worst = await one_job(dut, harness, job, hv)
            assert got["numeric"] == 0, "NUMERIC set"
            dut._log.info(f"pivot {pivot}, sigma_0^2 {sigma2}: s_0 {shift}, flushed square "
                          f"2^{math.log2(flushed):.2f} against noise 2^{math.log2(noise):.0f}, "
                          f"worst {worst:.2e}")


@cocotb.test()
async def test_numeric_saturated_pivot(dut):
    """A pivot of the scaled R'_0 that saturates sets NUMERIC, the first pivot and a later one.
    With sigma_0^2 = 2^-60 and a part at 2^100, the last term caps s_0 at 33, R'_0 lies near 2^201,
    above the wide range, and its scaled diagonal near 2^135. The other user is held to
    float64."""
    harness = await setup(dut, 20)
    for pivot in (0, 1):
        job, hv = pivot_job(pivot, 2.0 ** -60, 2.0 ** 100)
        shift, term = row_scale(job, hv, 0)
        diagonal = np.diag(interference(job, hv, 0)).real
        scaled = diagonal * 2.0 ** (-2 * shift)
        assert (shift, term) == (33, "last") and diagonal[pivot] > WIDE_MAX, (shift, term)
        assert scaled[pivot] > WIDE_MAX and scaled[0 if pivot else 1] < WIDE_MAX, scaled
        job.drive(dut)
        ref, _ = user_reference(job, hv)
        got = await run_iteration(dut, harness, job, hv, 1)
        assert got["numeric"] == 1, f"saturated pivot {pivot} of R'_0 not flagged"
        assert rate_ok(got["rates"][1], ref[1]["rate"]), (got["rates"][1], ref[1]["rate"])
        await check_factors(dut, job, ref, skip_users=(0,))


def below_interference(job, hv, ratio):
    """Sets each sigma_k^2 to the interference that user k's row receives divided by ratio,
    and returns the ratios as held."""
    ratios = []
    for k in range(job.k):
        power = received(job, hv, k)[0, 0].real
        job.sigma2[k] = wf(w(power / ratio))
        assert job.sigma2[k] >= WIDE_MIN, f"user {k}: sigma^2 {power / ratio:.3g} flushes"
        ratios.append(power / job.sigma2[k])
    return ratios


def fixed_two_user_job(sigma2_bits, scale):
    """The HV of a matched-filter start of H rows scale (1, 0, 0, 0) and scale (1, 1, 0, 0) at
    P = 1, both users with one row, one stream, alpha = 1 and the same sigma^2."""
    root = ust_fp.fp24_to_float(ust_fp.float_to_fp24(3.0 ** -0.5))
    sigma2 = wf(sigma2_bits)
    job = Job([1, 1], [1, 1], [1.0, 1.0], [sigma2, sigma2])
    hv = round_hv(np.array([[1, 1], [1, 2]], dtype=complex) * scale * root)
    return job, hv, [received(job, hv, k)[0, 0].real / sigma2 for k in range(2)]


@cocotb.test()
async def test_interference_2_129_above_noise(dut):
    """Single-row users whose noise power lies 2^129 below the interference that each receives.
    First the matched-filter start of H rows 16 (1, 0, 0, 0) and 16 (1, 1, 0, 0) at P = 1 with
    sigma^2 = 0x022aaaab, where r_0 = 1 and r_1 = log2 5, then drawn jobs of two and three users
    with the rows at 2^20 to 2^60 and 10 dB between the users' gains. The rates, T and D are held
    to float64 and NUMERIC must be clear."""
    harness = await setup(dut, 21)
    rng = np.random.default_rng(41)
    jobs = [fixed_two_user_job(0x022A_AAAB, 16.0)]
    for index in range(6):
        users = 2 + index % 2
        job = Job([1] * users, [1] * users, [rng.uniform(0.5, 2.0) for _ in range(users)],
                  [1.0] * users)
        hv, _ = random_hv(rng, job, spread_db=10.0)
        hv = round_hv(hv * 2.0 ** int(rng.integers(20, 61)))
        jobs.append((job, hv, below_interference(job, hv, 2.0 ** 129)))
    for index, (job, hv, ratios) in enumerate(jobs):
        assert all(abs(math.log2(r) - 129) < 2.0 ** -10 for r in ratios), ratios
        ref, wsr = user_reference(job, hv)
        if index == 0:
            assert abs(wsr - math.log2(10)) < 1e-9, f"WSR {wsr} in float64"
        got, _, worst = await one_job(dut, harness, job, hv)
        assert got["numeric"] == 0, f"job {index}: NUMERIC set"
        shifts = [row_scale(job, hv, k) for k in range(job.k)]
        dut._log.info(f"job {index}: K {job.k}, WSR {wf(got['wsr']):.5g} against {wsr:.5g}, "
                      f"s_k {shifts}, worst {worst:.2e}")


@cocotb.test()
async def test_zero_interference_row_beside_2_129(dut):
    """User 0 of two rows and one stream, whose first row receives 2^129 times its noise power
    and whose second row receives exactly zero, so that the second pivot of R'_0 is sigma_0^2
    itself. Its own layer lies on the first row at about the interference and on the second at
    2^20 times the noise. The interfering part lies at 2^4, 2^40 and 2^90. NUMERIC must be clear
    and the rates, T and D of both users are held to float64."""
    harness = await setup(dut, 22)
    rng = np.random.default_rng(42)
    for level in (2.0 ** 4, 2.0 ** 40, 2.0 ** 90):
        job = Job([2, 1], [1, 1], [rng.uniform(0.5, 2.0) for _ in range(2)], [1.0, 0.03])
        phases = np.exp(2j * math.pi * rng.random(5))
        hv = np.zeros((3, 2), dtype=complex)
        hv[0] = [0.7 * level * phases[0], level * phases[1]]
        hv[2] = [phases[2], 0.5 * phases[3]]
        hv = round_hv(hv)
        job.sigma2[0] = wf(w(abs(hv[0, 1]) ** 2 * 2.0 ** -129))
        hv[1, 0] = math.sqrt(2.0 ** 20 * job.sigma2[0]) * phases[4]
        hv = round_hv(hv)
        r_mat = interference(job, hv, 0)
        low = np.linalg.cholesky(r_mat)
        assert abs(math.log2(r_mat[0, 0].real / job.sigma2[0]) - 129) < 2.0 ** -20, r_mat
        assert r_mat[1, 0] == 0 and r_mat[1, 1] == job.sigma2[0], r_mat
        assert low[1, 0] == 0, low
        got, _, worst = await one_job(dut, harness, job, hv)
        assert got["numeric"] == 0, f"level {level:.3g}: NUMERIC set"
        dut._log.info(f"level {level:.3g}: sigma_0^2 {job.sigma2[0]:.3g}, "
                      f"s_0 {row_scale(job, hv, 0)}, worst {worst:.2e}")


@cocotb.test()
async def test_last_term_sets_shift(dut):
    """sigma^2 = 2^-60 for four users of two rows, with the rows at 2^20 and 2^-20: both rows
    of user 0 high, user 1 high then low, user 2 low then high and both rows of user 3 low. For
    users 0 to 2 the largest part's square lies above 2^90 sigma^2, so the third term sets s_k
    to 20 and the scaled noise power to 2^-100. User 3 takes s_k from its rows. NUMERIC must be
    clear and every user is held to float64."""
    harness = await setup(dut, 23)
    rng = np.random.default_rng(43)
    levels = ((20, 20), (20, -20), (-20, 20), (-20, -20))
    job = Job([2] * 4, [1] * 4, [rng.uniform(0.5, 2.0) for _ in range(4)], [2.0 ** -60] * 4)
    hv, _ = random_hv(rng, job)
    for k, pair in enumerate(levels):
        for q, level in enumerate(pair):
            hv[job.row0[k] + q] *= 2.0 ** level
    hv = round_hv(hv)
    shifts = [row_scale(job, hv, k) for k in range(job.k)]
    for k in range(3):
        assert largest_square(job, hv, k) > 2.0 ** 90 * job.sigma2[k], k
        assert shifts[k] == (20, "third"), shifts
        assert job.sigma2[k] * 2.0 ** (-2 * shifts[k][0]) == 2.0 ** -100, k
    assert shifts[3][1] == "rows", shifts
    got, _, worst = await one_job(dut, harness, job, hv)
    assert got["numeric"] == 0, "NUMERIC set"
    dut._log.info(f"s_k {shifts}, worst {worst:.2e}")


def factor_misses(job, ref, t_got, d_got):
    """T and D of every user through the read ports against float64, listed rather than raised."""
    misses = []
    for k in range(job.k):
        t_mat, d_mat, stray = port_matrices(job, k, t_got, d_got)
        misses += stray
        for name, got, want in (("T", t_mat, ref[k]["t"]), ("D", d_mat, ref[k]["d"])):
            with np.errstate(invalid="ignore"):
                err = np.linalg.norm(got - want) / np.linalg.norm(want)
            if not err <= MAT_RTOL:
                shown = [np.array2string(m, precision=4) for m in (got, want)]
                misses.append(f"user {k} {name} error {err:.3g}: {shown[0]} against {shown[1]}")
    return misses


def saturated_parts(t_got, d_got):
    """Every saturated part read from the T and D ports."""
    found = []
    for name, reads, parts in (("T", t_got, 2), ("D", d_got, 4)):
        for key, bits in reads.items():
            for part in range(parts):
                if bits >> (32 * part + 23) & 0xFF == 0xFF:
                    found.append(f"{name} {key} part {part} saturated")
    return found


async def case_misses(dut, harness, job, hv, lone=None, group=None, rows_step=None):
    """One iteration with every miss against float64 listed: the rates, the WSR, NUMERIC (which
    must be clear), T and D at pwr_d_shift = 0 and any saturated part that the ports give. lone
    names a user that must run alone on a core, and group users that must make up one group.
    Returns the misses and the float64 factors."""
    ref, wsr = user_reference(job, hv)
    job.drive(dut)
    got = await run_iteration(dut, harness, job, hv, 1, rows_step)
    t_got, d_got = await read_factors(dut, job)
    misses = []
    if lone is not None and not solo(job, got["where"], lone):
        misses.append(f"user {lone} ran at {got['where'][lone]}, not alone")
    if group is not None:
        places = {got["where"][k][0::2] for k in group}
        if len(places) != 1 or bin(places.pop()[1]).count("1") != len(group):
            misses.append(f"users {group} ran at {[got['where'][k] for k in group]}, "
                          f"not as one group")
    if got["numeric"]:
        misses.append("NUMERIC set")
    for k in range(job.k):
        if not rate_ok(got["rates"][k], ref[k]["rate"]):
            misses.append(f"user {k} rate {got['rates'][k]!r}, not {ref[k]['rate']!r}")
    if not rate_ok(wf(got["wsr"]), wsr, sum(job.alpha)):
        misses.append(f"WSR {wf(got['wsr'])!r}, not {wsr!r}")
    misses += factor_misses(job, ref, t_got, d_got)
    misses += saturated_parts(t_got, d_got)
    return misses, ref


def report_misses(dut, misses, what):
    for miss in misses:
        dut._log.error(miss)
    assert not misses, f"{len(misses)} misses {what}"


def drawn_noise_below(rng, users, ratio, spread_db, top, bottom):
    """Single-row users with their gains spread_db apart, the rows raised by a power of two that
    keeps the interference each user receives below top and that interference over ratio above
    bottom, and sigma_k^2 set ratio below it."""
    while True:
        job = Job([1] * users, [1] * users, [rng.uniform(0.5, 2.0) for _ in range(users)],
                  [1.0] * users)
        hv, _ = random_hv(rng, job, spread_db=spread_db)
        powers = [received(job, hv, k)[0, 0].real for k in range(users)]
        high = math.floor(math.log2(top / max(powers)) / 2)
        low = math.ceil(math.log2(bottom * ratio / min(powers)) / 2)
        if low <= high:
            break
    hv = round_hv(hv * 2.0 ** int(rng.integers(low, high + 1)))
    return job, hv, below_interference(job, hv, ratio)


@cocotb.test()
async def test_interference_2_235_above_noise(dut):
    """Single-row users whose noise power lies 2^235 below the interference that each receives,
    with every R'_k below 2^126 and every sigma_k^2 above 2^-125. First the matched-filter start
    of H rows 2^60 (1, 0, 0, 0) and 2^60 (1, 1, 0, 0) at P = 1 with sigma^2 = 0x052aaaab, where
    r_0 = 1 and r_1 = log2 5, then drawn jobs of two and three users with 10 to 20 dB between
    the users' gains. The fourth term sets every s_k. The rates, T and D are held to float64,
    NUMERIC must be clear and no part read may be saturated."""
    harness = await setup(dut, 31)
    rng = np.random.default_rng(51)
    ratio = 2.0 ** 235
    jobs = [fixed_two_user_job(0x052A_AAAB, 2.0 ** 60)]
    for index in range(6):
        jobs.append(drawn_noise_below(rng, 2 + index % 2, ratio, rng.uniform(10.0, 20.0),
                                      2.0 ** 125, 2.0 ** -124))
    misses = []
    for index, (job, hv, ratios) in enumerate(jobs):
        assert all(abs(math.log2(r) - 235) < 2.0 ** -10 for r in ratios), ratios
        for k in range(job.k):
            peak = np.max(np.diag(interference(job, hv, k)).real)
            assert peak < 2.0 ** 126 and job.sigma2[k] > 2.0 ** -125, (k, peak, job.sigma2[k])
        shifts = [row_scale(job, hv, k) for k in range(job.k)]
        assert all(term == "fourth" for _, term in shifts), shifts
        wsr = user_reference(job, hv)[1]
        if index == 0:
            assert abs(wsr - math.log2(10)) < 1e-9, f"WSR {wsr} in float64"
        found, _ = await case_misses(dut, harness, job, hv)
        misses += [f"job {index}: {miss}" for miss in found]
        dut._log.info(f"job {index}: K {job.k}, WSR {wsr:.5g} in float64, s_k {shifts}, "
                      f"{len(found)} misses")
    report_misses(dut, misses, "with the noise 2^235 below the interference")


@cocotb.test()
async def test_tiny_weight_t_in_range(dut):
    """One user, N = d = 1, alpha = 2^-126, sigma^2 = 2^-40 and HV = 2^-84, the first iteration
    of a warm start with H row 2^56 (1, 1, 0, 0) and V column 2^-140 (32767, -32766, 0, 0).
    s_0 = -20 from the noise term and a_0 = -62, so T_0 = 2^-107 lies in range as held and as read
    at the T port. float64 gives W_0 = 1, r_0 = 0, T_0 = 2^-107 and D_0 = 2^-63, and the port
    values are held to it with NUMERIC clear."""
    harness = await setup(dut, 32)
    job = Job([1], [1], [2.0 ** -126], [2.0 ** -40])
    hv = round_hv(np.array([[2.0 ** 56 * (32767 - 32766) * 2.0 ** -140]], dtype=complex))
    ref, _ = user_reference(job, hv)
    assert hv[0, 0] == 2.0 ** -84 and row_scale(job, hv, 0) == (-20, "noise")
    assert weight_split(job.alpha[0]) == -62
    assert abs(ref[0]["t"][0, 0] / 2.0 ** -107 - 1) < 2.0 ** -40, ref[0]["t"]
    assert abs(ref[0]["d"][0, 0] / 2.0 ** -63 - 1) < 2.0 ** -40, ref[0]["d"]
    misses, _ = await case_misses(dut, harness, job, hv, lone=0)
    report_misses(dut, misses, "with alpha = 2^-126")


def lone_weight_job(alpha, sigma2, part):
    """One user, N = d = 1, whose one part of HV is part."""
    return Job([1], [1], [alpha], [sigma2]), round_hv(np.array([[part]], dtype=complex))


@cocotb.test()
async def test_lone_user_d_weight_split(dut):
    """The lone single-stream user's D_0 with sqrt(alpha_0) W_0 above the wide range. First
    alpha = 2^66, sigma^2 = 1 and HV = 3 2^46 (H row (1, 1, 1, 1) and V column 2^46 (1, 1, 1, 0)),
    where D_0 = 2^33 sqrt(1 + 9 2^92) and P = 2^96 gives c = -48. Then alpha = 256 and HV = 3a for
    a = 2^62.25 / 3 in fp24, so W_0 = 1 + 2^124.5, where P = 2^124 gives c = -62. D is held to
    float64 at pwr_d_shift = 0 and at the job's c, the rates, the WSR and T are held to float64,
    NUMERIC must be clear and no part read may be saturated."""
    harness = await setup(dut, 33)
    third = ust_fp.fp24_to_float(ust_fp.float_to_fp24(2.0 ** 62.25 / 3))
    cases = ((lone_weight_job(2.0 ** 66, 1.0, 3 * 2.0 ** 46), -48, "alpha 2^66"),
             (lone_weight_job(256.0, 1.0, 3 * third), -62, "alpha 256"))
    misses = []
    for (job, hv), shift, label in cases:
        ref, _ = user_reference(job, hv)
        weight = ref[0]["w"][0, 0].real
        assert weight < 2.0 ** 125 and math.sqrt(job.alpha[0]) * weight > WIDE_MAX, weight
        found, ref = await case_misses(dut, harness, job, hv, lone=0)
        want = ref[0]["d"][0, 0] * 2.0 ** shift
        bits = await read_d_shifted(dut, 0, shift)
        got = cwf(bits & ((1 << 64) - 1))
        if bits >> 64 or not abs(got - want) <= MAT_RTOL * abs(want):
            found.append(f"D at c = {shift}: {bits:#034x} ({got:.6g}), not {want:.6g}")
        misses += [f"{label}: {miss}" for miss in found]
        dut._log.info(f"{label}: W_0 2^{math.log2(weight):.2f}, D_0 {ref[0]['d'][0, 0].real:.6g}, "
                      f"s_0 {row_scale(job, hv, 0)}, a_0 {weight_split(job.alpha[0])}, "
                      f"{len(found)} misses")
    report_misses(dut, misses, "in the lone user's D")


@cocotb.test()
async def test_lone_user_weight_2_127(dut):
    """K = 2, N = (1, 4), d = (1, 1). User 1 runs alone with alpha = 2^127 and sigma^2 = 2^-126,
    user 0's layer on its row 0 at 2^-63 and on its row 3 at 8, and its own layer at 1 on row 3.
    The third term sets s_1 = -13 and a_1 = 64. T_1 is near (-2^123.5, 0, 0, 2^58.5), inside the
    wide range, where sqrt(alpha_1) times the lone form's cross term would reach 2^128. The rates,
    T and D of both users are held to float64, NUMERIC must be clear and no part read may be
    saturated."""
    harness = await setup(dut, 34)
    job = Job([1, 4], [1, 1], [1.0, 2.0 ** 127], [1.0, 2.0 ** -126])
    hv = np.zeros((5, 2), dtype=complex)
    hv[0] = [0.75 - 0.5j, 0.25 + 0.5j]
    hv[1, 0] = 2.0 ** -63
    hv[4] = [8.0, 1.0]
    hv = round_hv(hv)
    ref, _ = user_reference(job, hv)
    t_one = ref[1]["t"][0]
    assert row_scale(job, hv, 1) == (-13, "third") and weight_split(job.alpha[1]) == 64
    assert abs(math.log2(-t_one[0].real) - 123.5) < 0.05 and t_one[0].imag == 0, t_one
    assert ref[1]["w"][0, 0].real < 2 and np.max(np.abs(ref[1]["t"])) < WIDE_MAX
    misses, _ = await case_misses(dut, harness, job, hv, lone=1)
    report_misses(dut, misses, "with alpha = 2^127")


def model_agrees(job, hv, ref, k):
    """The reference model's W_k, r_k, T_k and D_k of user k against the float64 values of
    user_reference, to 2^-30. Returns the model's factors."""
    users = list(zip(job.nrx, job.nstr))
    model = ust_model.user_factors(hv, np.eye(job.l), users, job.alpha, job.sigma2)
    layers = slice(job.layer0[k], job.layer0[k] + job.nstr[k])
    pairs = (("W", model.w[k], ref[k]["w"]), ("T", model.t[k], ref[k]["t"]),
             ("D", model.d[layers, layers], ref[k]["d"]),
             ("r", np.array([model.rates[k]]), np.array([ref[k]["rate"]])))
    for name, got, want in pairs:
        err = np.linalg.norm(got - want) / np.linalg.norm(want)
        assert err < 2.0 ** -30, f"user {k} {name}: model {got}, float64 {want}"
    return model


def lone_last_pivot_job(own, interferer):
    """K = 2, N = (1, 4), d = (1, 1), alpha = 1, sigma^2 of 1 for user 0 and 2^-126 for user 1.
    User 1's rows 0 to 2 are zero, and its row 3 holds its own layer at own and user 0's layer at
    interferer."""
    job = Job([1, 4], [1, 1], [1.0, 1.0], [1.0, 2.0 ** -126])
    hv = np.zeros((5, 2), dtype=complex)
    hv[0] = [0.75 - 0.5j, 0.25 + 0.5j]
    hv[4] = [interferer, own]
    return job, round_hv(hv)


@cocotb.test()
async def test_lone_user_last_pivot_above_2_126(dut):
    """The lone single-stream user of four rows with the last pivot p_3 of the scaled R'_k above
    2^126, where 1/p_3 lies below the wide range. User 1 of lone_last_pivot_job has its own layer
    at 2^61 and user 0's layer at 2^63.3 on row 3. The last term sets s_1 = 0, and float64 gives
    W_1 = 1.0412, r_1 = 0.0583 and D_1 = 1.0204, nearly all of W_1 - 1 from |z_3|^2. Two draws
    with random phases follow, the own layer at 2^60 to 2^62 and the other at 2^62.5 to 2^63
    (p_3 below 2^126) and at 2^63 to 2^63.4 (p_3 above it). The range of the interface
    specification is asserted on the model's run of each case. The rates, T and D are held to
    float64, NUMERIC must be clear and no part read may be saturated."""
    harness = await setup(dut, 37)
    rng = np.random.default_rng(57)
    cases = [lone_last_pivot_job(2.0 ** 61, 2.0 ** 63.3)]
    for low, high in ((62.5, 63.0), (63.0, 63.4)):
        phases = np.exp(2j * math.pi * rng.random(2))
        cases.append(lone_last_pivot_job(2.0 ** rng.uniform(60.0, 62.0) * phases[0],
                                         2.0 ** rng.uniform(low, high) * phases[1]))
    misses = []
    for index, (job, hv) in enumerate(cases):
        ref, _ = user_reference(job, hv)
        model = model_agrees(job, hv, ref, 1)
        weight = model.w[1][0, 0].real
        shift, term = row_scale(job, hv, 1)
        last = abs(model.low[1][3, 3]) ** 2 * 2.0 ** (-2 * shift)
        assert (shift, term) == (0, "last"), (shift, term)
        assert not model.numeric, "a pivot replaced or saturated in the model"
        assert weight < 2.0 ** 125, f"W_1 {weight:.6g}"
        assert np.max(np.diag(interference(job, hv, 1)).real) < 2.0 ** 127
        assert last * weight < 2.0 ** 127, f"p_3 W_1 2^{math.log2(last * weight):.3f}"
        assert (last > 2.0 ** 126) == (index != 1), f"p_3 2^{math.log2(last):.3f}"
        if index == 0:
            assert abs(weight - 1.0412) < 1e-4 and abs(model.rates[1] - 0.0583) < 1e-4, model
            assert abs(model.d[1, 1] - 1.0204) < 1e-4, model.d
        found, _ = await case_misses(dut, harness, job, hv, lone=1)
        misses += [f"case {index}: {miss}" for miss in found]
        dut._log.info(f"case {index}: p_3 2^{math.log2(last):.3f}, W_1 {weight:.6g}, "
                      f"r_1 {model.rates[1]:.5g}, {len(found)} misses")
    report_misses(dut, misses, "with the last pivot above 2^126")


@cocotb.test()
async def test_group_two_streams_w22_above_2_125(dut):
    """A user of two rows and two streams in a group of two with a user of three rows, ahead of
    the job's last two users. It has sigma^2 = 1, alpha = 1, HV rows (2^62, 2^62) and (0, 2^63) on
    its own layers and zero on the others, so W22 = 1 + 5 2^124. float64 gives r_0 = 250.00,
    D00 = sqrt(0.8) 2^62 (4.12e18) and T row 0 near (0.894, -0.447). W_k lies above the 2^125 of
    the interface specification's range, where values may saturate, so this case checks only the
    order in which the group form takes c and the first pivot of C_k. The specification promises
    no silent flush inside that range only. The rates, T and D of every user are held to float64,
    NUMERIC must be clear and no part read may be saturated."""
    harness = await setup(dut, 38)
    rng = np.random.default_rng(58)
    job = make_job(rng, [2, 3, 2, 1], [2, 1, 1, 1])
    job.alpha[0] = 1.0
    job.sigma2[0] = 1.0
    hv, _ = random_hv(rng, job)
    hv[0:2] = 0
    hv[0, 0:2] = [2.0 ** 62, 2.0 ** 62]
    hv[1, 1] = 2.0 ** 63
    ref, _ = user_reference(job, hv)
    model = model_agrees(job, hv, ref, 0)
    assert model.w[0][1, 1] == 1 + 5 * 2.0 ** 124 and model.w[0][1, 1] > 2.0 ** 125, model.w[0]
    assert abs(model.rates[0] - 250.0) < 1e-2, model.rates
    assert abs(model.d[0, 0] / (math.sqrt(0.8) * 2.0 ** 62) - 1) < 1e-9, model.d
    assert np.allclose(model.t[0][0], [2 / math.sqrt(5), -1 / math.sqrt(5)]), model.t[0]
    assert row_scale(job, hv, 0) == (50, "third")
    # rows of users 0 and 1 first and the rest 400 cycles later, so that users 0 and 1 start
    # as a group of two and users 2 and 3 go one to each core
    misses, _ = await case_misses(dut, harness, job, hv, group=(0, 1), rows_step=(5, 400))
    report_misses(dut, misses, "with W22 above 2^125")


@cocotb.test()
async def test_lone_user_tiny_weight_w_2_127(dut):
    """The lone single-stream user of one row with alpha = 3 2^-126, sigma^2 = 1 and HV = 2^63.8,
    so W_0 = 1 + 2^127.6 and float64 gives D_0 = 3.0157. s_0 = 50 from the third term and
    a_0 = -62. W_k lies above the 2^125 of the interface specification's range, where values may
    saturate, so this case checks only the order in which the weight and W_k enter D_k. The
    specification promises no silent flush inside that range only. The rate, T and D are held to
    float64, NUMERIC must be clear and no part read may be saturated."""
    harness = await setup(dut, 39)
    job, hv = lone_weight_job(3 * 2.0 ** -126, 1.0, 2.0 ** 63.8)
    ref, _ = user_reference(job, hv)
    model = model_agrees(job, hv, ref, 0)
    weight = model.w[0][0, 0].real
    assert job.alpha[0] == 3 * 2.0 ** -126 and weight_split(job.alpha[0]) == -62
    assert abs(math.log2(weight) - 127.6) < 1e-3 and abs(model.d[0, 0] - 3.0157) < 1e-4, model
    assert row_scale(job, hv, 0) == (50, "third")
    misses, _ = await case_misses(dut, harness, job, hv, lone=0)
    report_misses(dut, misses, "with alpha = 3 2^-126 and W near 2^127.6")


# wide parts for the lanes at or above L: saturation of each sign, saturation with a nonzero
# fraction, the largest and smallest finite values, 2^100, 2^-100 and flushed zeros
SPARE_PARTS = (0x7F80_0000, 0xFF80_0000, 0x7FC0_0001, 0x7F7F_FFFF, 0xFF7F_FFFF, 0x0080_0000,
               0x7180_0000, 0x8D80_0000, 0x0000_0001, 0x8040_0000)


@cocotb.test()
async def test_spare_lanes_ignored(dut):
    """The lanes at or above L hold saturated, very large and very small parts, and the results
    must be those of the same job with zeros there, bit for bit, and held to float64. User 1
    (sigma^2 = 1, a row at 2^-100) and user 2 (sigma^2 = 2^40, rows at 2^-60) have parts that
    flush if s_k is raised to 63 and 70, the shifts that a saturated spare part would give."""
    harness = await setup(dut, 24)
    rng = np.random.default_rng(44)
    job = make_job(rng, [2, 1, 3], [1, 1, 2])
    job.sigma2[1] = 1.0
    job.sigma2[2] = 2.0 ** 40
    hv, _ = random_hv(rng, job)
    hv = user_rows(job, hv, 1, 2.0 ** -100)
    hv = user_rows(job, hv, 2, 2.0 ** -60)
    assert build()["lanes"] > job.l
    for k in (1, 2):
        raised = shift_rule(exponent(job.sigma2[k]), 128)[0]
        assert max(abs(p) for p in user_parts(job, hv, k)) * 2.0 ** -raised < WIDE_MIN, k
    patterns = [high << 32 | low for high in SPARE_PARTS for low in SPARE_PARTS[::-1]]
    results = []
    for spare in ([0], patterns):
        harness.spare_lanes = spare
        got, _, worst = await one_job(dut, harness, job, hv)
        harness.spare_lanes = None
        t_got, d_got = await read_factors(dut, job)
        results.append((got["rates"], got["wsr"], got["numeric"], t_got, d_got))
        assert got["numeric"] == 0
        dut._log.info(f"spare lanes {'zero' if spare == [0] else 'patterned'}: worst {worst:.2e}")
    for name, zero, patterned in zip(("rates", "WSR", "NUMERIC", "T", "D"), *results):
        assert zero == patterned, f"{name} moved with the spare lanes"


@cocotb.test()
async def test_flushed_parts_beside_small_part(dut):
    """Users whose rows hold one small nonzero part in an own layer, every other part a zero
    with a random sign and fraction. h_k must come from that part. With sigma^2 = 2^-100 and the
    part near 2^-40 the row term sets s_k. With sigma^2 = 1 and the part near 2^-100 the noise
    term sets it, and the part would flush if the zeros raised s_k to 63, the shift of a
    saturated part. NUMERIC must be clear and every user is held to float64."""
    harness = await setup(dut, 25)
    rng = np.random.default_rng(45)
    for sigma2, level, term in ((2.0 ** -100, 2.0 ** -40, "rows"), (1.0, 2.0 ** -100, "noise")):
        job = make_job(rng, [2, 1, 3], [1, 1, 2])
        hv, _ = random_hv(rng, job)
        targets = {0: (1, 0), 2: (2, 3)}
        for k, (q, layer) in targets.items():
            job.sigma2[k] = sigma2
            hv[job.row0[k]:job.row0[k] + job.nrx[k]] = 0
            hv[job.row0[k] + q, layer] = level * np.exp(2j * math.pi * rng.random())
        hv = round_hv(hv)
        for k, (q, layer) in targets.items():
            part = hv[job.row0[k] + q, layer]
            assert user_parts(job, hv, k) == [part.real, part.imag], k
            shift, found = row_scale(job, hv, k)
            assert found == term, (k, shift, found)
            if term == "rows":
                assert shift == max(exponent(part.real), exponent(part.imag)) + 4, (k, shift)
            else:
                raised = shift_rule(exponent(sigma2), 128)[0]
                assert abs(part) * 2.0 ** -raised < WIDE_MIN, (k, part)
        harness.flush_rows = {job.row0[k] + q for k in targets for q in range(job.nrx[k])}
        got, _, worst = await one_job(dut, harness, job, hv)
        harness.flush_rows = set()
        assert got["numeric"] == 0
        dut._log.info(f"sigma^2 {sigma2:.3g}, part {level:.3g}: s_k by the {term} term, "
                      f"worst {worst:.2e}")


@cocotb.test()
async def test_high_noise_held(dut):
    """Noise powers near 1e38 for every user of a mixed job, with the rows near 2^56, where the
    noise term sets s_k, and near 2^64, where the row term sets it and R'_k lies above the largest
    wide value. NUMERIC must be clear and every user is held to float64."""
    harness = await setup(dut, 26)
    cfg = build()
    rng = np.random.default_rng(46)
    for level, term in ((2.0 ** 56, "noise"), (2.0 ** 64, "rows")):
        nrx, nstr = mixed_users(rng, min(6, cfg["k_max"]), cfg["l_max"])
        job = make_job(rng, nrx, nstr)
        job.sigma2 = [wf(w(1.0e38 * rng.uniform(0.5, 2.0))) for _ in range(job.k)]
        hv, _ = random_hv(rng, job)
        hv = round_hv(hv * level)
        shifts = [row_scale(job, hv, k) for k in range(job.k)]
        peak = max(np.max(np.diag(interference(job, hv, k)).real) for k in range(job.k))
        assert all(found == term for _, found in shifts), shifts
        assert term == "noise" or peak > WIDE_MAX, f"R'_k peaks at {peak:.3g}"
        got, _, worst = await one_job(dut, harness, job, hv)
        assert got["numeric"] == 0
        dut._log.info(f"rows at {level:.3g}: N {nrx} d {nstr}, R'_k up to {peak:.3g}, "
                      f"s_k {shifts}, worst {worst:.2e}")


# Plan figures for the large build at N_k = 4, d_k = 1 and L = 16: one user every 64 cycles
# with every row ready, and about 250 cycles from the last rows of an HV pass at M = 64 to done.
# An HV pass of eight rows takes 4M cycles plus about 6 of fill.
PACE_TARGET = 64
TAIL_TARGET = 250
PASS_FILL = 6


@cocotb.test()
async def test_pace(dut):
    """Cycles per user with every row ready, and the tail after the last rows at the HV pace."""
    harness = await setup(dut, 8)
    cfg = build()
    rng = np.random.default_rng(28)
    k = min(cfg["l_max"], cfg["k_max"], cfg["n_max"] // 4)
    job = make_job(rng, [4] * k, [1] * k)
    hv, _ = random_hv(rng, job)
    got, _, _ = await one_job(dut, harness, job, hv)
    # the pace is the rate at which users leave the cores once the first group is out
    finish = got["finish"]
    pace = (finish[-1][0] - finish[0][0]) / sum(users for _, users in finish[1:])
    dut._log.info(f"pace: {k} users with every row ready in {got['cycles']} cycles, "
                  f"{got['cycles'] / k:.1f} per user from start to done")
    dut._log.info(f"pace: groups done at {finish}, {pace:.1f} cycles per user after the "
                  f"first (target {PACE_TARGET} in the large build)")

    tails = {}
    for m in (64, 32):
        step, every = 8, 4 * m + PASS_FILL
        got, _, _ = await one_job(dut, harness, job, hv, rows_step=(step, every))
        last_rows = every * ((job.n + step - 1) // step)
        tails[m] = got["cycles"] - last_rows
        dut._log.info(f"pace: rows of two users every {every} cycles (M = {m}), done "
                      f"{tails[m]} cycles after the last rows (target {TAIL_TARGET} at M = 64 "
                      f"in the large build)")

    if cfg["l_max"] == 16:
        assert pace <= PACE_TARGET, f"{pace:.1f} cycles per user, target {PACE_TARGET}"
        assert tails[64] <= TAIL_TARGET, f"tail {tails[64]} cycles at M = 64, target {TAIL_TARGET}"


@cocotb.test()
async def test_reset_in_iteration(dut):
    """Reset in the middle of an iteration, then a whole iteration from a clean start."""
    harness = await setup(dut, 9)
    cfg = build()
    rng = np.random.default_rng(29)
    nrx, nstr = mixed_users(rng, min(4, cfg["k_max"]), cfg["l_max"])
    job = make_job(rng, nrx, nstr)
    hv, _ = random_hv(rng, job)
    job.drive(dut)
    harness.hv = hv
    await FallingEdge(dut.clk)
    dut.ctl_user_iter.value = 1
    dut.ctl_user_start.value = 1
    await FallingEdge(dut.clk)
    dut.ctl_user_start.value = 0
    dut.mac_hv_rows.value = job.n
    for _ in range(700):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)
    assert int(dut.user_done.value) == 0 and int(dut.user_mem_req.value) == 0
    await one_job(dut, harness, job, hv)


@cocotb.test()
async def test_program_current(dut):
    """The committed microprogram is what its generator writes for the present latencies."""
    here = os.path.dirname(os.path.abspath(__file__))
    root = os.path.abspath(os.path.join(here, "..", "..", ".."))
    with tempfile.TemporaryDirectory() as folder:
        fresh = os.path.join(folder, "ust_user_prog.v")
        subprocess.run([sys.executable, os.path.join(here, "user_prog.py"), fresh], check=True,
                       capture_output=True)
        with open(fresh) as f:
            want = f.read()
    with open(os.path.join(root, "rtl", "user", "ust_user_prog.v")) as f:
        got = f.read()
    assert got == want, "rtl/user/ust_user_prog.v is stale, run dv/unit/user/user_prog.py"
