"""Jobs that steer the block into cases that the planted checker faults need."""

import numpy as np
import cocotb

import ust_job as uj
from ust_bench import Bench


@cocotb.test()
async def test_rescale_ends_job(dut):
    """One iteration from a warm start below P, with mu > 0, so the job ends on its only RESCALE."""
    bench = await Bench.create(dut)
    await bench.start()
    rng = np.random.default_rng(12)
    job = uj.random_job(rng, 32, [(2, 1)] * 8, snr_db=20.0, warm=True, iters=1, power=1.0,
                        tag=0x0C01, base=bench.slot())
    assert np.sum(np.abs(job.v_warm) ** 2) < 0.9 * job.power
    expected = bench.load(job)
    assert expected.mu > 0.0 and len(expected.iterations) == 1
    failures = await bench.run_jobs([job])
    assert not failures, "\n".join(failures)
    bench.assert_clean()
