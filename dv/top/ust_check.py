import heapq
from dataclasses import dataclass, field

import numpy as np

import bf
import ust_model as um

POWER_CEILING = 1.0 + 2.0**-8
POWER_FLOOR = 0.97
WSR_FALL = 1e-3
WSR_TOL = 0.01
MU_TOL = 0.05
V_TOL = 0.05
COLUMN_TOL = 0.05
COLUMN_FLOOR = 2.0**-8
BRANCH_LIMIT = 256
FLIPPABLE = ("pivot", "norm", "power")

STOP_BITS = {
    "nonmonotone": um.BIT_NONMONOTONE,
    "converged": um.BIT_CONVERGED,
    "search_fail": um.BIT_SEARCH_FAIL,
}
FREE_BITS = um.BIT_NUMERIC | um.BIT_MU0_INFEASIBLE | um.BIT_SEARCH_FAIL


# what the block did for one job, as seen at its ports
@dataclass
class Observed:

    completion: tuple
    record: list = None
    v_image: bytes = None
    written: set = field(default_factory=set)
    cycles: int = None
    branch: list = field(default_factory=list)


def stop_of(status):
    kinds = [name for name, bit in STOP_BITS.items() if status & bit]
    if not kinds:
        return "limit", []
    return kinds[0], kinds[1:]


# a nonzero value against a zero one is never within a relative tolerance
def rel_err(a, b):
    if b == 0:
        return 0.0 if a == 0 else np.inf
    return abs(a - b) / abs(b)


# strict_bits names the bits of NUMERIC, MU0_INFEASIBLE and SEARCH_FAIL that a directed
# case targets, which are then compared exactly. When the model's own run does not match, the
# branches of its open decisions are tried, best first, and the matched one is left in obs.branch.
# With compare_mu false the reported mu is left out of every comparison and the rest is checked.
def check_job(expected, obs, strict_bits=0, branch_limit=BRANCH_LIMIT, compare_mu=True):
    errors, seen = exact_checks(expected, obs)
    if errors or seen is None:
        return errors
    errors = branch_checks(expected, obs, seen, strict_bits, compare_mu)
    if not errors or expected.rerun is None or not expected.open_decisions:
        return errors

    frontier = []
    runs = 0
    order = 0

    def push(branch):
        nonlocal order
        heapq.heappush(frontier, (-matched_prefix(branch, seen), len(branch.flips), order, branch))
        order += 1

    push(expected)
    closest = None
    while frontier and runs < branch_limit:
        _, _, _, parent = heapq.heappop(frontier)
        for decision in children(parent, seen):
            if runs >= branch_limit:
                break
            branch = parent.rerun(parent.flips | {decision.key})
            runs += 1
            branch_errors = branch_checks(branch, obs, seen, strict_bits, compare_mu)
            if not branch_errors:
                obs.branch = [d for d in branch.open_decisions if d.key in branch.flips]
                return []
            if closest is None or len(branch_errors) < len(closest[1]):
                closest = (branch, branch_errors)
            push(branch)
    searched = "every branch" if not frontier and runs < branch_limit else f"the first {runs} branches"
    errors.append(f"{len(expected.open_decisions)} open decisions in the model's run, and none of "
                  f"{searched} matches; first: {expected.open_decisions[0]}")
    if closest is not None:
        branch, branch_errors = closest
        flipped = "; ".join(str(d) for d in branch.open_decisions if d.key in branch.flips)
        errors.append(f"closest branch, through {flipped}, differs in: {' / '.join(branch_errors)}")
    return errors


# what does not depend on the branch: completion, record format, footprint and the invariants
def exact_checks(expected, obs):
    errors = []
    desc = expected.desc
    tag, status = obs.completion
    code = status & 0xF
    reason = (status >> 8) & 0xFF

    # exact fields
    if tag != expected.tag:
        errors.append(f"completion tag {tag:#x}, expected {expected.tag:#x}")
    if code != expected.code:
        errors.append(f"status code {code}, expected {expected.code}")
    if reason != expected.reason:
        errors.append(f"reason {reason}, expected {expected.reason}")
    if status & 0xFFC000F0:
        errors.append(f"undefined status bits set in {status:#010x}")
    want_written = expected.footprint()
    if obs.written != want_written:
        extra = sorted(obs.written - want_written)
        missing = sorted(want_written - obs.written)
        errors.append(
            f"write footprint: {len(extra)} bytes outside (first {[hex(a) for a in extra[:4]]}), "
            f"{len(missing)} expected bytes unwritten (first {[hex(a) for a in missing[:4]]})"
        )
    if not expected.record_written or expected.rec_failed:
        if expected.code in (um.ST_REJECTED, um.ST_DESC_ERROR) and status != expected.status:
            errors.append(f"status {status:#010x}, expected {expected.status:#010x}")
        return errors, None
    rec = obs.record
    if rec is None:
        errors.append("record not read back")
        return errors, None
    if rec[0] != status:
        errors.append(f"record status {rec[0]:#010x} differs from completion status {status:#010x}")
    if rec[1] != expected.tag:
        errors.append(f"record tag word {rec[1]:#x}, expected {expected.tag:#x}")
    n = rec[3]
    if n & ~0xF:
        errors.append(f"record word 3 {n:#x} has bits above n")
    n &= 0xF
    if any(rec[w] for w in range(4 + min(n, 8), 16)):
        errors.append(f"record words past WSR_{n} not zero: {[hex(w) for w in rec[4 + min(n, 8):]]}")
    if expected.code not in (um.ST_OK, um.ST_WRITE_ERROR):
        if rec != expected.record_words:
            errors.append(f"record {[hex(w) for w in rec]}, expected {[hex(w) for w in expected.record_words]}")
        return errors, None
    if code != expected.code:
        return errors, None

    # invariants on the block's own results
    budget = desc.power
    seen = {
        "status": status,
        "n": n,
        "mu": bf.wide_value(rec[2]),
        "wsr": [bf.wide_value(w) for w in rec[4: 4 + n]],
        "v": None,
    }
    if not expected.v_failed:
        seen["v"] = bf.image_matrix(obs.v_image, expected.v.shape[1], desc.m).T
        p_obs = um.power(seen["v"])
        if p_obs > budget * POWER_CEILING:
            errors.append(f"emitted power {p_obs:.6g} above P(1 + 2^-8), P = {budget:.6g}")
        if seen["mu"] > 0.0 and p_obs < POWER_FLOOR * budget:
            errors.append(f"emitted power {p_obs:.6g} below 0.97 P with mu = {seen['mu']:.6g}")
    wsr_obs = seen["wsr"]
    for j in range(1, len(wsr_obs)):
        if wsr_obs[j] < wsr_obs[j - 1] * (1.0 - WSR_FALL):
            errors.append(f"WSR_{j + 1} = {wsr_obs[j]:.6g} falls from WSR_{j} = {wsr_obs[j - 1]:.6g}")
    stop, more = stop_of(status)
    if more:
        errors.append(f"more than one stop bit in {status:#010x}")
    return errors, seen


# stop, n, WSR, mu and the emitted V against one branch of the model
def branch_checks(expected, obs, seen, strict_bits, compare_mu=True):
    errors = []
    status, n, mu_obs, wsr_obs, v_obs = seen["status"], seen["n"], seen["mu"], seen["wsr"], seen["v"]
    stop, _ = stop_of(status)
    emit = n + 1 if stop == "limit" else n
    allowed = expected.outcomes()
    if (n, stop, emit) not in allowed:
        errors.append(f"stop ({n}, {stop}) not among the model's {sorted(allowed)}")
        emit = None
    if emit is not None and bool(status & um.BIT_START_V) != (emit == 1):
        errors.append(f"START_V {bool(status & um.BIT_START_V)} with V_{emit} emitted")
    strict = strict_bits & FREE_BITS
    if (status ^ expected.status) & strict:
        errors.append(f"status bits {status & strict:#x}, expected {expected.status & strict:#x}")

    for j, value in enumerate(wsr_obs[: len(expected.wsr_all)]):
        want = expected.wsr_all[j]
        if rel_err(value, want) > WSR_TOL:
            errors.append(f"WSR_{j + 1} = {value:.6g}, model {want:.6g}")

    if emit is not None and emit <= len(expected.v_history):
        mu_want = expected.mus[emit - 1]
        if compare_mu and not (mu_obs == 0.0 and mu_want == 0.0) and rel_err(mu_obs, mu_want) > MU_TOL:
            if not power_flat(expected, emit, mu_obs, mu_want):
                errors.append(f"mu = {mu_obs:.6g}, model {mu_want:.6g} (V_{emit})")
        v_want = expected.v_history[emit - 1]
        if emit == expected.emit:
            v_want = expected.v_emitted()
        if v_obs is None:
            return errors
        dist = np.linalg.norm(v_obs - v_want)
        ref = np.linalg.norm(v_want)
        if dist > V_TOL * ref:
            errors.append(f"||V - V_model|| = {dist:.4g}, {dist / ref:.3%} of ||V_model|| (V_{emit})")
        errors += column_errors(v_obs, v_want, emit)
    return errors


# each column against its own model column, within COLUMN_TOL of that column's norm plus
# COLUMN_FLOOR of the norm of the whole V
def column_errors(v_obs, v_want, emit):
    ref = np.linalg.norm(v_want)
    dist = np.linalg.norm(v_obs - v_want, axis=0)
    own = np.linalg.norm(v_want, axis=0)
    allowed = COLUMN_TOL * own + COLUMN_FLOOR * ref
    errors = []
    for col in np.flatnonzero(dist > allowed):
        errors.append(f"column {col} of V_{emit}: ||v - v_model|| = {dist[col] / ref:.3%} of ||V_model||, "
                      f"allowed {allowed[col] / ref:.3%} (the column holds {(own[col] / ref) ** 2:.3%} of the power)")
    return errors


# mu is not determined where p moves by less than its rounding margin between the two values
def power_flat(expected, emit, mu_obs, mu_want):
    if emit < 2 or emit - 2 >= len(expected.iterations):
        return False
    fac = expected.iterations[emit - 2].factors
    if fac is None:
        return False
    budget = expected.desc.power
    at_obs = um.power_at(fac, mu_obs, budget)
    at_want = um.power_at(fac, mu_want, budget)
    if not (at_obs.feasible and at_want.feasible):
        return False
    return abs(at_obs.p - at_want.p) <= max(at_obs.p_margin, at_want.p_margin)


# leading reported rates that agree with a branch
def matched_prefix(branch, seen):
    count = 0
    for value, want in zip(seen["wsr"], branch.wsr_all):
        if rel_err(value, want) > WSR_TOL:
            break
        count += 1
    return count


# open decisions after the branch's last flip that can still change the first rate that differs:
# WSR_j rates the V made by the search of iteration j - 1
def children(branch, seen):
    opened = branch.open_decisions
    last = max((idx for idx, d in enumerate(opened) if d.key in branch.flips), default=-1)
    matched = matched_prefix(branch, seen)
    reach = matched if matched < len(seen["wsr"]) else branch.desc.iters
    return [d for d in opened[last + 1:] if d.key[2] in FLIPPABLE and d.key[0] <= reach]


def describe(job, expected):
    users = ",".join(f"{n}/{d}" for n, d in job.users)
    return (f"tag {job.tag:#06x} M {job.m} K {len(job.users)} users(N/d) {users} I {job.iters} R {job.rounds} "
            f"{'warm' if job.warm else 'mf'} P {job.power:.4g} t {job.threshold:.3g} "
            f"model status {expected.status:#010x} n {expected.n} mu {expected.mu:.6g}")


# the block's numbers beside the model's, for the log
def compare_line(expected, obs):
    rec = obs.record
    if rec is None or expected.code != um.ST_OK or (obs.completion[1] & 0xF) != um.ST_OK or expected.rec_failed:
        return "no numbers to compare"
    n = rec[3] & 0xF
    wsr_obs = [bf.wide_value(w) for w in rec[4: 4 + min(n, 8)]]
    emit = n + 1 if stop_of(obs.completion[1])[0] == "limit" else n
    v_obs = bf.image_matrix(obs.v_image, expected.v.shape[1], expected.desc.m).T
    text = (f"WSR {['%.5g' % w for w in wsr_obs]} model {['%.5g' % w for w in expected.wsr_all[:max(n, 1)]]}, "
            f"mu {bf.wide_value(rec[2]):.5g} model {expected.mu:.5g}, "
            f"power {um.power(v_obs) / expected.desc.power:.5f} P")
    if 1 <= emit <= len(expected.v_history):
        want = expected.v_history[emit - 1]
        ref = np.linalg.norm(want)
        allowed = COLUMN_TOL * np.linalg.norm(want, axis=0) + COLUMN_FLOOR * ref
        used = np.max(np.linalg.norm(v_obs - want, axis=0) / allowed)
        text += f", ||V - V_model|| {np.linalg.norm(v_obs - want) / ref:.2e} of ||V_model||"
        text += f", worst column at {used:.2f} of its allowance"
    return text
