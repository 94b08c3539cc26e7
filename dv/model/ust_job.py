import struct
from dataclasses import dataclass, field

import numpy as np

import bf
from ust_model import DESC_WORDS, USER_BASE, USER_WORDS

SLOT_BYTES = 0x10000
H_OFFSET = 0x400
V_IN_OFFSET = 0x4800
V_OUT_OFFSET = 0x6000
REC_OFFSET = 0x7400


# A job as software would write it: descriptor fields, the channel and the warm V
@dataclass
class Job:

    m: int
    users: list
    alpha: list
    sigma2: list
    power: float
    h: np.ndarray
    iters: int = 4
    rounds: int = 6
    threshold: float = 0.0
    warm: bool = False
    v_warm: np.ndarray = None
    tag: int = 0
    base: int = 0
    word_overrides: dict = field(default_factory=dict)
    addr_overrides: dict = field(default_factory=dict)

    @property
    def desc_addr(self):
        return self.addr_overrides.get("desc", self.base)

    @property
    def h_addr(self):
        return self.addr_overrides.get("h", self.base + H_OFFSET)

    @property
    def v_in_addr(self):
        return self.addr_overrides.get("v_in", self.base + V_IN_OFFSET)

    @property
    def v_out_addr(self):
        return self.addr_overrides.get("v_out", self.base + V_OUT_OFFSET)

    @property
    def rec_addr(self):
        return self.addr_overrides.get("rec", self.base + REC_OFFSET)

    def desc_words(self):
        words = [0] * DESC_WORDS
        words[0] = (
            (self.m & 0x7F)
            | ((len(self.users) & 0x1F) << 8)
            | ((self.iters & 0xF) << 16)
            | ((self.rounds & 0xF) << 20)
            | (int(self.warm) << 24)
        )
        words[1] = self.tag & 0xFFFF
        words[2] = bf.wide_bits(self.power)
        words[3] = bf.wide_bits(self.threshold)
        words[4] = self.h_addr
        words[5] = self.v_in_addr
        words[6] = self.v_out_addr
        words[7] = self.rec_addr
        for k, (n, d) in enumerate(self.users[:16]):
            base = USER_BASE + USER_WORDS * k
            words[base] = (n & 0x7) | ((d & 0x3) << 8)
            words[base + 1] = bf.wide_bits(self.alpha[k])
            words[base + 2] = bf.wide_bits(self.sigma2[k])
        for idx, value in self.word_overrides.items():
            words[idx] = value & 0xFFFFFFFF
        return words

    # (address, bytes) blocks that software writes before the push
    def images(self):
        blocks = [(self.desc_addr, struct.pack(f"<{DESC_WORDS}I", *self.desc_words()))]
        if self.h is not None and self.h.size:
            blocks.append((self.h_addr, bf.matrix_image(self.h)))
        if self.warm and self.v_warm is not None:
            blocks.append((self.v_in_addr, bf.matrix_image(self.v_warm.T)))
        return blocks


def cgauss(rng, shape):
    return (rng.standard_normal(shape) + 1j * rng.standard_normal(shape)) / np.sqrt(2.0)


# gaussian channels with the user gains spread evenly over spread_db
def random_job(rng, m, users, snr_db=10.0, spread_db=0.0, power=1.0, warm=False, iters=4,
               rounds=6, threshold=0.0, tag=0, base=0, h=None):
    k = len(users)
    n_rows = sum(n for n, _ in users)
    gains_db = np.linspace(0.0, -spread_db, k) if k > 1 else np.zeros(1)
    if h is None:
        h = np.zeros((n_rows, m), dtype=np.complex128)
        r0 = 0
        for (n, _), g in zip(users, gains_db):
            h[r0:r0 + n, :] = 10.0 ** (g / 20.0) * cgauss(rng, (n, m))
            r0 += n
    # quantize to what the block-floating layout carries
    h = bf.image_matrix(bf.matrix_image(h), n_rows, m)
    sigma2 = [float(bf.wide(power / 10.0 ** (snr_db / 10.0)))] * k
    alpha = [float(bf.wide(a)) for a in rng.uniform(0.5, 2.0, k)]
    layers = sum(d for _, d in users)
    v_warm = None
    if warm:
        v_warm = cgauss(rng, (m, layers)) * np.sqrt(power / (m * layers)) * rng.uniform(0.3, 3.0)
        v_warm = bf.image_matrix(bf.matrix_image(v_warm.T), layers, m).T
    return Job(m=m, users=list(users), alpha=alpha, sigma2=sigma2, power=float(bf.wide(power)), h=h,
               iters=iters, rounds=rounds, threshold=float(bf.wide(threshold)), warm=warm,
               v_warm=v_warm, tag=tag, base=base)


# byte memory for the model alone, filled from job images
class DictMemory:

    def __init__(self):
        self.data = {}

    def write(self, addr, data):
        for i, b in enumerate(data):
            self.data[addr + i] = b

    def read(self, addr, length):
        return bytes(self.data.get(addr + i, 0) for i in range(length))

    def load(self, job):
        for addr, data in job.images():
            self.write(addr, data)
