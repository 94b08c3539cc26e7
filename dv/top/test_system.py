import itertools
import random

import numpy as np
import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge
from cocotbext.axi import AxiResp

import ust_bench
import ust_job as uj
import ust_model as um
from port_bench import LoggedRam, REG_COMP_POP, REG_ERROR, REG_QLEVEL, REG_STATUS, bit
from ust_bench import Bench

# fetch states of the sequencer, read to time the stimulus
FETCH_LOAD = 4
FETCH_HOLD = 5


def small_job(bench, seed, m=None, k=None, warm=None, iters=2, rounds=3):
    rng = np.random.default_rng(seed)
    pick = random.Random(seed)
    m = m or pick.randrange(4, 9)
    k = k or pick.randrange(1, 3)
    users = [(pick.randrange(1, 3), 1) for _ in range(k)]
    warm = pick.random() < 0.3 if warm is None else warm
    return uj.random_job(rng, m, users, snr_db=10.0, warm=warm, iters=iters, rounds=rounds,
                         tag=(0x1000 + 0x10 * seed + bench.next_slot) & 0xFFFF, base=bench.slot())


def bad_job(bench, seed):
    job = small_job(bench, seed, iters=1, rounds=1)
    kind = seed % 4
    if kind == 0:
        job.m = 3
    elif kind == 1:
        job.iters = 9
    elif kind == 2:
        job.word_overrides[2] = 0xBF800000
    else:
        job.addr_overrides["h"] = job.h_addr + 0x20
    return job


# the memory answers DECERR in place of SLVERR while decerr is set
class ErrorRam(LoggedRam):

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.decerr = False
        self.decerr_sent = 0
        for channel, field in ((self.read_if.r_channel, "rresp"), (self.write_if.b_channel, "bresp")):
            send = channel.send

            async def send_resp(obj, send=send, field=field):
                if self.decerr and int(getattr(obj, field)) == AxiResp.SLVERR:
                    setattr(obj, field, AxiResp.DECERR)
                    self.decerr_sent += 1
                await send(obj)

            channel.send = send_resp


class SystemBench(Bench):

    # the bench builds its memory by name, so the name is pointed at the error model meanwhile
    @classmethod
    async def create(cls, dut):
        ust_bench.LoggedRam = ErrorRam
        try:
            bench = await super().create(dut)
        finally:
            ust_bench.LoggedRam = LoggedRam
        assert isinstance(bench.ram, ErrorRam)
        return bench

    # random stalls on the register master as well
    def register_pauses(self, seed, busy=0.3):
        port = self.axil
        channels = [port.write_if.aw_channel, port.write_if.w_channel, port.write_if.b_channel,
                    port.read_if.ar_channel, port.read_if.r_channel]
        for idx, channel in enumerate(channels):
            if seed is None:
                channel.clear_pause_generator()
            else:
                rng = random.Random(seed * 32 + idx)
                pattern = [rng.random() < busy for _ in range(211 + 7 * idx)]
                channel.set_pause_generator(itertools.cycle(pattern))

    def fetch_state(self):
        return int(self.dut.u_ctl.u_seq.fstate.value)

    async def wait_fetch(self, state, limit=20000):
        for _ in range(limit):
            if self.fetch_state() == state:
                return self.cycle
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"watchdog: fetch state {state} not reached in {limit} cycles")


def report(failures):
    assert not failures, f"{len(failures)} job(s) differ from the model:\n" + "\n".join(failures)


async def fresh(dut):
    bench = await SystemBench.create(dut)
    await bench.start()
    return bench


# the cycles at which the register master starts to present each AW and each W
class WriteStarts:

    def __init__(self, bench):
        self.bench = bench
        self.starts = {"aw": [], "w": []}
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.bench.dut
        live = {"aw": False, "w": False}
        while True:
            await RisingEdge(dut.clk)
            for name in live:
                valid = bit(getattr(dut, f"s_axil_{name}valid")) == 1
                ready = bit(getattr(dut, f"s_axil_{name}ready")) == 1
                if valid and not live[name]:
                    self.starts[name].append(self.bench.cycle)
                live[name] = valid and not ready

    # writes whose AW came first, whose W came first, and whose two came together
    def orders(self):
        self.task.cancel()
        pairs = list(zip(self.starts["aw"], self.starts["w"]))
        return (sum(aw < w for aw, w in pairs), sum(w < aw for aw, w in pairs),
                sum(aw == w for aw, w in pairs))


@cocotb.test()
async def test_random_handshakes(dut):
    bench = await fresh(dut)
    starts = WriteStarts(bench)
    failures = []
    for seed, busy in ((None, 0.0), (3, 0.3), (5, 0.6)):
        bench.backpressure(seed, busy)
        bench.register_pauses(seed)
        jobs = [small_job(bench, 10 * (seed or 1) + i) for i in range(3)]
        failures += await bench.run_jobs(jobs)

    # writes that change nothing, until AW and W have met in every order
    bench.register_pauses(7, busy=0.5)
    for _ in range(24):
        await bench.write_ok(REG_ERROR, 0)
    aw_first, w_first, together = starts.orders()
    bench.log.info("register writes: AW first %d, W first %d, together %d", aw_first, w_first, together)
    assert aw_first and w_first and together, "AW and W did not meet in every order"
    bench.backpressure(None)
    bench.register_pauses(None)
    report(failures)
    bench.assert_clean()


@cocotb.test()
async def test_back_to_back_mixed(dut):
    bench = await fresh(dut)
    bench.backpressure(7, 0.2)
    pick = random.Random(11)
    jobs = []
    for i in range(32):
        if pick.random() < 0.4:
            jobs.append(bad_job(bench, 100 + i))
        else:
            jobs.append(small_job(bench, 100 + i, iters=1, rounds=2))
    failures = await bench.run_jobs(jobs)
    bench.backpressure(None)
    report(failures)
    assert await bench.read_ok(REG_COMP_POP) == 0, "a completion beyond the 32 jobs"
    bench.assert_clean()


@cocotb.test()
async def test_bad_behind_prefetch(dut):
    """A bad descriptor is pushed while the H of the good job ahead is loading."""
    bench = await fresh(dut)
    bench.backpressure(13, 0.5)
    bench.ram.written.clear()
    first = small_job(bench, 200, m=8, k=2, warm=False, iters=3, rounds=5)
    ahead = small_job(bench, 201, m=bench.build.m_max, k=4, warm=False, iters=1, rounds=2)
    bad = bad_job(bench, 202)
    last = small_job(bench, 203, iters=1, rounds=2)
    jobs = [first, ahead, bad, last]
    expected = [bench.load(job) for job in jobs]
    pushed = await bench.push_all(jobs[:2])
    # the first load runs with no job running, the second is the prefetch
    await bench.wait_fetch(FETCH_HOLD)
    await bench.wait_fetch(FETCH_LOAD)
    assert int(dut.u_ctl.ctl_phase.value) not in (0, 1, 2), "H prefetch outside a running job"
    pushed += await bench.push_all(jobs[2:])
    assert bench.fetch_state() == FETCH_LOAD, "the H load ended before the bad push"
    failures = await bench.finish(jobs, expected, pushed)
    bench.backpressure(None)
    report(failures)
    bench.assert_clean()


@cocotb.test()
async def test_full_queue(dut):
    """A push to a full queue is refused and overwrites no entry."""
    bench = await fresh(dut)
    bench.ram.written.clear()
    long_job = small_job(bench, 300, m=8, k=2, iters=4, rounds=6)
    fillers = [bad_job(bench, 4 * i + 300) for i in range(1, 34)]
    jobs = [long_job] + fillers
    expected = [bench.load(job) for job in jobs]
    pushed = await bench.push_all(jobs[:2])
    await bench.wait_fetch(FETCH_HOLD)
    pushed += await bench.push_all(jobs[2:34])
    assert await bench.read_ok(REG_QLEVEL) == 32
    extra = bad_job(bench, 996)
    bench.load(extra)
    resp, _ = await bench.push(extra.desc_addr)
    assert resp == AxiResp.SLVERR, f"push to a full queue answered {resp}"
    assert await bench.read_ok(REG_ERROR) & 0x1 == 0x1
    assert await bench.read_ok(REG_QLEVEL) == 32
    await bench.write_ok(REG_ERROR, 0x1)
    failures = await bench.finish(jobs, expected, pushed)
    report(failures)
    assert await bench.read_ok(REG_COMP_POP) == 0, "the refused descriptor ran"
    bench.assert_clean()


ERROR_PLACES = [
    ("descriptor", lambda job: (job.desc_addr + 64, job.desc_addr + 68), False, um.ST_DESC_ERROR),
    ("H", lambda job: (job.h_addr + 64 + 4 * job.m, job.h_addr + 68 + 4 * job.m), False, um.ST_READ_ERROR),
    ("warm V", lambda job: (job.v_in_addr + 64 + 4 * job.m, job.v_in_addr + 68 + 4 * job.m), True,
     um.ST_READ_ERROR),
    ("V write", lambda job: (job.v_out_addr + 72, job.v_out_addr + 76), False, um.ST_WRITE_ERROR),
    ("record", lambda job: (job.rec_addr + 32, job.rec_addr + 36), False, um.ST_WRITE_ERROR),
]


@cocotb.test()
async def test_bus_error_table(dut):
    """SLVERR and DECERR at every transfer kind, between good jobs, the first one's prefetch included."""
    bench = await fresh(dut)
    bench.backpressure(17, 0.3)
    failures = []
    for decerr in (False, True):
        bench.ram.decerr = decerr
        for i, (name, place, warm, code) in enumerate(ERROR_PLACES):
            seed = 400 + 10 * i + 100 * decerr
            before = small_job(bench, seed, iters=2, rounds=2)
            bad = small_job(bench, seed + 1, m=6, k=2, warm=warm, iters=2, rounds=2)
            after = small_job(bench, seed + 2, iters=1, rounds=2)
            bench.ram.error_ranges = [place(bad)]
            exp = bench.load(bad)
            assert exp.code == code, f"{name}: model status {exp.status:#x}"
            sent = bench.ram.decerr_sent
            found = await bench.run_jobs([before, bad, after])
            if decerr:
                assert bench.ram.decerr_sent > sent, f"no DECERR answered on {name}"
            else:
                assert bench.ram.decerr_sent == sent
            failures += [f"{'DECERR' if decerr else 'SLVERR'} on {name}: {text}" for text in found]
            bench.ram.error_ranges = []
    bench.ram.decerr = False
    bench.backpressure(None)
    report(failures)
    bench.assert_clean()


async def reset_at(bench, trigger, limit=40000):
    dut = bench.dut
    for _ in range(limit):
        await FallingEdge(dut.clk)
        if trigger():
            break
    else:
        raise AssertionError("watchdog: reset point not reached")
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 3)
    await RisingEdge(dut.clk)

    # a read held valid from the first cycle after reset, driven past the idle register master
    dut.s_axil_araddr.value = REG_STATUS
    dut.s_axil_arprot.value = 0
    dut.s_axil_arvalid.value = 1
    dut.rst_n.value = 1
    for _ in range(8):
        await RisingEdge(dut.clk)
        if bit(dut.s_axil_arready) == 1:
            break
    else:
        raise AssertionError("the read was not taken after reset")
    await FallingEdge(dut.clk)
    dut.s_axil_arvalid.value = 0
    for _ in range(8):
        if bit(dut.s_axil_rvalid) == 1:
            break
        await FallingEdge(dut.clk)
    status = int(dut.s_axil_rdata.value)
    resp = int(dut.s_axil_rresp.value)
    assert resp == AxiResp.OKAY and status == 0x4, f"STATUS {status:#x} resp {resp} right after reset"
    await ClockCycles(dut.clk, 4)
    while not bench.axil.read_if.r_channel.empty():
        bench.axil.read_if.r_channel.recv_nowait()
    assert await bench.read_ok(REG_QLEVEL) == 0
    assert await bench.read_ok(REG_COMP_POP) == 0


@cocotb.test()
async def test_reset_in_traffic(dut):
    bench = await fresh(dut)
    failures = []
    # the burst points take a beat that is not the last of its burst, so beats are still owed
    points = [
        ("traffic", lambda: bench.fetch_state() == FETCH_HOLD),
        ("read burst", lambda: bit(dut.m_axi_rvalid) == 1 and bit(dut.m_axi_rready) == 1
         and bit(dut.m_axi_rlast) == 0 and bench.fetch_state() == FETCH_LOAD),
        ("write burst", lambda: bit(dut.m_axi_wvalid) == 1 and bit(dut.m_axi_wready) == 1
         and bit(dut.m_axi_wlast) == 0),
    ]
    for i, (name, trigger) in enumerate(points):
        bench.backpressure(21 + i, 0.4)
        bench.ram.written.clear()
        jobs = [small_job(bench, 500 + 10 * i + j, m=8, k=2, iters=2, rounds=3) for j in range(3)]
        for job in jobs:
            bench.load(job)
        await bench.push_all(jobs)
        await reset_at(bench, trigger)
        await bench.start()
        job = small_job(bench, 560 + i)
        found = await bench.run_jobs([job])
        failures += [f"after a reset in {name}: {text}" for text in found]
    bench.backpressure(None)
    report(failures)
    bench.assert_clean()
