import json
import os
import time

import cocotb
from cocotbext.axi import AxiResp

import bf
import ust_model as um
import wmmse_float as wf
from accuracy_cases import job_for
from ust_bench import Bench
from ust_check import POWER_CEILING, POWER_FLOOR, check_job, describe

JOBS = int(os.environ.get("ACCURACY_JOBS", "200"))
SHARD = int(os.environ.get("ACCURACY_SHARD", "0"))
SHARDS = int(os.environ.get("ACCURACY_SHARDS", "1"))
OUTPUT = os.environ.get("ACCURACY_OUTPUT", "accuracy.json")
WATCHDOG = 150_000
STOP_BITS = um.BIT_NONMONOTONE | um.BIT_CONVERGED | um.BIT_SEARCH_FAIL


def save(rows):
    with open(OUTPUT, "w") as out:
        json.dump(rows, out, indent=1)


@cocotb.test()
async def test_accuracy(dut):
    bench = await Bench.create(dut)
    await bench.start()
    seeds = list(range(SHARD, JOBS, SHARDS))
    rows = []
    power_faults = []

    for seed in seeds:
        job, snr = job_for(seed, bench.slot())
        bench.ram.written.clear()
        expected = bench.load(job)
        began = time.monotonic()
        resp, pushed = await bench.push(job.desc_addr)
        assert resp == AxiResp.OKAY, f"push of seed {seed} answered {resp}"
        got = await bench.collect(1, WATCHDOG)
        tag, status, irq_cycle = got[0]
        obs = bench.observe(job, expected, (tag, status), bench.slot_range(job))
        model_errors = check_job(expected, obs)
        row = {
            "seed": seed, "m": job.m, "users": job.users, "snr_db": round(snr, 2), "power": job.power,
            "iters": job.iters, "rounds": job.rounds, "warm": job.warm, "status": status,
            "cycles": irq_cycle - pushed, "model_errors": model_errors,
        }

        if status & 0xF != um.ST_OK or obs.v_image is None:
            row["error"] = f"status {status:#010x}, no emitted V to rate"
            rows.append(row)
            save(rows)
            continue

        # the float64 run from the same start, for the iterations that produced the emitted V
        desc = expected.desc
        v_block = bf.image_matrix(obs.v_image, desc.n_layers, desc.m).T
        record_mu = bf.wide_value(obs.record[2])
        count = wf.record_iterations(status, obs.record[3], STOP_BITS)
        start = wf.start(expected.h, desc.users, desc.power, job.v_warm if desc.warm else None)
        reference = wf.wmmse(expected.h, desc.users, desc.alpha, desc.sigma2, desc.power, start, count,
                             desc.rounds, stop_rules=False)
        own = wf.wmmse(expected.h, desc.users, desc.alpha, desc.sigma2, desc.power, start, desc.iters,
                       desc.rounds, threshold=desc.threshold)
        wsr_block = um.sum_rate(expected.h, v_block, desc.users, desc.alpha, desc.sigma2)
        wsr_ref = um.sum_rate(expected.h, reference.v, desc.users, desc.alpha, desc.sigma2)
        row.update(count=count, mu_ref=reference.mu, ref_stop=reference.stop, own_stop=own.stop,
                   own_count=own.iterations)
        p_block = um.power(v_block)
        row.update(wsr_block=wsr_block, wsr_ref=wsr_ref, deviation=(wsr_block - wsr_ref) / wsr_ref,
                   mu=record_mu, power_ratio=p_block / desc.power, seconds=round(time.monotonic() - began, 1))

        if p_block > desc.power * POWER_CEILING:
            power_faults.append(f"seed {seed}: power {p_block / desc.power:.6f} P above P(1 + 2^-8)")
        if record_mu > 0.0 and p_block < POWER_FLOOR * desc.power:
            power_faults.append(f"seed {seed}: power {p_block / desc.power:.6f} P below 0.97 P, mu {record_mu:.4g}")
        rows.append(row)
        bench.log.info("seed %d %s: WSR %.5g reference %.5g (%+.2f%%), power %.4f P, %d cycles",
                       seed, describe(job, expected), wsr_block, wsr_ref, 100.0 * row["deviation"],
                       row["power_ratio"], row["cycles"])
        if model_errors:
            bench.log.warning("seed %d differs from the model:\n    %s", seed, "\n    ".join(model_errors))
        save(rows)

    bench.assert_clean()
    assert not power_faults, "power target missed:\n" + "\n".join(power_faults)
