import os

import numpy as np

import cocotb

import bf
import jev_cases as jc
import jev_check as jk
import jev_model as jm
from jev_bench import Bench, Job

KINDS = ("eigenvalue off", "eigenvalues increase", "E^H E", "energy", "not converged")


def tally(lines):
    return ", ".join(f"{sum(kind in line for line in lines)} {kind}" for kind in KINDS)


def seed_list():
    text = os.environ.get("JEV_SEEDS", "0-199")
    seeds = []
    for part in text.split(","):
        lo, _, hi = part.partition("-")
        seeds += list(range(int(lo), int(hi or lo) + 1))
    return seeds


def observed_misses(bench, job, exp):
    """The specification's accuracy bounds on what the engine wrote, against eigh of the loaded A."""
    d = job.desc
    obs = bench.observe(exp)
    status = obs.record[0]
    b_out = obs.record[6]
    values = np.array([bf.wide_value(w) for w in obs.eig_words])
    _, _, _, vectors = jk.decode_vectors(obs.vec_head, obs.vec_body, d.m, b_out)
    got = jm.Result(desc=d, code=status & 0xF, bits=status & ~0xFFFF, sweeps_run=obs.record[3], b_out=b_out,
                    eigenvalues=values, vectors=vectors, a_loaded=exp.a_loaded)
    return jm.accuracy_misses(got)


@cocotb.test()
async def test_accuracy_campaign(dut):
    bench = await Bench.create(dut)
    await bench.start()
    seeds = seed_list()
    misses = []
    failures = []
    for seed in seeds:
        case = jc.campaign(seed)
        job = bench.place(Job(r=case["r"], sweeps=jm.SWEEPS_DEFAULT, tau=jm.TAU_DEFAULT, b_max=case["b_max"],
                              frac=bf.wide_bits(case["frac"]), tag=seed, name=f"seed {seed}"))
        found_failures = await bench.run_jobs([job], limit=400_000)
        for line in found_failures:
            bench.log.info("seed %d against the model: %s", seed, line)
        failures += found_failures
        exp = bench.last_expected[0]
        found = observed_misses(bench, job, exp)
        model = jm.accuracy_misses(exp)
        bench.log.info("seed %d: M %d, rank %d, spread %.1f dB, repeats %d: %s (model: %s)", seed, case["m"],
                       case["rank"], case["spread"], case["repeats"], "; ".join(found) or "within bounds",
                       "; ".join(model) or "within bounds")
        if found:
            misses.append(f"seed {seed} (M {case['m']}, rank {case['rank']}, {case['spread']:.1f} dB): "
                          + "; ".join(found))
    bench.log.info("accuracy: %d of %d jobs within the bounds (%s)", len(seeds) - len(misses), len(seeds),
                   tally(misses))
    for line in misses:
        bench.log.info("miss: %s", line)
    assert not failures, "\n".join(failures)
    assert not misses, f"{len(misses)} of {len(seeds)} jobs miss the accuracy bounds"
