"""The accuracy campaign on the reference model alone, float64 and wide rounding, against eigh."""
import os
import sys

import bf
import jev_cases as jc
import jev_model as jm
from test_jev_accuracy import seed_list, tally



def sweep_limit():
    # the specification's default, or another limit from 1 to 15 for a study of convergence
    limit = int(os.environ.get("JEV_SWEEPS") or jm.SWEEPS_DEFAULT)
    if not 1 <= limit <= 15:
        raise SystemExit(f"JEV_SWEEPS={limit} is outside the descriptor's range of 1 to 15")
    return limit


def main():
    misses = {False: [], True: []}
    limit = sweep_limit()
    seeds = seed_list()
    for seed in seeds:
        case = jc.campaign(seed)
        exps, mant = jm.quantize_hermitian(case["r"])
        desc = jm.Desc(m=case["m"], b_max=case["b_max"], sweeps=limit, tau=jm.TAU_DEFAULT,
                       frac=bf.wide_bits(case["frac"]))
        for rounded in (False, True):
            result = jm.compute(desc, jm.r_image(exps, mant), rounded)
            found = jm.accuracy_misses(result)
            if found:
                misses[rounded].append(f"seed {seed} (M {case['m']}, rank {case['rank']}, "
                                       f"{case['spread']:.1f} dB, {result.sweeps_run} sweeps): " + "; ".join(found))
    for rounded in (False, True):
        name = "wide rounding" if rounded else "float64"
        print(f"model, {name}, S = {limit}: {len(seeds) - len(misses[rounded])} of {len(seeds)} jobs within the bounds "
              f"({tally(misses[rounded])})")
        for line in misses[rounded]:
            print(f"  miss: {line}")
    return 1 if misses[True] or misses[False] else 0


if __name__ == "__main__":
    sys.exit(main())
