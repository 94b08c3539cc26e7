"""The smallest job of the top-level testbench, short enough for a netlist of the whole block."""
import cocotb
import numpy as np

import ust_job as uj
from ust_bench import Bench


# M = 4 with one single-stream user of one receive antenna, one iteration and one round
@cocotb.test()
async def test_smallest_job(dut):
    bench = await Bench.create(dut)
    await bench.start()
    rng = np.random.default_rng(1)
    job = uj.random_job(rng, 4, [(1, 1)], snr_db=10.0, iters=1, rounds=1, tag=0x0101, base=bench.slot())
    failures = await bench.run_jobs([job])
    assert not failures, "the job differs from the model:\n" + "\n".join(failures)
    bench.assert_clean()
