"""ust_user through its ports alone, against the model's per-user factors."""
import os
import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

import ust_fp
import ust_model as um
from gate_ports import quiet_inputs

CLOCK_NS = 2.5
RD_LAT = 2
DIM_W = 7
USER_W = 4
NRX_W = 3
NSTR_W = 2
T_COLS = 4
WATCHDOG = 20_000

# The unit rounds every step to the wide format, and with R'_k within 40 dB of sigma_k^2 its T_k
# and D_k stay within 2^-10 of their norm. The WSR is held to 2^-14 relative plus 2^-18 per unit
# of weight, which covers the log2 unit's 2^-20 and the rounding of a W_k close to one.
MAT_RTOL = 2.0**-10
RATE_RTOL = 2.0**-14
RATE_ATOL = 2.0**-18


def wide(x):
    return ust_fp.float_to_wide(float(x))


def pack(values, width):
    return sum(value << (width * index) for index, value in enumerate(values))


class Harness:
    def __init__(self, dut, seed):
        self.dut = dut
        self.junk = random.Random(seed)
        self.lanes = len(dut.mem_user_mem_rdata) // 64
        self.k_max = len(dut.ctl_user_nrx) // NRX_W
        self.l_max = len(dut.ctl_layer_user) // USER_W
        self.hv = None
        self.pending = []

    # HV rows through the memory read port, junk when no row is due
    async def serve_rows(self):
        dut = self.dut
        cycle = 0
        while True:
            await FallingEdge(dut.clk)
            cycle += 1
            due = [row for when, row in self.pending if when == cycle - RD_LAT]
            self.pending = [(when, row) for when, row in self.pending if when > cycle - RD_LAT]
            if due:
                dut.mem_user_mem_rdata.value = self.row_bits(due[0])
            else:
                dut.mem_user_mem_rdata.value = self.junk.getrandbits(64 * self.lanes)
            await ReadOnly()
            if int(dut.user_mem_req.value):
                self.pending.append((cycle, int(dut.user_mem_major.value)))

    def row_bits(self, row):
        bits = 0
        for lane in range(self.lanes):
            value = ust_fp.complex_to_cwide(complex(self.hv[row, lane])) if lane < self.hv.shape[1] else 0
            bits |= value << (64 * lane)
        return bits

    def drive_job(self, users, alpha, sigma2, threshold):
        dut = self.dut
        pad = self.k_max - len(users)
        nrx = [n for n, _ in users]
        nstr = [d for _, d in users]
        row0 = [sum(nrx[:k]) for k in range(len(users))]
        layer0 = [sum(nstr[:k]) for k in range(len(users))]
        layer_user = [k for k, d in enumerate(nstr) for _ in range(d)]
        dut.ctl_job_k.value = len(users)
        dut.ctl_job_l.value = sum(nstr)
        dut.ctl_job_n.value = sum(nrx)
        dut.ctl_job_thr.value = wide(threshold)
        # a zero shift leaves D unscaled on its read port
        dut.pwr_d_shift.value = 0
        dut.ctl_user_nrx.value = pack(nrx + [0] * pad, NRX_W)
        dut.ctl_user_nstr.value = pack(nstr + [0] * pad, NSTR_W)
        dut.ctl_user_row0.value = pack(row0 + [0] * pad, DIM_W)
        dut.ctl_user_layer0.value = pack(layer0 + [0] * pad, DIM_W)
        dut.ctl_user_alpha.value = pack([wide(a) for a in alpha] + [0] * pad, 32)
        dut.ctl_user_sigma2.value = pack([wide(s) for s in sigma2] + [0] * pad, 32)
        dut.ctl_layer_user.value = pack(layer_user + [0] * (self.l_max - len(layer_user)), USER_W)

    async def iteration(self, hv, number):
        dut = self.dut
        self.hv = hv
        await FallingEdge(dut.clk)
        dut.ctl_user_iter.value = number
        dut.ctl_user_start.value = 1
        dut.mac_hv_rows.value = 0
        await FallingEdge(dut.clk)
        dut.ctl_user_start.value = 0
        dut.mac_hv_rows.value = hv.shape[0]
        for cycle in range(WATCHDOG):
            await FallingEdge(dut.clk)
            if int(dut.user_done.value):
                break
        else:
            raise AssertionError(f"watchdog: no user_done within {WATCHDOG} cycles")
        flags = {name: int(getattr(dut, "user_" + name).value) for name in ("guard_fail", "converged", "numeric")}
        dut._log.info("iteration %d done after %d cycles, flags %s", number, cycle + 1, flags)
        return ust_fp.wide_to_float(int(dut.user_wsr.value)), flags

    async def read(self, request, fields, data):
        dut = self.dut
        getattr(dut, request).value = 1
        for name, value in fields.items():
            getattr(dut, name).value = value
        await FallingEdge(dut.clk)
        getattr(dut, request).value = 0
        for _ in range(RD_LAT):
            await FallingEdge(dut.clk)
        return int(getattr(dut, data).value)


def random_hv(rng, users, gains):
    rows = sum(n for n, _ in users)
    layers = sum(d for _, d in users)
    hv = (rng.standard_normal((rows, layers)) + 1j * rng.standard_normal((rows, layers))) / np.sqrt(2)
    first = 0
    for (n, _), gain in zip(users, gains):
        hv[first : first + n] *= gain
        first += n
    return np.vectorize(lambda z: ust_fp.cwide_to_complex(ust_fp.complex_to_cwide(complex(z))))(hv)


def rounded(values):
    return [ust_fp.wide_to_float(wide(value)) for value in values]


def wsr_close(got, want, weight):
    return abs(got - want) <= RATE_RTOL * abs(want) + RATE_ATOL * weight


@cocotb.test()
async def test_two_iterations(dut):
    quiet_inputs(dut, os.environ["UST_NETLIST"], "ust_user")
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
    dut.rst_n.value = 0
    for _ in range(4):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    rng = np.random.default_rng(41)
    harness = Harness(dut, 41)
    cocotb.start_soon(harness.serve_rows())

    # mixed users within the small build, 20 dB apart, SNR 15 dB
    users = [(1, 1), (2, 2), (4, 2), (3, 1)]
    gains = [1.0, 0.3, 0.1, 0.5]
    alpha = rounded(rng.uniform(0.5, 2.0, len(users)))
    sigma2 = rounded([g * g * 10 ** (-1.5) for g in gains])
    threshold = 2.0**-6
    assert len(users) <= harness.k_max and sum(d for _, d in users) <= harness.l_max
    harness.drive_job(users, alpha, sigma2, threshold)
    hv = random_hv(rng, users, gains)
    layers = hv.shape[1]
    weight = float(sum(alpha))

    # the model takes H V as H and an identity V
    model = um.user_factors(hv, np.eye(layers), users, np.array(alpha), np.array(sigma2))
    wsr, flags = await harness.iteration(hv, 1)
    assert wsr_close(wsr, model.wsr, weight), f"WSR {wsr!r} against the model's {model.wsr!r}"
    assert flags == {"guard_fail": 0, "converged": 0, "numeric": int(model.numeric)}, f"flags {flags}"

    # T and D of every layer through the read ports
    first = 0
    for k, (nrx, nstr) in enumerate(users):
        t_got = np.zeros((nstr, nrx), dtype=complex)
        d_got = np.zeros((nstr, nstr), dtype=complex)
        for s in range(nstr):
            layer = first + s
            for col in range(T_COLS):
                bits = await harness.read("mac_t_req", {"mac_t_layer": layer, "mac_t_col": col}, "user_t_data")
                if col < nrx:
                    t_got[s, col] = ust_fp.cwide_to_complex(bits)
                else:
                    assert bits == 0, f"T[{layer}, {col}] of user {k} reads {bits:#x}, not zero"
            bits = await harness.read("chol_d_req", {"chol_d_row": layer}, "user_d_data")
            low, high = bits & ((1 << 64) - 1), bits >> 64
            d_got[s, 0] = ust_fp.cwide_to_complex(low)
            if nstr == 2:
                d_got[s, 1] = ust_fp.cwide_to_complex(high)
            else:
                assert high == 0, f"D high half of layer {layer} reads {high:#x}, not zero"
        d_want = model.d[first : first + nstr, first : first + nstr]
        for name, got, want in (("T", t_got, model.t[k]), ("D", d_got, d_want)):
            error = np.linalg.norm(got - want) / np.linalg.norm(want)
            assert error <= MAT_RTOL, f"user {k} {name} error {error:.3g}\n{got}\n{want}"
            dut._log.info("user %d %s relative error %.2e", k, name, error)
        first += nstr

    # a weaker channel in iteration 2 drops the rate well past the guard
    weaker = np.vectorize(lambda z: ust_fp.cwide_to_complex(ust_fp.complex_to_cwide(complex(z))))(hv * 0.25)
    second = um.user_factors(weaker, np.eye(layers), users, np.array(alpha), np.array(sigma2))
    assert second.wsr < model.wsr * (1 - um.GUARD) * 0.9, "the second iteration does not reach the guard"
    wsr, flags = await harness.iteration(weaker, 2)
    assert wsr_close(wsr, second.wsr, weight), f"WSR {wsr!r} against the model's {second.wsr!r}"
    assert flags["guard_fail"] == 1 and flags["converged"] == 0, f"flags {flags} after a falling WSR"
