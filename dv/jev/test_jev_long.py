import cocotb

from jev_bench import report
from test_jev_top import fresh, random_job


@cocotb.test()
async def test_large_sizes(dut):
    bench = await fresh(dut)
    await bench.start()
    # B_out above 32 needs a second exponent beat
    jobs = [random_job(bench, 30 + m, m, sweeps=3, b_max=b_max, name=f"M {m}, B_max {b_max}")
            for m, b_max in ((63, 40), (64, 64))]
    report(await bench.run_jobs(jobs))
    bench.assert_clean()


@cocotb.test()
async def test_full_size_to_convergence(dut):
    bench = await fresh(dut)
    await bench.start()
    jobs = [random_job(bench, 36, 64, sweeps=15, b_max=16, name="M 64, S 15"),
            random_job(bench, 37, 48, rank=12, spread=60.0, sweeps=15, name="M 48, rank 12, 60 dB")]
    report(await bench.run_jobs(jobs, limit=400_000))
    bench.assert_clean()
