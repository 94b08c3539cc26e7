import numpy as np

import ust_job as uj

SNR_RANGE_DB = (-5.0, 30.0)
SPREAD_DB = 40.0
BUDGETS = (0.25, 1.0, 4.0, 64.0)
ITERATIONS = (1, 8)
ROUNDS = (1, 10)

# Every configuration is drawn from this fixed master seed and its own index. The value was set
# once before the first run over 1 to 8 iterations and must not be changed after seeing results.
MASTER_SEED = 0x55A7C3


def users_for(rng, layers):
    users = []
    total = 0
    while total < layers and len(users) < 16:
        n = int(rng.integers(1, 5))
        d = min(int(rng.integers(1, min(2, n) + 1)), layers - total)
        users.append((n, d))
        total += d
    return users


# the first two seeds pin the ends of the range, the rest are drawn
def job_for(seed, base=0):
    rng = np.random.default_rng([MASTER_SEED, seed])
    if seed == 0:
        m, layers = 4, 1
    elif seed == 1:
        m, layers = 64, 16
    else:
        m = int(rng.integers(4, 65))
        layers = int(rng.integers(1, min(16, m) + 1))
    users = users_for(rng, layers)
    snr = float(rng.uniform(*SNR_RANGE_DB))
    power = float(rng.choice(BUDGETS))
    warm = bool(rng.random() < 0.2)
    iters = int(rng.integers(ITERATIONS[0], ITERATIONS[1] + 1))
    rounds = int(rng.integers(ROUNDS[0], ROUNDS[1] + 1))
    spread = SPREAD_DB if len(users) > 1 else 0.0
    job = uj.random_job(rng, m, users, snr_db=snr, spread_db=spread, power=power, warm=warm,
                        iters=iters, rounds=rounds, tag=seed & 0xFFFF, base=base)
    return job, snr
