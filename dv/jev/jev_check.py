from dataclasses import dataclass, field

import numpy as np

import bf
import jev_model as jm
import ust_fp as fp

VALUE_TOL = 2.0**-14
ORTH_TOL = 2.0**-11
SUBSPACE_TOL = 2.0**-9
RATIO_TOL = 2.0**-20
CLUSTER = 2.0**-11
STATUS_BITS = jm.BIT_CONVERGED | jm.BIT_NOT_CONVERGED | jm.BIT_NOT_PSD | jm.BIT_RANK_DEFICIENT


@dataclass
class Observed:

    completion: tuple = None
    record: list = None
    eig_words: list = None
    vec_head: bytes = None
    vec_body: bytes = None
    written: set = field(default_factory=set)
    failed_areas: set = field(default_factory=set)


def signed32(word):
    return word - (1 << 32) if word >> 31 else word


def ulp(value):
    if value == 0:
        return 2.0**-149
    return 2.0 ** (np.floor(np.log2(abs(value))) - 23)


def decode_vectors(head, body, m, b_out):
    exps = [bf.signed_byte(b) for b in head[:b_out]]
    words = np.frombuffer(body[:4 * m * b_out], dtype="<u4").astype(np.int64).reshape(b_out, m) if b_out else \
        np.zeros((0, m), dtype=np.int64)
    re = words & 0xFFFF
    im = (words >> 16) & 0xFFFF
    re = np.where(re & 0x8000, re - 0x10000, re)
    im = np.where(im & 0x8000, im - 0x10000, im)
    vectors = np.zeros((m, b_out), dtype=np.complex128)
    for l in range(b_out):
        vectors[:, l] = bf.bf_value(re[l], im[l], exps[l])
    return exps, re, im, vectors


def footprint_bytes(expected):
    return {a for lo, hi in expected.footprint() for a in range(lo, hi)}


def check_job(exp, obs):
    """Errors of one job against the model's expectation and the specification's rules."""
    errors = []
    tag, status = obs.completion
    if tag != exp.comp_tag:
        errors.append(f"completion tag {tag:#x}, expected {exp.comp_tag:#x}")
    want = exp.comp_status
    if (status & 0xFFFF) != (want & 0xFFFF):
        errors.append(f"completion code and reason {status & 0xFFFF:#06x}, expected {want & 0xFFFF:#06x}")
    if status & ~(0xFFFF | STATUS_BITS) & 0xFFFFFFFF or status & 0xF0:
        errors.append(f"completion status {status:#010x} has bits outside the status fields")
    computed = exp.code in (jm.ST_OK, jm.ST_WRITE_ERROR)
    if not computed and status & STATUS_BITS:
        errors.append(f"status bits {status:#010x} on a job that never computed")
    if (status ^ want) & jm.BIT_NOT_PSD:
        errors.append(f"NOT_PSD is {status >> 18 & 1}, expected {want >> 18 & 1}")

    written = footprint_bytes(exp)
    if obs.written != written:
        extra = sorted(obs.written - written)
        missing = sorted(written - obs.written)
        errors.append(f"write footprint: {len(extra)} bytes written outside it"
                      f"{f' (first {extra[0]:#x})' if extra else ''}, {len(missing)} bytes of it not written"
                      f"{f' (first {missing[0]:#x})' if missing else ''}")

    record_ok = exp.record_written and exp.comp_status == exp.status
    if record_ok and obs.record is not None:
        rec = obs.record
        if rec[0] != status:
            errors.append(f"record status {rec[0]:#010x}, completion {status:#010x}")
        if rec[1] != exp.desc.tag & 0xFFFF:
            errors.append(f"record tag {rec[1]:#x}")
        if any(rec[8:]):
            errors.append(f"record words 8 to 15 not zero: {[hex(w) for w in rec[8:]]}")
        if not computed and any(rec[2:]):
            errors.append(f"record words 2 to 15 not zero on a job that never computed")
    if not computed:
        return errors
    errors += compute_checks(exp, obs, status)
    return errors


def compute_checks(exp, obs, status):
    errors = []
    d = exp.desc
    m = d.m
    tau = bf.wide_value(d.tau)
    converged = bool(status & jm.BIT_CONVERGED)
    if converged == bool(status & jm.BIT_NOT_CONVERGED):
        errors.append(f"status {status:#010x}: not exactly one of CONVERGED and NOT_CONVERGED")
    record_ok = exp.comp_status == exp.status and obs.record is not None
    rec = obs.record if record_ok else None

    # record fields
    if rec is not None:
        if signed32(rec[2]) != exp.e_max:
            errors.append(f"e_max {signed32(rec[2])}, expected {exp.e_max}")
        sweeps, rotations = rec[3], rec[4]
        if rec[3] >> 4 or rec[4] >> 11 or rec[6] >> 7:
            errors.append(f"record words 3, 4, 6 have bits above their fields: {rec[3]:#x} {rec[4]:#x} {rec[6]:#x}")
        if not 1 <= sweeps <= d.sweeps:
            errors.append(f"{sweeps} sweeps run with a limit of {d.sweeps}")
        if rotations > m * (m - 1) // 2:
            errors.append(f"{rotations} rotations in one sweep at M {m}")
        if (rotations == 0) != converged:
            errors.append(f"{rotations} rotations in the last sweep with status {status:#010x}")
        if rotations and sweeps != d.sweeps:
            errors.append(f"stopped after sweep {sweeps} of {d.sweeps} with {rotations} rotations")
        if not exp.open_sweeps:
            if (sweeps, rotations) != (exp.sweeps_run, exp.rotations):
                errors.append(f"sweeps {sweeps}, rotations {rotations}; model {exp.sweeps_run}, {exp.rotations}")
        ratio_word = rec[5]
        if fp.sign_of(ratio_word) or fp.is_sat(ratio_word):
            errors.append(f"ratio {ratio_word:#010x} negative or saturated")
        else:
            ratio = bf.wide_value(ratio_word)
            if ratio > 1 + RATIO_TOL:
                errors.append(f"ratio {ratio} above one")
            if converged and ratio > tau + RATIO_TOL:
                errors.append(f"ratio {ratio} above tau {tau} in a sweep that rotated nothing")
            if rotations and ratio < tau - RATIO_TOL:
                errors.append(f"ratio {ratio} below tau {tau} in a sweep that rotated {rotations} pairs")
            if sweeps == exp.sweeps_run and exp.ratio > 2.0**-10 and not exp.open_sweeps:
                if abs(ratio - exp.ratio) > 2.0**-8 * exp.ratio:
                    errors.append(f"ratio {ratio:.9g}, model {exp.ratio:.9g}")

    # eigenvalues
    values = None
    if obs.eig_words is not None and "val" not in obs.failed_areas:
        words = obs.eig_words
        if any(fp.sign_of(w) or fp.is_sat(w) for w in words):
            errors.append("an eigenvalue is negative or saturated")
        values = np.array([bf.wide_value(w) for w in words])
        if np.any(np.diff(values) > 0):
            errors.append(f"eigenvalues increase at rank {int(np.argmax(np.diff(values) > 0)) + 1}")
        lam_max = max(float(exp.eigenvalues[0]), 2.0**-126)
        worst = float(np.max(np.abs(values - exp.eigenvalues)))
        if worst > VALUE_TOL * lam_max:
            errors.append(f"eigenvalue off the model's by {worst / lam_max:.3g} lambda_max at rank "
                          f"{int(np.argmax(np.abs(values - exp.eigenvalues)))}")
        if rec is not None:
            b_out, fraction = jm.beam_rule_exact(words, d.b_max, d.frac)
            if rec[6] != b_out:
                errors.append(f"B_out {rec[6]}, the beam rule on the emitted eigenvalues gives {b_out}")
            got = bf.wide_value(rec[7])
            if abs(got - float(fraction)) > 4 * ulp(float(fraction)):
                errors.append(f"fraction {got:.9g}, the emitted eigenvalues give {float(fraction):.9g}")

    # eigenvectors
    if rec is not None and obs.vec_head is not None and "vec" not in obs.failed_areas:
        b_out = rec[6]
        if 1 <= b_out <= d.b_max:
            errors += vector_checks(exp, obs, status, values, b_out, tau)
        else:
            errors.append(f"B_out {b_out} outside 1 to B_max {d.b_max}")
    return errors


def vector_checks(exp, obs, status, values, b_out, tau):
    errors = []
    m = exp.desc.m
    exps, re, im, vectors = decode_vectors(obs.vec_head, obs.vec_body, m, b_out)
    zero = []
    for l in range(b_out):
        largest = max(int(np.max(np.abs(re[l]))), int(np.max(np.abs(im[l]))))
        if largest == 0:
            zero.append(l)
            if exps[l] != 0:
                errors.append(f"zero eigenvector {l} with exponent {exps[l]}")
        elif not 16384 <= largest <= 32767:
            errors.append(f"eigenvector {l}: largest mantissa {largest} at exponent {exps[l]}, not normalized")
        if values is not None and (values[l] == 0) != (largest == 0):
            errors.append(f"eigenvector {l} is {'zero' if largest == 0 else 'nonzero'} with eigenvalue {values[l]}")
    if bool(zero) != bool(status & jm.BIT_RANK_DEFICIENT):
        errors.append(f"RANK_DEFICIENT is {status >> 19 & 1} with zero eigenvectors {zero}")
    lam = exp.eigenvalues
    lam_max = float(lam[0])
    if lam_max == 0:
        return errors
    if np.min(lam[:b_out]) > 2.0**-16 * lam_max and zero:
        errors.append(f"zero eigenvectors {zero} where the model's eigenvalues are at least "
                      f"{np.min(lam[:b_out]) / lam_max:.3g} lambda_max")

    # each vector lies in the span of the model's columns of nearly the same eigenvalue; a job that
    # stopped short of convergence after a pair near the threshold may have taken the other branch
    observed = values if values is not None else lam
    comparable = bool(status & jm.BIT_CONVERGED) or not exp.open_sweeps
    for l in range(b_out if comparable else 0):
        if l in zero or observed[l] <= CLUSTER * lam_max:
            continue
        near = np.nonzero(np.abs(lam - observed[l]) <= CLUSTER * lam_max)[0]
        if len(near) == 0:
            errors.append(f"eigenvector {l}: no model eigenvalue near {observed[l]:.6g}")
            continue
        basis, sv, _ = np.linalg.svd(exp.columns[:, near], full_matrices=False)
        basis = basis[:, sv > 1e-6 * sv[0]]
        u = vectors[:, l]
        inside = np.linalg.norm(basis.conj().T @ u) / np.linalg.norm(u)
        if inside < 1 - SUBSPACE_TOL:
            errors.append(f"eigenvector {l} (eigenvalue {observed[l]:.6g}) has {inside:.6f} of its norm in "
                          f"the model's subspace of {len(near)} columns")

    # orthonormal when the job converged, or when the model's own columns are
    keep = [l for l in range(b_out) if l not in zero]
    model_cols = exp.columns[:, :b_out]
    model_orth = np.max(np.abs(model_cols.conj().T @ model_cols - np.eye(b_out))) if b_out else 0
    if keep and (status & jm.BIT_CONVERGED or model_orth <= 2.0**-13):
        e = vectors[:, keep]
        err = e.conj().T @ e - np.eye(len(keep))
        diag = float(np.max(np.abs(np.diag(err))))
        off = float(np.max(np.abs(err - np.diag(np.diag(err))))) if len(keep) > 1 else 0.0
        if diag > ORTH_TOL or off > ORTH_TOL + tau:
            errors.append(f"E^H E - I reaches {diag:.3g} on and {off:.3g} off the diagonal")
    return errors


def summary(exp, obs):
    if exp.code not in (jm.ST_OK, jm.ST_WRITE_ERROR) or obs.record is None:
        return f"model code {exp.code} reason {exp.reason}"
    rec = obs.record
    return (f"sweeps {rec[3]} (model {exp.sweeps_run}), rotations {rec[4]} (model {exp.rotations}), "
            f"B_out {rec[6]} (model {exp.b_out}), e_max {signed32(rec[2])}")


# order of memory commands at the port

def read_beats(addr, length):
    first = addr - addr % jm.AXI_BYTES
    return list(range(first, addr + length, jm.AXI_BYTES))


def commands(exp, desc_addr):
    """The job's commands as (stream, name, beat addresses)."""
    d = exp.desc
    out = [("r", "descriptor", read_beats(desc_addr, jm.DESC_BYTES))]
    if exp.code == jm.ST_DESC_ERROR or exp.code == jm.ST_REJECTED:
        pass
    else:
        out.append(("r", "R", read_beats(d.r_addr, jm.r_read_bytes(d.m))))
    if exp.stores_written:
        b_out = exp.emitted or exp.b_out
        head = read_beats(d.vec_addr, b_out)
        body = read_beats(d.vec_addr + 64, 4 * b_out * d.m)
        out.append(("w", "eigenvectors", head + body))
        out.append(("w", "eigenvalues", read_beats(d.val_addr, 4 * d.m)))
    if exp.record_written:
        out.append(("w", "record", read_beats(d.rec_addr, jm.RECORD_BYTES)))
    return out


def order_errors(expected, port):
    errors = []
    reads = [[c, [a + jm.AXI_BYTES * k for k in range(n + 1)], None] for c, a, n in port.ar]
    writes = [[c, [a + jm.AXI_BYTES * k for k in range(n + 1)], None] for c, a, n in port.aw]
    # R beats and B responses return in request order, as one ID is used
    beat = 0
    for burst in reads:
        count = len(burst[1])
        if beat + count <= len(port.r):
            burst[2] = port.r[beat + count - 1][0]
            if port.r[beat + count - 1][1] != 1:
                errors.append(f"read burst at {burst[1][0]:#x}: RLAST not on its last beat")
        beat += count
    for idx, burst in enumerate(writes):
        if idx < len(port.b):
            burst[2] = port.b[idx][0]
    if beat != len(port.r):
        errors.append(f"{len(port.r)} R beats for {beat} requested")
    if len(port.b) != len(writes):
        errors.append(f"{len(port.b)} B responses for {len(writes)} write bursts")
    wbeats = sum(len(b[1]) for b in writes)
    if wbeats != len(port.w):
        errors.append(f"{len(port.w)} W beats for {wbeats} requested")

    # outstanding bursts
    for name, bursts in (("read", reads), ("write", writes)):
        for idx, burst in enumerate(bursts):
            waiting = sum(1 for other in bursts[:idx] if other[2] is None or other[2] >= burst[0])
            if waiting >= 8:
                errors.append(f"{name} burst at {burst[1][0]:#x} issued with {waiting} bursts outstanding")
                break

    # the commands in job order, each after the one before has every response in
    streams = {"r": reads, "w": writes}
    position = {"r": 0, "w": 0}
    previous_end = None
    previous_name = None
    for jdx, exp in enumerate(expected):
        for stream, name, beats in commands(exp, exp.desc_addr):
            bursts = streams[stream]
            taken = []
            got = []
            while position[stream] < len(bursts) and len(got) < len(beats):
                burst = bursts[position[stream]]
                taken.append(burst)
                got += burst[1]
                position[stream] += 1
            label = f"job {jdx} {name}"
            if got != beats:
                errors.append(f"{label}: beats {[hex(a) for a in got[:4]]}..., expected "
                              f"{[hex(a) for a in beats[:4]]}... ({len(got)} of {len(beats)})")
                return errors
            if any(len(b[1]) > 16 for b in taken):
                errors.append(f"{label}: a burst longer than 16 beats")
            start = taken[0][0]
            if previous_end is not None and start <= previous_end:
                errors.append(f"{label} starts at cycle {start}, before the last response of "
                              f"{previous_name} at {previous_end}")
            ends = [b[2] for b in taken]
            if any(e is None for e in ends):
                errors.append(f"{label}: responses missing")
                return errors
            previous_end = max(ends)
            previous_name = label
    for stream, bursts in streams.items():
        if position[stream] != len(bursts):
            extra = bursts[position[stream]]
            errors.append(f"{len(bursts) - position[stream]} {stream} bursts beyond the jobs, first at "
                          f"{extra[1][0]:#x}")
    return errors


def phases(exp, port, desc_addr):
    """Cycles of the job's phases seen at the port, for a job that computed."""
    d = exp.desc
    ar = [(c, a) for c, a, _ in port.ar]
    first_desc = next(c for c, a in ar if a == desc_addr)
    reads = [[c, a, n] for c, a, n in port.ar]
    beat = 0
    last_beat = {}
    for c, a, n in reads:
        beat += n + 1
        last_beat[(c, a)] = port.r[beat - 1][0]
    desc_end = max(v for (c, a), v in last_beat.items() if desc_addr <= a < desc_addr + 64)
    r_lo, r_hi = d.r_addr, d.r_addr + jm.r_read_bytes(d.m)
    r_first = min(c for c, a in ar if r_lo <= a < r_hi)
    r_end = max(v for (c, a), v in last_beat.items() if r_lo <= a < r_hi)
    vec_first = min(c for c, a, _ in port.aw if d.vec_addr <= a < d.vec_addr + 0x5000)
    rec_b = None
    for idx, (c, a, _) in enumerate(port.aw):
        if a == d.rec_addr or d.rec_addr <= a < d.rec_addr + 64:
            rec_b = port.b[idx][0]
    return dict(descriptor=desc_end - first_desc, load=r_end - desc_end, compute=vec_first - r_end,
                stores=rec_b - vec_first, total=rec_b - first_desc, start=first_desc)
