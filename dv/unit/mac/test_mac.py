import os
import random
from collections import deque

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

import mac_model as mm
import ust_fp

CLOCK_NS = 2.5
RD_LAT = 2
WATCHDOG = 40000
UTIL_TARGET = 0.75
PV_RTOL = 1e-5

MOP_HV, MOP_G, MOP_GRAM, MOP_VX, MOP_MF, MOP_SCALE, MOP_RESCALE = range(7)
OP_NAME = {0: "HV", 1: "G", 2: "GRAM", 3: "VX", 4: "MF", 5: "SCALE", 6: "RESCALE"}
RGN_H, RGN_V, RGN_G, RGN_GRAM, RGN_HVS = range(5)
FP24_REGIONS = (RGN_H, RGN_V, RGN_G)

BUILDS = {
    32: dict(m_max=64, l_max=16, k_max=16, n_max=64),
    8: dict(m_max=32, l_max=8, k_max=8, n_max=32),
}


def rand_value(rng, spread=4):
    mag = 2.0 ** rng.uniform(-spread, spread)
    return complex(rng.gauss(0, 1), rng.gauss(0, 1)) * mag


def fp24_pattern(z):
    return ust_fp.cwiden(ust_fp.complex_to_cfp24(z))


def wide_pattern(z):
    return ust_fp.complex_to_cwide(z)


class Job:
    """Users stacked in order: rows of H and layers of V."""

    def __init__(self, m, users):
        self.m = m
        self.users = []
        row0 = layer0 = 0
        for nrx, nstr in users:
            self.users.append((nrx, nstr, row0, layer0))
            row0 += nrx
            layer0 += nstr
        self.n = row0
        self.l = layer0

    def layer_user(self):
        out = []
        for k, (nrx, nstr, row0, layer0) in enumerate(self.users):
            out += [k] * nstr
        return out

    def __str__(self):
        return f"M={self.m} N={self.n} L={self.l} users={[(u[0], u[1]) for u in self.users]}"


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.lanes = len(dut.mem_mac_mema_rdata) // 64
        b = BUILDS[self.lanes]
        self.m_max, self.l_max, self.k_max, self.n_max = b["m_max"], b["l_max"], b["k_max"], b["n_max"]
        self.shape = {
            RGN_H: (self.n_max, self.m_max),
            RGN_V: (self.m_max, self.l_max),
            RGN_G: (self.l_max, self.m_max),
            RGN_GRAM: (self.l_max, self.l_max),
            RGN_HVS: (self.n_max, self.l_max),
        }
        self.mem = {}
        for rgn, bufs in ((RGN_H, 2), (RGN_V, 2), (RGN_G, 1), (RGN_GRAM, 1), (RGN_HVS, 1)):
            for buf in range(bufs):
                self.mem[(rgn, buf)] = self.filler(self.shape[rgn], rgn in FP24_REGIONS)
        self.t = self.filler((self.l_max, 4), False)
        self.x = self.filler((self.l_max, self.l_max), False)
        self.cycle = 0
        self.reads = deque([(0, 0, 0, 0)] * RD_LAT)
        self.errors = []
        self.done = False
        self.op = None
        self.write_majors = []
        self.reset_stats()

    def filler(self, shape, fp24):
        conv = fp24_pattern if fp24 else wide_pattern
        arr = np.zeros(shape, dtype=np.uint64)
        for idx in np.ndindex(*shape):
            arr[idx] = conv(rand_value(self.rng, 2))
        return arr

    def reset_stats(self):
        self.first_read = None
        self.last_write = None
        self.writes = []
        self.hv_rows_seen = 0
        self.hv_armed = False
        self.done = False

    # clock, reset and the job context

    async def start(self, job):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        dut.rst_n.value = 0
        dut.ctl_mac_start.value = 0
        dut.ctl_mac_op.value = 0
        dut.ctl_mac_hbuf.value = 0
        dut.ctl_mac_vbuf.value = 0
        dut.ctl_mac_scale.value = 0
        dut.mem_mac_mema_rdata.value = 0
        dut.mem_mac_mems_rdata.value = 0
        dut.user_t_data.value = 0
        dut.chol_x_data.value = 0
        self.set_job(job)
        for _ in range(4):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)
        cocotb.start_soon(self.monitor())

    def set_job(self, job):
        dut = self.dut
        self.job = job
        nrx = row0 = layer0 = 0
        for k, (n_k, d_k, r0, l0) in enumerate(job.users):
            nrx |= n_k << (3 * k)
            row0 |= r0 << (7 * k)
            layer0 |= l0 << (7 * k)
        layer_user = 0
        for l, k in enumerate(job.layer_user()):
            layer_user |= k << (4 * l)
        dut.ctl_job_m.value = job.m
        dut.ctl_job_n.value = job.n
        dut.ctl_job_l.value = job.l
        dut.ctl_user_nrx.value = nrx
        dut.ctl_user_row0.value = row0
        dut.ctl_user_layer0.value = layer0
        dut.ctl_layer_user.value = layer_user

    # memory and scalar ports

    def read_slice(self, rgn, buf, col, major, minor):
        arr = self.mem.get((rgn, buf if rgn in (RGN_H, RGN_V) else 0))
        if arr is None:
            self.errors.append(f"cycle {self.cycle}: read of region {rgn}")
            return 0
        rows, cols = arr.shape
        word = 0
        for j in range(self.lanes):
            r, c = (minor + j, major) if col else (major, minor + j)
            if r < rows and c < cols:
                v = int(arr[r, c])
            else:
                v = self.rng.getrandbits(64) & 0x7EFF_FFFF_7EFF_FFFF
            word |= v << (64 * j)
        return word

    def lane_words(self, handle, mask):
        value = handle.value
        try:
            whole = value.to_unsigned()
            return [(whole >> (64 * j)) & ((1 << 64) - 1) for j in range(self.lanes)]
        except ValueError:
            text = str(value)
            out = []
            for j in range(self.lanes):
                bits = text[len(text) - 64 * (j + 1):len(text) - 64 * j]
                if (mask >> j) & 1 and any(ch not in "01" for ch in bits):
                    self.errors.append(f"cycle {self.cycle}: unknown write data on lane {j}")
                out.append(int(bits.replace("x", "0").replace("z", "0").replace("X", "0")
                               .replace("Z", "0"), 2))
            return out

    def write(self):
        dut = self.dut
        rgn = int(dut.mac_memw_region.value)
        buf = int(dut.mac_memw_buf.value)
        col = int(dut.mac_memw_col.value)
        major = int(dut.mac_memw_major.value)
        minor = int(dut.mac_memw_minor.value)
        mask = int(dut.mac_memw_mask.value)
        if not int(dut.mac_memw_we.value):
            self.errors.append(f"cycle {self.cycle}: write request without we")
        key = (rgn, buf if rgn in (RGN_H, RGN_V) else 0)
        arr = self.mem.get(key)
        if arr is None:
            self.errors.append(f"cycle {self.cycle}: write to region {rgn}")
            return
        words = self.lane_words(dut.mac_memw_wdata, mask)
        rows, cols = arr.shape
        for j in range(self.lanes):
            if not (mask >> j) & 1:
                continue
            r, c = (minor + j, major) if col else (major, minor + j)
            if r >= rows or c >= cols:
                self.errors.append(f"cycle {self.cycle}: write past region {rgn} at ({r}, {c})")
                continue
            v = words[j]
            arr[r, c] = mm.narrow_wide(v) if rgn in FP24_REGIONS else v
            self.writes.append((key, r, c))
        self.last_write = self.cycle
        self.write_majors.append((rgn, col, major, mask))

    async def monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            a = s = t = x = 0
            if int(dut.mac_mema_req.value):
                a = self.read_slice(int(dut.mac_mema_region.value), int(dut.mac_mema_buf.value),
                                    int(dut.mac_mema_col.value), int(dut.mac_mema_major.value),
                                    int(dut.mac_mema_minor.value))
                self.first_read = self.first_read or self.cycle
            if int(dut.mac_mems_req.value):
                s = self.read_slice(int(dut.mac_mems_region.value), int(dut.mac_mems_buf.value),
                                    int(dut.mac_mems_col.value), int(dut.mac_mems_major.value),
                                    int(dut.mac_mems_minor.value))
                self.first_read = self.first_read or self.cycle
            if int(dut.mac_t_req.value):
                layer, q = int(dut.mac_t_layer.value), int(dut.mac_t_col.value)
                t = int(self.t[layer, q]) if layer < self.l_max else 0
            if int(dut.mac_x_req.value):
                row, colx = int(dut.mac_x_row.value), int(dut.mac_x_col.value)
                x = int(self.x[row, colx])
            self.reads.append((a, s, t, x))
            a, s, t, x = self.reads.popleft()
            dut.mem_mac_mema_rdata.value = a
            dut.mem_mac_mems_rdata.value = s
            dut.user_t_data.value = t
            dut.chol_x_data.value = x
            # a write is seen only by reads of later cycles
            if int(dut.mac_memw_req.value):
                self.write()
            rows = int(dut.mac_hv_rows.value)
            # the count of the op before holds until the start is taken
            if self.op == MOP_HV and not self.hv_armed:
                self.hv_armed = rows == 0
            elif self.op == MOP_HV and rows != self.hv_rows_seen:
                self.check_hv_rows(rows)
            if int(dut.mac_done.value):
                self.done = True
                self.done_cycle = self.cycle

    def check_hv_rows(self, rows):
        if rows != self.hv_rows_seen + 1:
            self.errors.append(f"cycle {self.cycle}: mac_hv_rows jumped to {rows}")
        written = {(r, c) for key, r, c in self.writes if key == (RGN_HVS, 0)}
        row = rows - 1
        if any((row, c) not in written for c in range(self.job.l)):
            self.errors.append(f"cycle {self.cycle}: mac_hv_rows = {rows} before row {row} was written")
        self.hv_rows_seen = rows

    # one op

    async def run(self, op, hbuf=0, vbuf=0, scale=0):
        dut = self.dut
        self.reset_stats()
        self.write_majors = []
        self.op = op
        dut.ctl_mac_op.value = op
        dut.ctl_mac_hbuf.value = hbuf
        dut.ctl_mac_vbuf.value = vbuf
        dut.ctl_mac_scale.value = scale
        dut.ctl_mac_start.value = 1
        await FallingEdge(dut.clk)
        start = self.cycle
        dut.ctl_mac_start.value = 0
        for _ in range(WATCHDOG):
            await FallingEdge(dut.clk)
            if self.done:
                break
        else:
            raise AssertionError(f"{OP_NAME[op]} did not finish within {WATCHDOG} cycles")
        self.op_cycles = self.done_cycle - start
        self.pv = int(dut.mac_pv.value)
        return self.op_cycles


# expected results and checks

def snapshot(tb):
    return {k: v.copy() for k, v in tb.mem.items()}


def compare(tb, before, region_key, rows, cols, expected, what):
    """expected covers [rows, cols] of region_key; every other element must be unchanged."""
    want = {k: v.copy() for k, v in before.items()}
    want[region_key][np.ix_(rows, cols)] = expected
    bad = []
    for key in want:
        diff = np.argwhere(want[key] != tb.mem[key])
        for r, c in diff[:8]:
            bad.append(f"{what}: region {key} ({r}, {c}) got {int(tb.mem[key][r, c]):#018x}"
                       f" want {int(want[key][r, c]):#018x}")
    written = len(tb.writes)
    expect_writes = len(rows) * len(cols)
    if written != expect_writes:
        bad.append(f"{what}: {written} elements written, {expect_writes} expected")
    return bad


def check_power(tb, v_written, what):
    ref = mm.power(v_written)
    got = ust_fp.xwide_to_float(tb.pv)
    if np.isinf(ref) or np.isinf(got):
        ok = np.isinf(ref) and np.isinf(got) and ref > 0 and got > 0
        return [] if ok else [f"{what}: mac_pv {got} against {ref}"]
    err = abs(got - ref) / ref if ref else abs(got)
    tb.dut._log.info(f"{what}: mac_pv {got:.9g} reference {ref:.9g} relative error {err:.2e}")
    return [] if err <= PV_RTOL else [f"{what}: mac_pv {got} against {ref} (rel {err:.2e})"]


def sample_indices(rng, shape, count):
    all_idx = list(np.ndindex(*shape))
    return rng.sample(all_idx, min(count, len(all_idx)))


def fill_job_data(tb, job, hbuf=0, vbuf=0, spread=4):
    rng = tb.rng
    h = tb.mem[(RGN_H, hbuf)]
    for r in range(job.n):
        for c in range(job.m):
            h[r, c] = fp24_pattern(rand_value(rng, spread))
    v = tb.mem[(RGN_V, vbuf)]
    for r in range(job.m):
        for c in range(job.l):
            v[r, c] = fp24_pattern(rand_value(rng, spread))
    g = tb.mem[(RGN_G, 0)]
    for r in range(job.l):
        for c in range(job.m):
            g[r, c] = fp24_pattern(rand_value(rng, spread))
    for l in range(job.l):
        for q in range(4):
            tb.t[l, q] = wide_pattern(rand_value(rng, spread))
        for j in range(job.l):
            tb.x[l, j] = wide_pattern(rand_value(rng, spread))


async def do_op(tb, op, job, hbuf=0, vbuf=0, scale=0, samples=6, label=""):
    """Run one op, compare every element with the model, return a list of failures."""
    tb.set_job(job)
    before = snapshot(tb)
    rng = tb.rng
    m, n, l = job.m, job.n, job.l
    h = before[(RGN_H, hbuf)][:n, :m]
    v = before[(RGN_V, vbuf)][:m, :l]
    g = before[(RGN_G, 0)][:l, :m]
    t = tb.t[:l, :]
    x = tb.x[:l, :l]
    pv_before = int(tb.dut.mac_pv.value)
    await tb.run(op, hbuf, vbuf, scale)
    what = f"{label}{OP_NAME[op]} {job}"
    fails = list(tb.errors)
    tb.errors.clear()

    if op == MOP_HV:
        exp = mm.hv(h, v)
        fails += mm_sample(rng, exp, lambda i: [(h[i[0], k], v[k, i[1]], False) for k in range(m)], samples, what)
        fails += compare(tb, before, (RGN_HVS, 0), range(n), range(l), exp, what)
        if tb.hv_rows_seen != n or int(tb.dut.mac_hv_rows.value) != n:
            fails.append(f"{what}: mac_hv_rows ended at {int(tb.dut.mac_hv_rows.value)}, want {n}")
        majors = [w[2] for w in tb.write_majors]
        if majors != sorted(majors):
            fails.append(f"{what}: HV rows written out of order")
    elif op == MOP_GRAM:
        exp = mm.gram(g)
        fails += mm_sample(rng, exp, lambda i: [(g[i[0], k], g[i[1], k], True) for k in range(m)], samples, what)
        fails += compare(tb, before, (RGN_GRAM, 0), range(l), range(l), exp, what)
    elif op == MOP_G:
        exp = mm.g_op(t, h, job.users, m)
        layer_of = {}
        for nrx, nstr, row0, layer0 in job.users:
            for q in range(nstr):
                layer_of[layer0 + q] = (nrx, row0)
        fails += mm_sample(rng, exp, lambda i: [(t[i[0], p], h[layer_of[i[0]][1] + p, i[1]], False)
                                                for p in range(layer_of[i[0]][0])], samples, what)
        fails += compare(tb, before, (RGN_G, 0), range(l), range(m), mm.narrow_all(exp), what)
    elif op in (MOP_VX, MOP_MF, MOP_SCALE, MOP_RESCALE):
        if op == MOP_VX:
            exp = mm.vx(g, x)
            fails += mm_sample(rng, exp, lambda i: [(x[j, i[1]], g[j, i[0]], True) for j in range(l)],
                               samples, what)
        elif op == MOP_MF:
            exp = mm.mf(h, job.users, m)
        else:
            exp = mm.scale(v, scale)
            fails += mm_sample(rng, exp, lambda i: [(ust_fp.cpack(scale, 0), v[i], False)], samples, what)
        written = mm.narrow_all(exp)
        fails += compare(tb, before, (RGN_V, vbuf), range(m), range(l), written, what)
        if op == MOP_RESCALE:
            if tb.pv != pv_before:
                fails.append(f"{what}: mac_pv changed from {pv_before:#011x} to {tb.pv:#011x}")
        else:
            fails += check_power(tb, written, what)
    return fails


def mm_sample(rng, exp, terms_of, count, what):
    bad = mm.check_sample(exp, terms_of, sample_indices(rng, exp.shape, count))
    return [f"{what}: model fast path differs from ust_fp at {idx}" for idx, _, _ in bad]


def report(dut, fails):
    for f in fails[:40]:
        dut._log.error(f)
    assert not fails, f"{len(fails)} mismatches"


def make_job(m, n, l):
    """A job of M, N and L for the ops that see only these sizes."""
    job = Job(m, [(1, 1)])
    job.n, job.l = n, l
    return job


def mixed_users(rng, k_max, n_max, l_max, m):
    users = []
    n = l = 0
    while len(users) < k_max:
        nrx = rng.randint(1, 4)
        nstr = rng.randint(1, min(2, nrx))
        if n + nrx > n_max or l + nstr > min(l_max, m):
            break
        users.append((nrx, nstr))
        n += nrx
        l += nstr
        if rng.random() < 0.15:
            break
    return users


# tests

@cocotb.test()
async def test_hv_full_size(dut):
    """HV at the build's full size, with the lane utilization against the 75% target."""
    tb = Bench(dut, 101)
    job = make_job(tb.m_max, tb.n_max, tb.l_max)
    await tb.start(job)
    fill_job_data(tb, job)
    fails = await do_op(tb, MOP_HV, job, hbuf=1, vbuf=1)
    span = tb.last_write - tb.first_read + 1
    busy = job.n * job.l * job.m
    util = busy / (tb.lanes * span)
    dut._log.info(f"HV full size {job}: {tb.op_cycles} cycles start to done, {span} cycles first read"
                  f" to last write, utilization {100 * util:.1f}% (target {100 * UTIL_TARGET:.0f}%)")
    if util < UTIL_TARGET:
        fails.append(f"HV utilization {100 * util:.1f}% below {100 * UTIL_TARGET:.0f}%")

    # half the antennas at full rows and layers, reported beside the target
    if tb.m_max > 32:
        job = make_job(32, tb.n_max, tb.l_max)
        fill_job_data(tb, job)
        fails += await do_op(tb, MOP_HV, job, hbuf=0, vbuf=0)
        span = tb.last_write - tb.first_read + 1
        util = job.n * job.l * job.m / (tb.lanes * span)
        dut._log.info(f"HV at M = 32 {job}: {tb.op_cycles} cycles start to done, utilization"
                      f" {100 * util:.1f}%")
    report(dut, fails)


@cocotb.test()
async def test_hv_sizes(dut):
    tb = Bench(dut, 102)
    sizes = [(4, 1, 1), (4, 4, 4), (5, 3, 2), (7, 9, 3), (9, 13, 5), (12, 17, 7), (17, 6, 1), (31, 11, 8),
             (4, 32, 3), (4, 24, 2), (6, 32, 1)]
    if tb.lanes == 32:
        sizes += [(33, 29, 11), (47, 40, 16), (64, 7, 13), (63, 64, 9), (4, 64, 5), (5, 50, 6), (4, 64, 1)]
    await tb.start(make_job(*sizes[0]))
    fails = []
    for m, n, l in sizes:
        job = make_job(m, n, l)
        fill_job_data(tb, job, hbuf=m & 1, vbuf=n & 1)
        fails += await do_op(tb, MOP_HV, job, hbuf=m & 1, vbuf=n & 1)
        dut._log.info(f"HV {job}: {tb.op_cycles} cycles")
    report(dut, fails)


@cocotb.test()
async def test_gram_sizes(dut):
    tb = Bench(dut, 103)
    sizes = [(4, 1), (4, 4), (5, 2), (9, 3), (13, 5), (21, 7), (tb.m_max, tb.l_max)]
    if tb.lanes == 32:
        sizes += [(33, 11), (63, 16), (40, 9)]
    await tb.start(make_job(4, 1, 1))
    fails = []
    for m, l in sizes:
        job = make_job(m, 1, l)
        fill_job_data(tb, job)
        fails += await do_op(tb, MOP_GRAM, job)
        dut._log.info(f"GRAM {job}: {tb.op_cycles} cycles")
    report(dut, fails)


@cocotb.test()
async def test_g_mixed_users(dut):
    tb = Bench(dut, 104)
    rng = random.Random(204)
    jobs = [Job(4, [(1, 1)]), Job(5, [(4, 2), (1, 1)]), Job(9, [(2, 2), (3, 1), (4, 2)]),
            Job(tb.m_max, [(4, 1)] * (tb.l_max)), Job(tb.m_max - 1, [(1, 1), (4, 2), (2, 2), (3, 1)])]
    for m in (6, 13, tb.lanes + 3, tb.m_max):
        jobs.append(Job(m, mixed_users(rng, tb.k_max, tb.n_max, tb.l_max, m)))
    jobs = [j for j in jobs if j.n <= tb.n_max and j.l <= min(tb.l_max, j.m)]
    await tb.start(jobs[0])
    fails = []
    for job in jobs:
        fill_job_data(tb, job, hbuf=job.m & 1)
        fails += await do_op(tb, MOP_G, job, hbuf=job.m & 1)
        dut._log.info(f"G {job}: {tb.op_cycles} cycles")
    report(dut, fails)


@cocotb.test()
async def test_vx_sizes(dut):
    tb = Bench(dut, 105)
    sizes = [(4, 1), (4, 4), (5, 3), (11, 6), (tb.lanes + 1, 2), (tb.m_max, tb.l_max), (tb.m_max - 3, 5)]
    await tb.start(make_job(4, 1, 1))
    fails = []
    for m, l in sizes:
        job = make_job(m, 1, l)
        fill_job_data(tb, job)
        fails += await do_op(tb, MOP_VX, job, vbuf=m & 1)
        dut._log.info(f"VX {job}: {tb.op_cycles} cycles")
    report(dut, fails)


@cocotb.test()
async def test_mf_mixed_users(dut):
    tb = Bench(dut, 106)
    rng = random.Random(206)
    jobs = [Job(4, [(1, 1)]), Job(7, [(2, 2), (1, 1), (4, 2)]), Job(tb.m_max, [(4, 1)] * tb.l_max)]
    for m in (5, tb.lanes + 1, tb.m_max - 1):
        jobs.append(Job(m, mixed_users(rng, tb.k_max, tb.n_max, tb.l_max, m)))
    jobs = [j for j in jobs if j.n <= tb.n_max and j.l <= min(tb.l_max, j.m)]
    await tb.start(jobs[0])
    fails = []
    for job in jobs:
        fill_job_data(tb, job, hbuf=job.m & 1)
        fails += await do_op(tb, MOP_MF, job, hbuf=job.m & 1, vbuf=1 - (job.m & 1))
        dut._log.info(f"MF {job}: {tb.op_cycles} cycles")
    report(dut, fails)


@cocotb.test()
async def test_scale_sizes(dut):
    tb = Bench(dut, 107)
    sizes = [(4, 1, 0.5), (6, 3, 1.0), (9, 5, 3.75), (tb.lanes + 2, 7, 0.001), (tb.m_max, tb.l_max, 1.25)]
    await tb.start(make_job(4, 1, 1))
    fails = []
    for m, l, s in sizes:
        job = make_job(m, 1, min(l, tb.l_max))
        fill_job_data(tb, job, vbuf=m & 1)
        fails += await do_op(tb, MOP_SCALE, job, vbuf=m & 1, scale=ust_fp.float_to_wide(s))
        dut._log.info(f"SCALE {job} s={s}: {tb.op_cycles} cycles")
    report(dut, fails)


# the rescale of a job writes the same V as SCALE and leaves mac_pv alone
@cocotb.test()
async def test_rescale_sizes(dut):
    tb = Bench(dut, 110)
    sizes = [(4, 1, 0.5), (9, 5, 3.75), (tb.lanes + 2, 7, 0.001), (tb.m_max, tb.l_max, 1.25)]
    await tb.start(make_job(4, 1, 1))
    fails = []
    for m, l, s in sizes:
        job = make_job(m, 1, min(l, tb.l_max))
        fill_job_data(tb, job, vbuf=m & 1)
        fails += await do_op(tb, MOP_SCALE, job, vbuf=m & 1, scale=ust_fp.float_to_wide(1.0))
        scale_cycles = tb.op_cycles
        fails += await do_op(tb, MOP_RESCALE, job, vbuf=m & 1, scale=ust_fp.float_to_wide(s))
        dut._log.info(f"RESCALE {job} s={s}: {tb.op_cycles} cycles, SCALE {scale_cycles}")
    report(dut, fails)


@cocotb.test()
async def test_job_sequence(dut):
    """The ops of a job back to back on shared memory: MF, SCALE, HV, G, GRAM, VX, SCALE."""
    tb = Bench(dut, 108)
    users = [(4, 1), (2, 2), (1, 1), (3, 2), (4, 1), (2, 1)]
    if tb.lanes == 32:
        users += [(1, 1), (4, 2), (3, 1), (2, 2), (4, 1), (1, 1)]
    job = Job(tb.m_max - 5, users)
    await tb.start(job)
    fill_job_data(tb, job, hbuf=1)
    fails = []
    fails += await do_op(tb, MOP_MF, job, hbuf=1, vbuf=0, label="seq ")
    p = ust_fp.xwide_to_float(tb.pv)
    s = ust_fp.float_to_wide((1.0 / p) ** 0.5)
    fails += await do_op(tb, MOP_SCALE, job, vbuf=0, scale=s, label="seq ")
    fails += await do_op(tb, MOP_HV, job, hbuf=1, vbuf=0, label="seq ")
    fails += await do_op(tb, MOP_G, job, hbuf=1, label="seq ")
    fails += await do_op(tb, MOP_GRAM, job, label="seq ")
    fails += await do_op(tb, MOP_VX, job, vbuf=1, label="seq ")
    fails += await do_op(tb, MOP_SCALE, job, vbuf=1, scale=ust_fp.float_to_wide(0.75), label="seq ")
    fails += await do_op(tb, MOP_RESCALE, job, vbuf=1, scale=ust_fp.float_to_wide(1.5), label="seq ")
    report(dut, fails)


@cocotb.test()
async def test_power_range(dut):
    """mac_pv of a V whose parts lie near 2^66 or near 2^-70, so that every square leaves the wide
    range, written by SCALE, MF and VX."""
    tb = Bench(dut, 113)
    rng = tb.rng
    job = Job(tb.m_max, [(2, 2), (1, 1), (4, 1), (3, 2)])
    await tb.start(job)

    def near(power):
        return complex(rng.gauss(0, 1), rng.gauss(0, 1)) * 2.0 ** (power + rng.uniform(-1, 1))

    fails = []
    for power in (66, -70):
        for key in ((RGN_H, 0), (RGN_V, 0)):
            arr = tb.mem[key]
            for idx in np.ndindex(*arr.shape):
                arr[idx] = fp24_pattern(near(power))
        for idx in np.ndindex(*tb.mem[(RGN_G, 0)].shape):
            tb.mem[(RGN_G, 0)][idx] = fp24_pattern(near(power // 2))
        for idx in np.ndindex(*tb.x.shape):
            tb.x[idx] = wide_pattern(near(power // 2))
        for op, vbuf in ((MOP_SCALE, 0), (MOP_MF, 1), (MOP_VX, 1)):
            fails += await do_op(tb, op, job, vbuf=vbuf, scale=ust_fp.WIDE_ONE, label=f"parts near 2^{power} ")
            p = ust_fp.xwide_to_float(tb.pv)
            dut._log.info(f"{OP_NAME[op]} with parts near 2^{power}: mac_pv 2^{np.log2(p):.2f}")
            if not (p > 2.0**130 if power > 0 else 0 < p < 2.0**-120):
                fails.append(f"{OP_NAME[op]} with parts near 2^{power}: mac_pv {p} is inside the wide range")
    report(dut, fails)


@cocotb.test()
async def test_start_while_busy(dut):
    """A start pulse during an op is ignored: the op finishes once with its own results."""
    tb = Bench(dut, 109)
    job = make_job(9, 6, 3)
    await tb.start(job)
    fill_job_data(tb, job)
    before = snapshot(tb)
    tb.reset_stats()
    tb.write_majors = []
    tb.op = MOP_HV
    dut.ctl_mac_op.value = MOP_HV
    dut.ctl_mac_start.value = 1
    await FallingEdge(dut.clk)
    dut.ctl_mac_start.value = 0
    for _ in range(10):
        await FallingEdge(dut.clk)
    dut.ctl_mac_op.value = MOP_GRAM
    dut.ctl_mac_start.value = 1
    await FallingEdge(dut.clk)
    dut.ctl_mac_start.value = 0
    dones = 0
    for _ in range(2000):
        await FallingEdge(dut.clk)
        dones += int(dut.mac_done.value)
    fails = list(tb.errors)
    exp = mm.hv(before[(RGN_H, 0)][:6, :9], before[(RGN_V, 0)][:9, :3])
    fails += compare(tb, before, (RGN_HVS, 0), range(6), range(3), exp, "HV with a second start")
    if dones != 1:
        fails.append(f"{dones} done pulses for one accepted start")
    report(dut, fails)


@cocotb.test()
async def test_special_values(dut):
    """Zeros, saturation and a wide exponent range, checked through ust_fp term by term."""
    tb = Bench(dut, 110)
    rng = tb.rng
    job = Job(7, [(2, 2), (1, 1), (3, 1)])
    await tb.start(job)
    fill_job_data(tb, job)

    def special(fp24):
        pick = rng.random()
        if pick < 0.15:
            return 0
        if pick < 0.22:
            part = ust_fp.sat(rng.getrandbits(1))
            return ust_fp.cpack(part, ust_fp.float_to_wide(rng.gauss(0, 1)))
        z = rand_value(rng, 60)
        return fp24_pattern(z) if fp24 else wide_pattern(z)

    for arr, fp24 in ((tb.mem[(RGN_H, 0)], True), (tb.mem[(RGN_V, 0)], True), (tb.mem[(RGN_G, 0)], True),
                      (tb.t, False), (tb.x, False)):
        for idx in np.ndindex(*arr.shape):
            arr[idx] = special(fp24)
    fails = []
    for op in (MOP_HV, MOP_G, MOP_GRAM, MOP_VX, MOP_SCALE):
        scale = ust_fp.float_to_wide(2.0 ** 40) if op == MOP_SCALE else 0
        fails += await do_op(tb, op, job, scale=scale, samples=0, label="special ")
    report(dut, fails)


@cocotb.test()
async def test_reset_mid_op(dut):
    """A reset in the middle of HV drops it; the next op runs clean on the same memory."""
    tb = Bench(dut, 111)
    job = Job(tb.m_max, [(4, 2), (3, 1), (2, 2), (4, 1)])
    await tb.start(job)
    fill_job_data(tb, job)
    tb.reset_stats()
    tb.op = MOP_HV
    dut.ctl_mac_op.value = MOP_HV
    dut.ctl_mac_start.value = 1
    await FallingEdge(dut.clk)
    dut.ctl_mac_start.value = 0
    for _ in range(4 * job.m + 7):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
    fails = []
    if int(dut.mac_hv_rows.value) != 0 or int(dut.mac_mema_req.value) or int(dut.mac_memw_req.value):
        fails.append("ports not quiet in reset")
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)
    if tb.done:
        fails.append("done pulse for the dropped op")
    fails += await do_op(tb, MOP_G, job, label="after reset ")
    fails += await do_op(tb, MOP_HV, job, label="after reset ")
    report(dut, fails)


@cocotb.test()
async def test_random_ops(dut):
    """Random ops on random jobs, on a fixed seed, with memory carried from op to op."""
    tb = Bench(dut, 112)
    rng = random.Random(int(os.environ.get("MAC_RANDOM_SEED", "212")))
    count = int(os.environ.get("MAC_RANDOM_OPS", "16"))
    job = Job(4, [(1, 1)])
    await tb.start(job)
    fails = []
    for i in range(count):
        m = rng.choice([4, 5, rng.randint(4, tb.m_max), tb.m_max])
        job = Job(m, mixed_users(rng, tb.k_max, tb.n_max, tb.l_max, m))
        op = rng.randrange(6)
        hbuf, vbuf = rng.getrandbits(1), rng.getrandbits(1)
        if rng.random() < 0.5:
            fill_job_data(tb, job, hbuf=hbuf, vbuf=vbuf)
        scale = ust_fp.float_to_wide(2.0 ** rng.uniform(-3, 3))
        fails += await do_op(tb, op, job, hbuf=hbuf, vbuf=vbuf, scale=scale, label=f"random {i} ")
        dut._log.info(f"random {i}: {OP_NAME[op]} {job}: {tb.op_cycles} cycles")
    report(dut, fails)


@cocotb.test()
async def test_corners_seen(dut):
    """Runs last: the checker's counters show that the earlier tests reached these corners."""
    checker = dut.u_mac_checker
    fails = []
    for name in ("seen_both_banks", "seen_drain_capture", "seen_start_busy", "seen_pass_wait"):
        count = int(getattr(checker, name).value)
        dut._log.info(f"{name}: {count} cycles")
        if count == 0:
            fails.append(f"corner {name} never reached")
    report(dut, fails)
