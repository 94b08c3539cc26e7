import numpy as np
import pytest

import bf
import ust_job as uj
import ust_model as um
from ust_check import Observed, check_job


def run(job):
    mem = uj.DictMemory()
    mem.load(job)
    return um.run_job(job.desc_words(), mem)


def observed_from(res):
    desc = res.desc
    image = None
    if res.v_written:
        size = 64 + 4 * desc.m * res.v.shape[1]
        want = res.v_image()
        image = bytes(want.get(desc.v_out_addr + i, 0) for i in range(size))
    return Observed(completion=res.completion, record=list(res.record_words), v_image=image,
                    written=set(res.footprint()))


@pytest.fixture(scope="module")
def good():
    rng = np.random.default_rng(3)
    job = uj.random_job(rng, 8, [(2, 2), (1, 1), (2, 1)], snr_db=10.0, iters=3, tag=0x1234, base=0x30000)
    return job, run(job)


def test_model_output_passes(good):
    _, res = good
    assert check_job(res, observed_from(res), strict_bits=um.BIT_SEARCH_FAIL) == []


def test_each_fault_is_caught(good):
    _, res = good
    faults = []

    obs = observed_from(res)
    obs.completion = (res.tag ^ 1, res.status)
    faults.append(obs)

    obs = observed_from(res)
    obs.written.add(res.desc.v_out_addr + 63)
    faults.append(obs)

    obs = observed_from(res)
    obs.written.discard(res.desc.rec_addr + 63)
    faults.append(obs)

    obs = observed_from(res)
    obs.record[4] = bf.wide_bits(bf.wide_value(obs.record[4]) * 1.02)
    faults.append(obs)

    obs = observed_from(res)
    obs.record[2] = bf.wide_bits(res.mu * 1.06)
    faults.append(obs)

    obs = observed_from(res)
    obs.record[3] = res.n - 1
    obs.record[4 + res.n - 1] = 0
    faults.append(obs)

    obs = observed_from(res)
    status = res.status | um.BIT_CONVERGED
    obs.completion = (res.tag, status)
    obs.record[0] = status
    faults.append(obs)

    obs = observed_from(res)
    obs.record[15] = 1
    faults.append(obs)

    # power above the ceiling: every exponent one higher doubles V
    obs = observed_from(res)
    image = bytearray(obs.v_image)
    for col in range(res.v.shape[1]):
        image[col] = (image[col] + 1) & 0xFF
    obs.v_image = bytes(image)
    faults.append(obs)

    # V off by a few percent in direction only
    obs = observed_from(res)
    v = res.v_emitted()
    v[:, 0] = np.roll(v[:, 0], 1)
    obs.v_image = bf.matrix_image(v.T)
    faults.append(obs)

    obs = observed_from(res)
    status = res.status | um.BIT_SEARCH_FAIL
    obs.completion = (res.tag, status)
    obs.record[0] = status
    faults.append(obs)

    for i, obs in enumerate(faults):
        assert check_job(res, obs, strict_bits=um.BIT_SEARCH_FAIL), f"fault {i} not caught"


def test_mu_left_out(good):
    _, res = good
    obs = observed_from(res)
    obs.record[2] = bf.wide_bits(res.mu * 1.06)
    assert check_job(res, obs)
    assert check_job(res, obs, compare_mu=False) == []

    # the rest is still compared
    wsr = observed_from(res)
    wsr.record[2] = obs.record[2]
    wsr.record[4] = bf.wide_bits(bf.wide_value(wsr.record[4]) * 1.02)
    v = res.v_emitted()
    v[:, 0] = np.roll(v[:, 0], 1)
    obs.v_image = bf.matrix_image(v.T)
    for fault in (wsr, obs):
        assert check_job(res, fault, compare_mu=False)


def test_low_power_with_positive_mu_is_caught(good):
    _, res = good
    assert res.mu > 0.0
    obs = observed_from(res)
    obs.v_image = bf.matrix_image(res.v_emitted().T * 0.98)
    assert any("below 0.97 P" in e for e in check_job(res, obs))


# A budget that mu = 0 meets, with the emitted power at 0.98 P, so that the 0.97 P floor does
# not see a small positive mu in the record. The mu rule must.
def test_positive_mu_against_zero_is_caught():
    rng = np.random.default_rng(5)
    job = uj.random_job(rng, 16, [(4, 1)], snr_db=5.0, iters=3, rounds=5, tag=0x79, base=0x40000)
    res = run(job)
    assert res.mu == 0.0 and all(it.search.mu == 0.0 for it in res.iterations)
    assert 0.97 < um.power(res.v_emitted()) / job.power <= 1.0
    obs = observed_from(res)
    assert check_job(res, obs) == []
    obs.record[2] = bf.wide_bits(0.02)
    assert any(e.startswith("mu = 0.02, model 0") for e in check_job(res, obs))


def test_rejected_job():
    rng = np.random.default_rng(4)
    job = uj.random_job(rng, 2, [(1, 1)], tag=0x77, base=0x40000)
    res = run(job)
    assert res.reason == um.RJ_M
    obs = observed_from(res)
    assert check_job(res, obs) == []
    obs.record[2] = 1
    assert check_job(res, obs)
    obs = observed_from(res)
    obs.written |= set(range(job.v_out_addr, job.v_out_addr + 4))
    assert check_job(res, obs)


def test_rejected_without_record():
    rng = np.random.default_rng(5)
    job = uj.random_job(rng, 8, [(1, 1)], tag=0x78, base=0x40000)
    job.addr_overrides["rec"] = job.base + 0x7420
    res = run(job)
    assert res.reason == um.RJ_REC_ADDR and not res.record_written
    obs = Observed(completion=res.completion)
    assert check_job(res, obs) == []
    obs.written = set(range(job.rec_addr, job.rec_addr + 64))
    assert check_job(res, obs)


def test_neighbouring_stop_is_accepted():
    # one search round makes the sum-rate fall, and a near margin allows either stop
    for seed in range(40):
        rng = np.random.default_rng(seed)
        job = uj.random_job(rng, 8, [(2, 2), (1, 1), (4, 2)], snr_db=30.0, spread_db=20.0, iters=8, rounds=1)
        res = run(job)
        if len(res.outcomes()) > 1:
            break
    else:
        pytest.fail("no case with two allowed stops")
    other = sorted(o for o in res.outcomes() if o[2] != res.emit and o[1] != "limit")[0]
    n, stop, emit = other
    obs = observed_from(res)
    status = (res.status & ~(um.BIT_NONMONOTONE | um.BIT_START_V)) | um.BIT_NONMONOTONE
    status |= um.BIT_START_V if emit == 1 else 0
    obs.completion = (res.tag, status)
    obs.record[0] = status
    obs.record[2] = bf.wide_bits(res.mus[emit - 1])
    obs.record[3] = n
    # the block's own guard keeps its reported rates within 2^-10 of each other
    prev = None
    for j in range(8):
        value = 0.0
        if j < n:
            value = res.wsr_all[j] if prev is None else max(res.wsr_all[j], prev * (1.0 - 2.0**-11))
            prev = value
        obs.record[4 + j] = bf.wide_bits(value)
    v = res.v_history[emit - 1]
    obs.v_image = bytes(bf.matrix_image(v.T))
    assert check_job(res, obs) == []


# user 3 of this job ends with about 1.1% of the power in column 3, user 4 with almost none
@pytest.fixture(scope="module")
def weak():
    rng = np.random.default_rng(2)
    job = uj.random_job(rng, 8, [(2, 2), (1, 1), (2, 1), (1, 1)], snr_db=10.0, spread_db=20.0, iters=3,
                        tag=0x1235, base=0x30000)
    res = run(job)
    v = res.v_emitted()
    share = np.sum(np.abs(v) ** 2, axis=0) / um.power(v)
    assert res.mu > 0.0 and 0.009 < share[3] < 0.013 and share[4] < 1e-3, f"column shares {share}"
    return res


def with_v(res, v):
    obs = observed_from(res)
    obs.v_image = bytes(bf.matrix_image(v.T))
    return obs


def test_weak_columns_accepted_when_right(weak):
    obs = with_v(weak, weak.v_emitted())
    assert check_job(weak, obs) == []


def test_weak_column_scaled_is_refused(weak):
    v = weak.v_emitted()
    v[:, 3] *= 0.7
    obs = with_v(weak, v)
    errors = check_job(weak, obs)
    assert errors, "a weak column at 0.7 of its value was accepted"
    assert any(e.startswith("column 3 ") for e in errors), errors

    # the whole-matrix distance alone lets this one through
    assert not any(e.startswith("||V - V_model||") for e in errors), errors


def test_columns_swapped_are_refused(weak):
    v = weak.v_emitted()
    v[:, [3, 4]] = v[:, [4, 3]]
    obs = with_v(weak, v)
    errors = check_job(weak, obs)
    assert any(e.startswith("column 3 ") for e in errors), errors
    assert any(e.startswith("column 4 ") for e in errors), errors
