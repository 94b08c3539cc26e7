import struct
from types import SimpleNamespace

BUILDS = {
    "large": SimpleNamespace(m_max=64, l_max=16, k_max=16, n_max=64, lanes=32, axi_bytes=32, build_id=0x4C),
    "small": SimpleNamespace(m_max=32, l_max=8, k_max=8, n_max=32, lanes=8, axi_bytes=16, build_id=0x53),
}

REG = {
    "ID": 0x000,
    "BUILD": 0x004,
    "BUILD2": 0x008,
    "CTRL": 0x010,
    "STATUS": 0x014,
    "PUSH": 0x018,
    "QLEVEL": 0x01C,
    "COMP_STATUS": 0x020,
    "COMP_POP": 0x024,
    "IRQ_EN": 0x028,
    "IRQ_STATUS": 0x02C,
    "ERROR": 0x030,
}

DCMD = {"DESC": 0, "LOAD_H": 1, "LOAD_V": 2, "STORE_V": 3, "RECORD": 4}
CMD_NAMES = {value: name for name, value in DCMD.items()}
MOP = {"HV": 0, "G": 1, "GRAM": 2, "VX": 3, "MF": 4, "SCALE": 5, "RESCALE": 6}
PH = {
    "IDLE": 0,
    "DESC": 1,
    "LOAD": 2,
    "START": 3,
    "HV": 4,
    "G": 5,
    "GRAM": 6,
    "SEARCH": 7,
    "VX": 8,
    "SCALE": 9,
    "STORE": 10,
    "RECORD": 11,
}

ST_OK = 0
ST_REJECTED = 1
ST_DESC_ERROR = 2
ST_READ_ERROR = 3
ST_WRITE_ERROR = 4

NUMERIC = 1 << 16
NONMONOTONE = 1 << 17
CONVERGED = 1 << 18
MU0_INFEASIBLE = 1 << 19
START_V = 1 << 20
SEARCH_FAIL = 1 << 21

EXP_MASK = 0x7F800000


def wide(x):
    return struct.unpack("<I", struct.pack("<f", x))[0]


def f32(x):
    return struct.unpack("<f", struct.pack("<f", x))[0]


def from_wide(v):
    return struct.unpack("<f", struct.pack("<I", v))[0]


def pos_finite(v):
    exp = (v >> 23) & 0xFF
    return (v >> 31) == 0 and 1 <= exp <= 254


class Job:
    def __init__(
        self,
        tag,
        index,
        m=8,
        users=((2, 1), (2, 2)),
        k=None,
        iters=2,
        rounds=4,
        warm=False,
        power=1.0,
        power_raw=None,
        thr=0.0,
        thr_raw=None,
        alpha=None,
        sigma=None,
        sigma_raw=None,
        h_off=0,
        vin_off=0,
        vout_off=0,
        rec_off=0,
        wsr=None,
        numeric=None,
        search=None,
        scale_over=None,
        scale_split=(),
        faults=(),
        user_flags=None,
        dma_delay=None,
    ):
        self.tag = tag
        base = 0x0010_0000 + index * 0x0001_0000
        self.desc_addr = base
        self.h_addr = base + 0x1000 + h_off
        self.vin_addr = base + 0x4000 + vin_off
        self.vout_addr = base + 0x8000 + vout_off
        self.rec_addr = base + 0xC000 + rec_off
        self.m = m
        self.k = len(users) if k is None else k
        self.users = []
        for index_k, (nrx, nstr) in enumerate(users):
            a = alpha[index_k] if alpha is not None and index_k < len(alpha) else 1.0 + 0.5 * index_k
            s = sigma[index_k] if sigma is not None and index_k < len(sigma) else 0.25 * (index_k + 1)
            self.users.append((nrx, nstr, a, s))
        self.sigma_raw = sigma_raw
        self.iters = iters
        self.rounds = rounds
        self.warm = int(warm)
        self.power_word = wide(power) if power_raw is None else power_raw
        self.thr_word = wide(thr) if thr_raw is None else thr_raw
        self.wsr = list(wsr) if wsr is not None else [1.0 + 0.5 * i for i in range(8)]
        self.wsr += [self.wsr[-1] + 1.0 + i for i in range(8)]
        self.numeric = list(numeric or ()) + [0] * 8
        default = [(0.125 * (i + 1), 0, 0) for i in range(8)]
        given = list(search or ())
        self.search = given + default[len(given):]
        self.scale_over = dict(scale_over or {})
        # scale checks whose factor comes in two parts, for a second RESCALE pass
        self.scale_split = set(scale_split)
        self.faults = set(faults)
        self.user_flags = dict(user_flags or {})
        self.dma_delay = dict(dma_delay or {})
        self.search_index = 0
        self.scale_index = 0
        self.search_delay = None

    def words(self):
        w = [0x5A5A0000 + i for i in range(80)]
        w[0] = (
            (self.m & 0x7F)
            | (self.k & 0x1F) << 8
            | (self.iters & 0xF) << 16
            | (self.rounds & 0xF) << 20
            | self.warm << 24
            | 0x80
            | 0xE000
            | 0xFE000000
        )
        w[1] = (self.tag & 0xFFFF) | 0xABCD0000
        w[2] = self.power_word
        w[3] = self.thr_word
        w[4] = self.h_addr
        w[5] = self.vin_addr
        w[6] = self.vout_addr
        w[7] = self.rec_addr
        for k in range(16):
            if k < len(self.users):
                nrx, nstr, a, s = self.users[k]
                w[16 + 4 * k] = (nrx & 0x7) | (nstr & 0x3) << 8 | 0xFFFFFC00 | 0xF8
                w[17 + 4 * k] = wide(a)
                w[18 + 4 * k] = wide(s)
                if self.sigma_raw is not None and k < len(self.sigma_raw):
                    w[18 + 4 * k] = self.sigma_raw[k]
            else:
                # entries past K hold values that break every per-user rule
                w[16 + 4 * k] = 0
                w[17 + 4 * k] = 0xFFFFFFFF
                w[18 + 4 * k] = 0
        return w

    def thr_value(self):
        if (self.thr_word >> 23) & 0xFF == 0:
            return 0.0
        return from_wide(self.thr_word)

    def reason(self, b):
        w = self.words()
        m = w[0] & 0x7F
        k = (w[0] >> 8) & 0x1F
        iters = (w[0] >> 16) & 0xF
        rounds = (w[0] >> 20) & 0xF
        warm = (w[0] >> 24) & 1
        if not 4 <= m <= b.m_max:
            return 1
        if not 1 <= k <= b.k_max:
            return 2
        users = [(w[16 + 4 * i] & 7, (w[16 + 4 * i] >> 8) & 3, w[17 + 4 * i], w[18 + 4 * i]) for i in range(k)]
        if any(not 1 <= n <= 4 for n, _, _, _ in users):
            return 3
        if any(not 1 <= d <= min(2, n) for n, d, _, _ in users):
            return 4
        layers = sum(d for _, d, _, _ in users)
        if layers > m or layers > b.l_max:
            return 5
        if not 1 <= iters <= 8:
            return 7
        if not 1 <= rounds <= 10:
            return 8
        if not pos_finite(w[2]):
            return 9
        if not all(pos_finite(a) for _, _, a, _ in users):
            return 10
        if not all(pos_finite(s) for _, _, _, s in users):
            return 11
        if (w[3] >> 23) & 0xFF != 0 and not pos_finite(w[3]):
            return 12
        if w[4] & 63:
            return 13
        if w[6] & 63 or (warm and w[5] & 63):
            return 14
        if w[7] & 63:
            return 15
        return 0

    # answers of the emulated units
    def reset_counters(self):
        self.search_index = 0
        self.scale_index = 0

    def user_result(self, it):
        """WSR of iteration it and the flags of ust_user, by the stopping rules."""
        w = f32(self.wsr[it - 1])
        numeric = self.numeric[it - 1]
        if it in self.user_flags:
            guard, conv = self.user_flags[it]
            return w, guard, conv, numeric
        if it == 1:
            return w, 0, 0, numeric
        prev = f32(self.wsr[it - 2])
        guard = int(w < prev * (1 - 2**-10))
        thr = self.thr_value()
        conv = int(thr != 0 and (w - prev) <= thr * prev)
        return w, guard, conv, numeric

    def search_at(self, it):
        return self.search[it - 1]

    def search_result(self):
        self.search_index += 1
        return self.search_at(self.search_index)

    def scale_value(self, index):
        return 0.5 + index / 16

    def scale_second(self, index):
        return 0.75 + index / 32 if index in self.scale_split else 1.0

    def scale_result(self, force):
        """Run flag, both factors and the split flag of the next scale check."""
        index = self.scale_index
        self.scale_index += 1
        run = int(force or self.scale_over.get(index, False))
        return run, self.scale_value(index), self.scale_second(index), int(index in self.scale_split)

    def scale_passes(self, index, force):
        """Factors of the RESCALE passes that a scale check asks for, none without a pass."""
        if not (force or self.scale_over.get(index, False)):
            return []
        if index in self.scale_split:
            return [self.scale_value(index), self.scale_second(index)]
        return [self.scale_value(index)]


def irq_levels(cycles, enable, status, writes, completions):
    """irq in each of the cycles by the interface rule, from IRQ_EN[0] and IRQ_STATUS[0] in the first
    of them. writes holds (cycle it acts in, register, value). A write or a completion changes its
    register from the next cycle, and a completion wins over a write of one to IRQ_STATUS[0]."""
    levels = {}
    for cycle in cycles:
        levels[cycle] = enable & status
        for acts, name, value in writes:
            if acts == cycle and name == "IRQ_EN":
                enable = value & 1
            elif acts == cycle and name == "IRQ_STATUS":
                status &= ~value & 1
        if cycle in completions:
            status = 1
    return levels


def record(status, tag, mu_word, count, wsrs):
    words = [status, tag & 0xFFFF, mu_word, count] + [wide(x) for x in wsrs]
    return words + [0] * (16 - len(words))


def expect_job(job, b):
    """Commands (with phase), record words and completion {tag, status} of one job."""
    ev = [("dma", DCMD["DESC"], job.desc_addr, None, PH["DESC"])]
    tag = job.tag & 0xFFFF
    if "DESC" in job.faults:
        return ev, None, (0, ST_DESC_ERROR)

    def retire(status, count=0, mu_word=0, wsrs=(), flags=0):
        rec = record(status, tag, mu_word, count, wsrs)
        ev.append(("dma", DCMD["RECORD"], job.rec_addr, None, PH["RECORD"]))
        if "RECORD" in job.faults:
            status = ST_WRITE_ERROR | flags
        return ev, rec, (tag, status)

    reason = job.reason(b)
    if reason:
        status = ST_REJECTED | reason << 8
        if job.rec_addr % 64:
            return ev, None, (tag, status)
        return retire(status)

    ev.append(("dma", DCMD["LOAD_H"], job.h_addr, 0, PH["LOAD"]))
    if "LOAD_H" in job.faults:
        return retire(ST_READ_ERROR)
    if job.warm:
        ev.append(("clr", 0, PH["LOAD"]))
        ev.append(("dma", DCMD["LOAD_V"], job.vin_addr, 0, PH["LOAD"]))
        if "LOAD_V" in job.faults:
            return retire(ST_READ_ERROR)
        ev.append(("clr", 0, PH["START"]))
        ev.append(("mac", MOP["SCALE"], None, 0, wide(1.0), PH["START"]))
        force = 0
    else:
        ev.append(("clr", 0, PH["START"]))
        ev.append(("mac", MOP["MF"], 0, 0, None, PH["START"]))
        force = 1
    ev.append(("scale", force, PH["START"]))
    for factor in job.scale_passes(0, force):
        ev.append(("clr", 0, PH["START"]))
        ev.append(("mac", MOP["RESCALE"], None, 0, wide(factor), PH["START"]))

    # V_j lives in a buffer with the mu that produced it
    history = {1: (0, 0.0, True)}
    cur = 0
    flags = 0
    wsrs = []
    emit = job.iters + 1
    for it in range(1, job.iters + 1):
        ev.append(("mac", MOP["HV"], 0, cur, None, PH["HV"]))
        ev.append(("user", it, PH["HV"]))
        w, guard, conv, numeric = job.user_result(it)
        if numeric:
            flags |= NUMERIC
        if it >= 2 and guard:
            flags |= NONMONOTONE
            emit = it - 1
            break
        wsrs.append(w)
        if it >= 2 and conv and job.thr_value() != 0:
            flags |= CONVERGED
            emit = it
            break
        ev.append(("mac", MOP["G"], 0, None, None, PH["G"]))
        ev.append(("mac", MOP["GRAM"], None, None, None, PH["GRAM"]))
        ev.append(("pwr", PH["SEARCH"]))
        mu, mu0, fail = job.search_at(it)
        if mu0:
            flags |= MU0_INFEASIBLE
        if fail:
            flags |= SEARCH_FAIL
            emit = it
            break
        nxt = 1 - cur
        ev.append(("clr", nxt, PH["VX"]))
        ev.append(("mac", MOP["VX"], None, nxt, None, PH["VX"]))
        force = int(wide(mu) & EXP_MASK != 0)
        ev.append(("scale", force, PH["SCALE"]))
        for factor in job.scale_passes(it, force):
            ev.append(("clr", nxt, PH["SCALE"]))
            ev.append(("mac", MOP["RESCALE"], None, nxt, wide(factor), PH["SCALE"]))
        history[it + 1] = (nxt, mu, False)
        cur = nxt

    buf, mu, start = history[emit]
    mu_word = 0 if start else wide(mu)
    if start:
        flags |= START_V
    ev.append(("dma", DCMD["STORE_V"], job.vout_addr, buf, PH["STORE"]))
    code = ST_WRITE_ERROR if "STORE_V" in job.faults else ST_OK
    return retire(code | flags, len(wsrs), mu_word, wsrs, flags)
