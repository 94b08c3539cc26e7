import argparse
import json
import sys
from collections import Counter

import ust_model as um
from accuracy_cases import MASTER_SEED

TOLERANCE = 0.02
PASS_RATE = 0.95

STOPS = (
    (um.BIT_NONMONOTONE, "NONMONOTONE"),
    (um.BIT_CONVERGED, "CONVERGED"),
    (um.BIT_SEARCH_FAIL, "SEARCH_FAIL"),
)
FLAGS = (
    (um.BIT_MU0_INFEASIBLE, "MU0_INFEASIBLE"),
    (um.BIT_NUMERIC, "NUMERIC"),
    (um.BIT_START_V, "START_V"),
)


# stopping rule of a completed job, the iteration limit when no stop bit is set
def stop_of(status):
    return next((name for bit, name in STOPS if status & bit), "limit")


def decode(status):
    names = [stop_of(status)] + [name for bit, name in FLAGS if status & bit]
    return ", ".join(names)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, required=True)
    parser.add_argument("--seconds", type=int, default=None)
    parser.add_argument("files", nargs="*")
    args = parser.parse_args()

    rows = []
    for path in args.files:
        try:
            with open(path) as src:
                rows += json.load(src)
        except (OSError, ValueError) as err:
            print(f"accuracy: cannot read {path}: {err}")
    by_seed = {row["seed"]: row for row in rows}
    missing = [seed for seed in range(args.jobs) if seed not in by_seed]

    misses = []
    miss_rows = []
    model_diffs = []
    for seed in sorted(by_seed):
        row = by_seed[seed]
        users = ",".join(f"{n}/{d}" for n, d in row["users"])
        label = (f"seed {seed:3d} M {row['m']:2d} users(N/d) {users} SNR {row['snr_db']:+.1f} dB "
                 f"I {row['iters']} R {row['rounds']} {'warm' if row['warm'] else 'mf'}")
        if row.get("model_errors"):
            model_diffs.append(f"{label}: {'; '.join(row['model_errors'])}")
        if "error" in row:
            misses.append(f"{label}: {row['error']}")
        elif abs(row["deviation"]) > TOLERANCE:
            misses.append(f"{label}: WSR {row['wsr_block']:.5g}, reference {row['wsr_ref']:.5g} "
                          f"({100.0 * row['deviation']:+.2f}%), {row['count']} iteration(s), "
                          f"mu {row['mu']:.4g} against {row['mu_ref']:.4g}, status {row['status']:#010x} "
                          f"({decode(row['status'])})")
            miss_rows.append(row)

    rated = len(by_seed)
    passed = rated - len(misses)
    print(f"accuracy: {rated} of {args.jobs} configurations run, drawn from master seed {MASTER_SEED:#x}")
    if misses:
        print("accuracy: misses (emitted V rated in float64 against the reference WMMSE)")
        for line in misses:
            print("  " + line)
        if miss_rows:
            stops = Counter(stop_of(row["status"]) for row in miss_rows)
            rounds = Counter(row["rounds"] for row in miss_rows)
            mu0 = sum(1 for row in miss_rows if row["status"] & um.BIT_MU0_INFEASIBLE)
            mu0_all = sum(1 for row in by_seed.values() if row["status"] & um.BIT_MU0_INFEASIBLE)
            by_stop = ", ".join(f"{name} {n}" for name, n in sorted(stops.items()))
            by_rounds = ", ".join(f"R = {r}: {n}" for r, n in sorted(rounds.items()))
            print(f"accuracy: rated misses by stop: {by_stop}; by rounds: {by_rounds}")
            print(f"accuracy: MU0_INFEASIBLE in {mu0} of {len(miss_rows)} rated misses "
                  f"and {mu0_all} of {rated} jobs")
    if model_diffs:
        print(f"accuracy: {len(model_diffs)} job(s) differ from the reference model beyond its tolerances")
        for line in model_diffs:
            print("  " + line)
    # the float64 run follows the block's count; its own stopping rules are a diagnostic only
    stopped = [row for row in by_seed.values() if "count" in row and row["own_count"] != row["count"]]
    failed = [row for row in by_seed.values() if row.get("ref_stop") == "search_fail"]
    if stopped:
        seeds = ", ".join(str(row["seed"]) for row in sorted(stopped, key=lambda row: row["seed"]))
        print(f"accuracy: the float64 run would stop elsewhere by its own rules in {len(stopped)} job(s): "
              f"seeds {seeds}")
    if failed:
        seeds = ", ".join(str(row["seed"]) for row in sorted(failed, key=lambda row: row["seed"]))
        print(f"accuracy: the float64 run ended on a failed search in {len(failed)} job(s): seeds {seeds}")
    rate = passed / args.jobs
    print(f"accuracy: {passed} of {args.jobs} within 2% ({100.0 * rate:.1f}%), target 95%")
    rated_rows = [row for row in by_seed.values() if "deviation" in row]
    if rated_rows:
        worst = max(rated_rows, key=lambda row: abs(row["deviation"]))
        print(f"accuracy: worst deviation {100.0 * worst['deviation']:+.2f}% (seed {worst['seed']})")
    active = [row["power_ratio"] for row in rated_rows if row["mu"] > 0.0]
    if active:
        print(f"accuracy: power {min(active):.5f} P to {max(active):.5f} P over the {len(active)} jobs "
              f"that ended with mu > 0")
    if args.seconds is not None:
        print(f"accuracy: run time {args.seconds} s")
    if missing:
        print(f"accuracy: {len(missing)} configuration(s) not run, first seeds {missing[:10]}")
    return 0 if rate >= PASS_RATE and not missing else 1


if __name__ == "__main__":
    sys.exit(main())
