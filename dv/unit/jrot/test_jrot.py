import collections
import itertools
import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

import jcore_model as jm

CLOCK_NS = 2.5
SLICE = 32
COLS = 64
MODE_FIRST = 0
MODE_SWEEP = 1
MODE_NORM = 2
MODE_SCALE = 3
CREDITS = 4
TAU_DEFAULT = 2.0**-16
SIG_LAT = 12
# ust_jang answers every request after this many cycles
JANG_LAT = 37


def pack_slice(re, im, elements):
    word = 0
    for e in range(SLICE):
        part = (int(jm.to_bits([im[e]])[0]) << 32) | int(jm.to_bits([re[e]])[0])
        word |= part << (64 * e)
    return word


def unpack_slice(word):
    re = [(word >> (64 * e)) & 0xFFFF_FFFF for e in range(SLICE)]
    im = [(word >> (64 * e + 32)) & 0xFFFF_FFFF for e in range(SLICE)]
    return re, im


def covariance(m, rng, spread_db=40.0, rank=None):
    """Columns of a scaled Hermitian positive semidefinite matrix, rounded to wide."""
    rank = m if rank is None else rank
    basis = rng.standard_normal((m, m)) + 1j * rng.standard_normal((m, m))
    q, _ = np.linalg.qr(basis)
    lam = 10.0 ** (-spread_db / 10.0 * rng.random(m))
    lam[rank:] = 0.0
    r = (q * lam) @ q.conj().T
    r = r / np.max(np.abs(r)) * 0.9
    cols = []
    for j in range(m):
        col = r[:, j]
        cols.append((col.real.astype(np.float32), col.imag.astype(np.float32)))
    return cols


class Bench:
    def __init__(self, dut, jang_lat=44, jang_jitter=0, credit_delay=(1, 6), seed=1):
        self.dut = dut
        self.jang_lat = jang_lat
        self.jang_jitter = jang_jitter
        self.credit_delay = credit_delay
        self.rng = random.Random(seed)
        self.cycle = 0
        self.log = dut._log

    async def reset(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        dut.rst_n.value = 0
        for name in ("jctl_run_start", "jdma_mem_we", "jdma_mem_addr", "jdma_mem_data",
                     "jang_rot_valid", "jang_rot_pair", "jang_rot_apply", "jang_rot_c", "jang_rot_s",
                     "jang_rot_ratio", "jang_sig_valid", "jout_done", "jout_bout", "jout_order",
                     "jout_inv", "jdma_vec_start", "jdma_vec_credit"):
            getattr(dut, name).value = 0
        dut.jctl_job_m.value = 2
        dut.jctl_job_sweeps.value = 1
        for _ in range(4):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        for _ in range(3):
            await RisingEdge(dut.clk)

    async def load(self, columns, m, garbage):
        """Write slices 0 to ceil(M/32)-1 of columns 0 to M'-1, and past them when asked."""
        dut = self.dut
        slices = 1 if m <= SLICE else 2
        mp = m + (m % 2)
        await FallingEdge(dut.clk)
        for col in range(COLS):
            for k in range(2):
                written = col < mp and k < slices
                if not written and not garbage:
                    continue
                re = np.zeros(SLICE, dtype=np.float32)
                im = np.zeros(SLICE, dtype=np.float32)
                for e in range(SLICE):
                    elem = SLICE * k + e
                    if col < m and elem < m:
                        re[e] = columns[col][0][elem]
                        im[e] = columns[col][1][elem]
                    elif garbage and not (col == m and elem < m):
                        re[e] = np.float32(self.rng.uniform(-1, 1))
                        im[e] = np.float32(self.rng.uniform(-1, 1))
                dut.jdma_mem_we.value = 1
                dut.jdma_mem_addr.value = 2 * col + k
                dut.jdma_mem_data.value = pack_slice(re, im, SLICE)
                await FallingEdge(dut.clk)
        dut.jdma_mem_we.value = 0

    async def run_job(self, m, sweeps, tau, columns, garbage=False, order=None, inv=None, bout=None,
                      watchdog=None, expect_pairs=True, check_eig=False):
        """Run one job through the core with the testbench standing in for ust_jang and ust_jout."""
        dut = self.dut
        mp = m + (m % 2)
        pairs = mp // 2
        slices = 1 if m <= SLICE else 2
        model = jm.CoreModel(columns, m, sweeps, tau)
        await self.load(columns, m, garbage)

        dut.jctl_job_m.value = m
        dut.jctl_job_sweeps.value = sweeps
        dut.jctl_run_start.value = 1
        await FallingEdge(dut.clk)
        dut.jctl_run_start.value = 0
        start = self.cycle
        if watchdog is None:
            watchdog = 2000 + sweeps * (mp - 1) * (150 + 2 * pairs * 2 * slices) + 40 * m

        expected = collections.deque(model.first_requests())
        batch = []
        pass_rotations = []
        jang_queue = collections.deque()
        sig_queue = collections.deque()
        credit_queue = []
        norm_expected = None
        norm_seen = []
        vec_seen = []
        vec_peak = 0
        rank_started = False
        jout_at = vec_at = None
        passes = 0
        sweep_index = 1
        sweep_count = 0
        sweep_ratio = 0
        record = None
        stop_after_pass = None
        pass_starts = []
        sweep_reads = 0
        first_sweep_read = last_sweep_read = None
        pass_pairs = []
        observed_pairs = []
        op_p = None
        writes_pending = set()
        gram_count = 0
        order = list(range(m)) if order is None else order
        bout = m if bout is None else bout
        inv = [jm.wide_of(1.0)] * m if inv is None else inv
        credits_returned = 0
        done = False

        while not done:
            await FallingEdge(dut.clk)
            self.cycle += 1
            now = self.cycle - start
            assert now < watchdog, f"watchdog: job at M = {m} still running after {now} cycles"

            # read issue and the pair order
            if int(dut.jseq_op_valid.value) and not int(dut.jseq_op_bubble.value):
                mode = int(dut.jseq_op_mode.value)
                side = int(dut.jseq_op_side.value)
                k = int(dut.jseq_op_slice.value)
                col = int(dut.jseq_op_col.value)
                addr = int(dut.jseq_mem_addr.value)
                assert int(dut.jseq_mem_re.value), "operation without a read"
                assert addr == 2 * col + k, f"read address {addr} for column {col} slice {k}"
                assert addr not in writes_pending, f"read of slice {addr} with its write in flight"
                if mode == MODE_SWEEP:
                    writes_pending.add(addr)
                    sweep_reads += 1
                    if first_sweep_read is None:
                        first_sweep_read = now
                    last_sweep_read = now
                    if side == 0 and k == 0:
                        pair = int(dut.jseq_op_pair.value)
                        if pair == 0:
                            pass_starts.append(now)
                            if pass_pairs:
                                observed_pairs.append(pass_pairs)
                            pass_pairs = []
                        op_p = col
                    if side == 1 and k == 0:
                        pass_pairs.append((op_p, col))
            if int(dut.jrot_mem_we.value):
                addr = int(dut.jrot_mem_addr.value)
                assert addr in writes_pending, f"write of slice {addr} that no sweep read"
                first_masked = m - SLICE * (addr % 2)
                if first_masked < SLICE:
                    data = int(dut.jrot_mem_data.value)
                    assert data >> (64 * max(first_masked, 0)) == 0, \
                        f"write of slice {addr} has elements at or above M"
                writes_pending.discard(addr)

            # Gram requests, checked against the model and answered like the rotation unit
            if int(dut.jrot_gram_valid.value):
                gram_count += 1
                got = (int(dut.jrot_gram_pair.value), int(dut.jrot_gram_pad.value),
                       int(dut.jrot_gram_alpha.value), int(dut.jrot_gram_beta.value),
                       int(dut.jrot_gram_gamma.value))
                assert expected, f"Gram request {got[:2]} after the last expected one"
                want = expected.popleft()
                assert got == want, (f"pass {passes} Gram mismatch: got pair {got[0]} pad {got[1]} "
                                     f"{got[2]:08x} {got[3]:08x} {got[4]:016x}, want pair {want[0]} "
                                     f"pad {want[1]} {want[2]:08x} {want[3]:08x} {want[4]:016x}")
                rot = jm.rotation(got[2], got[3], got[4], tau, got[1])
                batch.append(rot)
                lat = self.jang_lat + (self.rng.randint(0, self.jang_jitter) if self.jang_jitter else 0)
                due = max(now + lat, jang_queue[-1][0] + 1 if jang_queue else 0)
                jang_queue.append((due, got[0], rot))
                if len(batch) == pairs:
                    pass_rotations = batch
                    batch = []
                    if stop_after_pass is None:
                        passes += 1
                        for apply, _, _, ratio in pass_rotations:
                            sweep_count += apply
                            sweep_ratio = max(sweep_ratio, ratio)
                        expected.extend(model.sweep_pass(pass_rotations))
                        if passes % (mp - 1) == 0:
                            if sweep_count == 0 or sweep_index == sweeps:
                                record = (sweep_index, sweep_count, sweep_ratio, int(sweep_count == 0))
                                stop_after_pass = passes
                            sweep_index += 1
                            sweep_count = 0
                            sweep_ratio = 0

            # rotation results, one a cycle in request order
            if jang_queue and jang_queue[0][0] <= now:
                _, pair, (apply, c_bits, s_bits, ratio) = jang_queue.popleft()
                dut.jang_rot_valid.value = 1
                dut.jang_rot_pair.value = pair
                dut.jang_rot_apply.value = apply
                dut.jang_rot_c.value = c_bits
                dut.jang_rot_s.value = s_bits
                dut.jang_rot_ratio.value = ratio
            else:
                dut.jang_rot_valid.value = 0

            # norm pass
            if int(dut.jrot_norm_valid.value):
                assert record is not None, "norm request before the sweeps ended"
                assert not jang_queue, "norm request while rotations are owed"
                if norm_expected is None:
                    norm_expected = collections.deque(model.norm_requests())
                got = (int(dut.jrot_norm_col.value), int(dut.jrot_norm_alpha.value),
                       int(dut.jrot_norm_maxpart.value))
                want = norm_expected.popleft()
                assert got == want, f"norm mismatch: got {got}, want {want}"
                norm_seen.append(got)
                sig_queue.append(now + SIG_LAT)
            if sig_queue and sig_queue[0] <= now:
                sig_queue.popleft()
                dut.jang_sig_valid.value = 1
            else:
                dut.jang_sig_valid.value = 0

            # ranking and the scale pass
            dut.jout_done.value = 0
            dut.jdma_vec_start.value = 0
            if int(dut.jseq_rank_start.value):
                assert len(norm_seen) == m, f"rank start after {len(norm_seen)} of {m} norms"
                rank_started = True
                jout_at = now + 5
                assert (int(dut.jseq_sweeps_run.value), int(dut.jseq_rotations.value),
                        int(dut.jseq_ratio.value), int(dut.jseq_converged.value)) == record, \
                    "record fields differ from the model"
            if jout_at is not None and now == jout_at:
                dut.jout_bout.value = bout
                dut.jout_order.value = sum(c << (6 * r) for r, c in enumerate(order))
                dut.jout_inv.value = sum(v << (32 * r) for r, v in enumerate(inv))
                dut.jout_done.value = 1
                vec_at = now + 7
            if vec_at is not None and now == vec_at:
                dut.jdma_vec_start.value = 1
            if int(dut.jrot_vec_valid.value):
                vec_seen.append(int(dut.jrot_vec_data.value))
                assert len(vec_seen) - credits_returned <= CREDITS, "more eigenvector slices than credits"
                vec_peak = max(vec_peak, len(vec_seen) - credits_returned)
                credit_queue.append(now + self.rng.randint(*self.credit_delay))
            if credit_queue and credit_queue[0] <= now:
                credit_queue.pop(0)
                credits_returned += 1
                dut.jdma_vec_credit.value = 1
            else:
                dut.jdma_vec_credit.value = 0
            if rank_started and len(vec_seen) == bout * slices and not credit_queue:
                done = True

        await FallingEdge(dut.clk)
        self.cycle += 1
        for name in ("jang_rot_valid", "jang_sig_valid", "jout_done", "jdma_vec_start", "jdma_vec_credit"):
            getattr(dut, name).value = 0

        # eigenvector slices in rank order, zero past M
        for r in range(bout):
            col = order[r]
            re, im = model.scaled(col, inv[r])
            for k in range(slices):
                got_re, got_im = unpack_slice(vec_seen[r * slices + k])
                want_re = [int(v) for v in jm.to_bits(re[SLICE * k:SLICE * (k + 1)])]
                want_im = [int(v) for v in jm.to_bits(im[SLICE * k:SLICE * (k + 1)])]
                assert got_re == want_re and got_im == want_im, \
                    f"scale pass: rank {r} column {col} slice {k} differs from the model"
        assert not expected, f"{len(expected)} Gram requests never came"

        # a converged job's column norms are the eigenvalues of the loaded matrix
        if check_eig and record[3]:
            a = np.array([np.asarray(re, dtype=np.float64) + 1j * np.asarray(im, dtype=np.float64)
                          for re, im in columns]).T
            lam = np.sort(np.abs(np.linalg.eigvalsh((a + a.conj().T) / 2)))[::-1]
            norms = []
            for r in range(bout):
                parts = []
                for k in range(slices):
                    got_re, got_im = unpack_slice(vec_seen[r * slices + k])
                    parts += [jm.float_of(v) for v in got_re + got_im]
                norms.append(np.sqrt(np.sum(np.square(parts))))
            norms = np.sort(np.array(norms))[::-1]
            worst = np.max(np.abs(norms - lam[:bout]))
            assert worst <= 2.0**-14 * lam[0], f"M = {m}: column norms {worst:.3g} from the eigenvalues"
        assert not writes_pending, "writes still in flight at the end"

        if pass_pairs:
            observed_pairs.append(pass_pairs)
        if expect_pairs:
            self.check_order(observed_pairs, m, record[0])
        periods = np.diff(pass_starts) if len(pass_starts) > 1 else np.array([0])
        span = (last_sweep_read - first_sweep_read + 1) if first_sweep_read is not None else 1
        return {
            "cycles": self.cycle - start,
            "record": record,
            "period": float(np.mean(periods)),
            "period_max": int(np.max(periods)),
            "utilization": sweep_reads / span,
            "sweep_cycles": span,
            "grams": gram_count,
            "vec_peak": vec_peak,
        }

    def check_order(self, observed, m, sweeps_run):
        mp = m + (m % 2)
        steps = mp - 1
        assert len(observed) == steps * sweeps_run, f"{len(observed)} steps seen, {steps * sweeps_run} due"
        top, bottom = jm.initial_arrangement(m)
        for index, pairs in enumerate(observed):
            assert pairs == list(zip(top, bottom)), f"step {index} issued {pairs}"
            top, bottom = jm.move(top, bottom)
        for sweep in range(sweeps_run):
            met = collections.Counter()
            for pairs in observed[sweep * steps:(sweep + 1) * steps]:
                for p, q in pairs:
                    met[frozenset((p, q))] += 1
            every = {frozenset(c) for c in itertools.combinations(range(mp), 2)}
            assert set(met) == every and all(v == 1 for v in met.values()), \
                f"sweep {sweep}: pairs do not meet exactly once"


async def start(dut, **kwargs):
    bench = Bench(dut, **kwargs)
    await bench.reset()
    return bench


@cocotb.test()
async def test_small_sizes(dut):
    """M from 2 to 9 at the default threshold, with the last pair of every step and M' = 2."""
    bench = await start(dut)
    rng = np.random.default_rng(11)
    for m in (2, 3, 4, 5, 6, 7, 8, 9):
        result = await bench.run_job(m, 8, TAU_DEFAULT, covariance(m, rng), check_eig=True)
        assert result["record"][3], f"M = {m} did not converge in 8 sweeps"
        bench.log.info("M = %d: %s", m, result)


@cocotb.test()
async def test_order_every_size(dut):
    """One sweep at every even M' from 2 to 64 at tau = 0: the pair order, and every pair met once."""
    bench = await start(dut)
    rng = np.random.default_rng(12)
    for m in range(2, 65, 2):
        result = await bench.run_job(m, 1, 0.0, covariance(m, rng))
        assert result["record"][0] == 1
        bench.log.info("M = %d: %d cycles, step period %.1f", m, result["cycles"], result["period"])


@cocotb.test()
async def test_masking(dut):
    """Nonzero data past M in every slice and column: lanes and Gram sums mask it, the pad pair stays."""
    bench = await start(dut)
    rng = np.random.default_rng(13)
    for m in (13, 37, 50):
        result = await bench.run_job(m, 2, TAU_DEFAULT, covariance(m, rng), garbage=True)
        bench.log.info("M = %d with data past M: %s", m, result)


@cocotb.test()
async def test_latency_and_credits(dut):
    """Rotation results with a varying latency, slow credits, a rank-deficient matrix, and scaling."""
    bench = await start(dut, jang_lat=40, jang_jitter=30, credit_delay=(1, 20), seed=5)
    rng = np.random.default_rng(14)
    for m, rank in ((10, 10), (12, 3), (40, 40), (33, 5)):
        inv_rng = random.Random(m)
        order = list(range(m))
        inv_rng.shuffle(order)
        bout = inv_rng.randint(1, m)
        inv = [jm.wide_of(inv_rng.uniform(0.25, 8.0)) for _ in range(m)]
        inv[0] = 0
        result = await bench.run_job(m, 3, TAU_DEFAULT, covariance(m, rng, rank=rank), order=order,
                                     inv=inv, bout=bout)
        bench.log.info("M = %d rank %d: %s", m, rank, result)


@cocotb.test()
async def test_credit_window(dut):
    """Credits held back in the scale pass: every credit is spent before the pass waits."""
    bench = await start(dut, credit_delay=(200, 200), seed=6)
    rng = np.random.default_rng(15)
    for m in (8, 34):
        slices = 1 if m <= SLICE else 2
        result = await bench.run_job(m, 1, TAU_DEFAULT, covariance(m, rng), bout=m)
        assert result["vec_peak"] == CREDITS, \
            f"M = {m}: at most {result['vec_peak']} of {CREDITS} slices out ({slices} a rank)"
        bench.log.info("M = %d: %s", m, result)


@cocotb.test()
async def test_reset_mid_job(dut):
    """A reset in the middle of the sweeps, then a smaller job from the same store."""
    bench = await start(dut)
    rng = np.random.default_rng(15)
    await bench.load(covariance(40, rng), 40, False)
    dut.jctl_job_m.value = 40
    dut.jctl_job_sweeps.value = 4
    dut.jctl_run_start.value = 1
    await FallingEdge(dut.clk)
    dut.jctl_run_start.value = 0
    for _ in range(300):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    for _ in range(3):
        await FallingEdge(dut.clk)
    result = await bench.run_job(9, 4, TAU_DEFAULT, covariance(9, rng))
    bench.log.info("M = 9 after a reset: %s", result)


@cocotb.test()
async def test_step_period(dut):
    """Step period at M = 8, 16, 32, 48 and 64, lane utilization at M = 64, and the M = 32 sweeps."""
    bench = await start(dut, jang_lat=JANG_LAT)
    rng = np.random.default_rng(16)
    periods = {}
    for m in (8, 16, 32, 48, 64):
        sweeps = 2 if m == 64 else 1
        result = await bench.run_job(m, sweeps, 0.0, covariance(m, rng))
        periods[m] = result
        bench.log.info("step period at M = %d: mean %.1f, largest %d cycles, lane utilization %.3f",
                       m, result["period"], result["period_max"], result["utilization"])
    assert periods[64]["utilization"] >= 0.90, "lane utilization at M = 64 below 90%"
    result = await bench.run_job(32, 8, 0.0, covariance(32, rng))
    bench.log.info("M = 32, 8 sweeps at tau = 0: %d cycles from run start to the last eigenvector slice, "
                   "%d of them in the sweeps", result["cycles"], result["sweep_cycles"])
    assert result["cycles"] <= 24000, "the core alone misses the M = 32 job target"
    slow = Bench(dut, jang_lat=JANG_LAT + 10)
    result = await slow.run_job(32, 1, 0.0, covariance(32, rng))
    slow.log.info("step period at M = 32 with the rotation unit 10 cycles slower: %.1f", result["period"])
