import numpy as np
import cocotb

import ust_job as uj
from ust_bench import Bench


def seeded_job(bench, seed, m, users, **options):
    rng = np.random.default_rng(seed)
    return uj.random_job(rng, m, users, tag=0xC000 + seed, base=bench.slot(), **options)


# a threshold of 0.25 is far above the gain of the second iteration, so the model stops there
@cocotb.test()
async def test_converged_job(dut):
    bench = await Bench.create(dut)
    await bench.start()
    failures = []
    for seed in (1, 2, 3):
        job = seeded_job(bench, seed, 8, [(2, 1), (2, 1)], snr_db=10.0, iters=4, rounds=4, threshold=0.25)
        outcomes = bench.load(job).outcomes()
        assert outcomes == {(2, "converged", 2)}, f"seed {seed} gives the model outcomes {sorted(outcomes)}"
        failures += await bench.run_jobs([job])
    assert not failures, "\n".join(failures)
    bench.assert_clean()
