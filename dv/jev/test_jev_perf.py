import os

import numpy as np

import cocotb

import bf
import jev_cases as jc
import jev_check as jk
import jev_model as jm
from jev_bench import Bench, Job, report

TARGETS = {64: 75_000, 32: 24_000}


@cocotb.test()
async def test_latency(dut):
    bench = await Bench.create(dut)
    await bench.start()
    misses = []
    failures = []
    sizes = [int(m) for m in os.environ.get("JEV_PERF_SIZES", "32 64").split()]
    for m in sizes:
        rng = np.random.default_rng(300 + m)
        job = bench.place(Job(r=jc.covariance(rng, m, spread_db=30), sweeps=8, tau=0, b_max=16, frac=0,
                              tag=m, name=f"latency M {m}"))
        failures += await bench.run_jobs([job])
        exp = bench.last_expected[0]
        phase = jk.phases(exp, bench.port, job.addr("desc"))
        bench.log.info("M %d: %d cycles from the descriptor AR to the record's B (target %d): descriptor %d, "
                       "load %d, compute %d, stores %d", m, phase["total"], TARGETS[m], phase["descriptor"],
                       phase["load"], phase["compute"], phase["stores"])
        # eight sweeps at tau = 0 carry any bias of the rotations into every norm (design review JR-4).
        # The job need not have converged, so the drift is taken against the float64 run of the same
        # sweeps, and the distance to eigh, which also holds what is left to converge, is logged
        values = np.array([bf.wide_value(w) for w in bench.observe(exp).eig_words])
        exact = jm.compute(exp.desc, jc.hermitian_image(job.r), rounded=False).eigenvalues
        truth = jm.truth(exp.a_loaded)[0]
        drift = float(np.max(np.abs(values - exact)) / exact[0])
        bench.log.info("M %d: eigenvalues within %.3g lambda_max of the float64 run (bound 2^-14 = %.3g) and "
                       "%.3g of eigh after %d sweeps", m, drift, 2.0**-14,
                       float(np.max(np.abs(values - truth)) / truth[0]), exp.sweeps_run)
        if drift > 2.0**-14:
            failures.append(f"M {m}: eigenvalues {drift:.3g} lambda_max from the float64 run")
        if phase["total"] > TARGETS[m]:
            misses.append(f"M {m}: {phase['total']} cycles against {TARGETS[m]}")
    report(failures + misses)
    bench.assert_clean()
