import struct

import numpy as np
import pytest

import jev_cases as jc
import jev_check as jk
import jev_model as jm
from jev_bench import PortLog


def perfect(job_r, b_max=None, sweeps=8, tau=jm.TAU_DEFAULT, frac=0, errors=()):
    """Expected result, and what a memory would hold after an engine that behaves as the model."""
    memory = bytearray(0x20000)
    image = jc.hermitian_image(job_r)
    m = job_r.shape[0]
    memory[0x400:0x400 + len(image)] = image
    desc = jm.Desc(m=m, b_max=b_max or m, sweeps=sweeps, tau=tau, frac=frac, tag=0x33,
                   r_addr=0x400, vec_addr=0x5000, val_addr=0xA000, rec_addr=0xA400)
    memory[0:64] = desc.image()
    exp = jm.run_job(lambda a, n: bytes(memory[a:a + n]), 0, list(errors))
    obs = jk.Observed(completion=(exp.comp_tag, exp.comp_status))
    obs.record = exp.record_words() if exp.record_written else None
    if exp.stores_written:
        obs.eig_words = exp.eigenvalue_words()
        head, body = exp.vec_image
        obs.vec_head = head + bytes(64 - len(head))
        obs.vec_body = body
    obs.written = jk.footprint_bytes(exp)
    return exp, obs


def port_of(exp):
    """A port log of the commands one after another, as an engine within the rules would make."""
    port = PortLog()
    cycle = 10
    for stream, _, beats in jk.commands(exp, exp.desc_addr):
        chunks = []
        for addr in beats:
            if chunks and addr == chunks[-1][-1] + 32 and len(chunks[-1]) < 16 and addr % 4096:
                chunks[-1].append(addr)
            else:
                chunks.append([addr])
        for chunk in chunks:
            if stream == "r":
                port.ar.append((cycle, chunk[0], len(chunk) - 1))
                for k in range(len(chunk)):
                    cycle += 1
                    port.r.append((cycle, int(k == len(chunk) - 1), 0))
            else:
                port.aw.append((cycle, chunk[0], len(chunk) - 1))
                for k in range(len(chunk)):
                    cycle += 1
                    port.w.append((cycle, int(k == len(chunk) - 1), 0))
                cycle += 2
                port.b.append((cycle, 0))
            cycle += 1
    return port


@pytest.fixture(scope="module")
def good():
    rng = np.random.default_rng(11)
    return perfect(jc.covariance(rng, 9, rank=9, spread_db=30), b_max=5)


def test_model_output_passes(good):
    exp, obs = good
    assert exp.bits & jm.BIT_CONVERGED
    assert jk.check_job(exp, obs) == []
    assert jk.order_errors([exp], port_of(exp)) == []


@pytest.mark.parametrize("fault", ["tag", "reason", "emax", "value", "order", "vector", "norm", "bout",
                                   "fraction", "stray", "missing", "bits", "rotations"])
def test_each_fault_is_caught(good, fault):
    exp, obs = good
    obs = jk.Observed(**{**obs.__dict__, "written": set(obs.written), "record": list(obs.record),
                         "eig_words": list(obs.eig_words)})
    tag, status = obs.completion
    if fault == "tag":
        obs.completion = (tag ^ 1, status)
    elif fault == "reason":
        obs.completion = (tag, status | 0x300)
    elif fault == "emax":
        obs.record[2] += 1
    elif fault == "value":
        obs.eig_words[3] += 1 << 12
    elif fault == "order":
        obs.eig_words[2], obs.eig_words[3] = obs.eig_words[3], obs.eig_words[2]
    elif fault == "vector":
        body = bytearray(obs.vec_body)
        body[4 * 9 * 1:4 * 9 * 2] = obs.vec_body[4 * 9 * 2:4 * 9 * 3]
        obs.vec_body = bytes(body)
    elif fault == "norm":
        obs.vec_head = bytes([obs.vec_head[0] + 1]) + obs.vec_head[1:]
    elif fault == "bout":
        obs.record[6] = 4
    elif fault == "fraction":
        obs.record[7] += 8
    elif fault == "stray":
        obs.written.add(0x5000 + 63)
    elif fault == "missing":
        obs.written.discard(0xA000 + 5)
    elif fault == "bits":
        obs.completion = (tag, status | jm.BIT_NOT_CONVERGED)
        obs.record[0] = obs.completion[1]
    elif fault == "rotations":
        obs.record[4] = 3
    assert jk.check_job(exp, obs), fault


def test_order_faults_are_caught(good):
    exp, _ = good
    port = port_of(exp)
    # the eigenvalue store starts before the last B of the eigenvector store
    cycle, addr, length = port.aw[-2]
    early = PortLog()
    early.__dict__.update({k: list(v) for k, v in port.__dict__.items()})
    early.aw[-2] = (port.b[-3][0] - 1, addr, length)
    assert any("before the last response" in e for e in jk.order_errors([exp], early))
    # a burst of 17 beats
    long = PortLog()
    long.__dict__.update({k: list(v) for k, v in port.__dict__.items()})
    c, a, n = long.ar[1]
    long.ar[1] = (c, a, n + 1)
    assert jk.order_errors([exp], long)


def test_rejected_and_error_jobs_pass():
    rng = np.random.default_rng(12)
    r = jc.covariance(rng, 4, rank=2, spread_db=10)
    for errors in ([(0x20, 0x21)], [(0x500, 0x501)], [(0xA000, 0xA001)], [(0xA400, 0xA401)]):
        exp, obs = perfect(r, errors=errors)
        if exp.comp_status != exp.status:
            obs.record = None
        obs.failed_areas = {"val"} if errors[0][0] == 0xA000 else set()
        assert jk.check_job(exp, obs) == [], errors
        assert jk.order_errors([exp], port_of(exp)) == [], errors


def test_zero_matrix_passes_and_needs_rank_deficient():
    exp, obs = perfect(np.zeros((5, 5)), b_max=2)
    assert jk.check_job(exp, obs) == []
    obs.completion = (obs.completion[0], obs.completion[1] & ~jm.BIT_RANK_DEFICIENT)
    obs.record[0] = obs.completion[1]
    assert jk.check_job(exp, obs)
