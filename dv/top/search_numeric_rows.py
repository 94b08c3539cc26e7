# prints NUMERIC_ROWS of test_closure.py, run in dv/top with dv/model on PYTHONPATH

import itertools
import sys

import numpy as np

from test_closure import cadd, cmul, rsqrt_choices, wide

LAYERS = 4
ORDERS = [list(order) for order in itertools.permutations(range(LAYERS))]


# largest second pivot of [[R00, R10*], [R10, R11]] under unit noise over every order of the
# terms, both places of the noise and every reciprocal square root within 2 ulp, over R11
def second_pivot(rows):
    highest = -np.inf
    for order in ORDERS:
        for noise_first in (True, False):
            r_prime = {}
            for a, b in ((0, 0), (1, 0), (1, 1)):
                acc = complex(1.0) if a == b and noise_first else 0j
                for j in order:
                    acc = cadd(acc, cmul(rows[a, j], rows[b, j].conjugate()))
                if a == b and not noise_first:
                    acc = cadd(acc, 1.0)
                r_prime[a, b] = acc
            for scale in rsqrt_choices(r_prime[0, 0].real):
                low = cmul(r_prime[1, 0], complex(scale))
                pivot = wide(r_prime[1, 1].real - wide(wide(low.real**2) + wide(low.imag**2)))
                highest = max(highest, pivot)
    return highest / r_prime[1, 1].real


def main(seed=7, steps=800):
    rng = np.random.default_rng(seed)
    real = np.zeros((2, LAYERS), dtype=np.int64)
    imag = np.zeros((2, LAYERS), dtype=np.int64)
    real[0] = rng.integers(8192, 32767, LAYERS) * rng.choice([-1, 1], LAYERS)
    ratio = rng.uniform(0.55, 0.95)
    imag[0] = rng.integers(8192, 32767, LAYERS) * rng.choice([-1, 1], LAYERS)
    real[1] = np.rint(ratio * real[0])
    imag[1] = np.rint(ratio * imag[0])

    # one integer moved at a time, kept when the pivot does not rise
    best = second_pivot(real + 1j * imag)
    parts = [real[0], imag[0], real[1], imag[1]]
    for _ in range(steps):
        part = parts[rng.integers(len(parts))]
        j = rng.integers(LAYERS)
        step = rng.choice([-3, -2, -1, 1, 2, 3])
        part[j] += step
        pivot = second_pivot(real + 1j * imag)
        if pivot <= best:
            best = pivot
        else:
            part[j] -= step

    print(f"# second pivot at most {best:.4g} R'[1, 1]")
    for row in real + 1j * imag:
        print("    [" + ", ".join(f"{int(z.real)}{int(z.imag):+d}j" for z in row) + "],")


if __name__ == "__main__":
    main(*(int(arg) for arg in sys.argv[1:]))
