"""Soft outputs: values, packing, the descriptor flag and the random mix share."""

import numpy as np
import pytest
from py3gpp import nrLDPCEncode

import ldpc_decoder as ldpc
from pudmodel import coding, descriptor, mix, session, soft, vectors


def _job(bg, zc, snr, seed=5, **extra):
    run = session.build(session.Settings(bg=bg, zc=zc, snr=snr, seed=seed, **extra))
    job = run.jobs[0]
    return run, job, job.result.setup.ulsch


def _codeword(bits, p):
    """Non-filler circular buffer of the block's code word, from py3gpp,
    with the encoder core where nrLDPCEncode picks the wrong set index."""
    block = np.concatenate([np.asarray(bits, dtype=np.int64), np.full(p.f, -1)])
    if p.bg == 1 or p.zc > 64:
        word = nrLDPCEncode(block[:, None], p.bg)[:, 0]
    else:
        word = coding.ldpc_encode(np.where(block < 0, coding.FILLER, block), p.bg, p.zc)
        word = np.where(word == coding.FILLER, -1, word)
    word = np.asarray(word)[:p.ncb]
    return word[word >= 0]


@pytest.mark.parametrize("bg,zc,snr", [(1, 2, 5), (2, 3, 5), (1, 15, 1.5), (2, 52, 1.0), (1, 384, 1.0)])
def test_syndrome_stop_signs_match_py3gpp(bg, zc, snr):
    _, job, p = _job(bg, zc, snr, es_crc=False)
    checked = 0
    for r, values in enumerate(job.result.engine_inputs):
        block = job.result.decoded[r]
        if block.stop != ldpc.STOP_SYNDROME:
            continue
        out = ldpc.soft_output(values, p.bg, p.zc, p.kp, p.f, p.ncb, p.rows[r], block.iterations, 8, 1)
        assert out.values.size == p.ncb - p.f
        word = _codeword(block.bits, p)
        wrong = np.nonzero((out.values != 0) & ((out.values < 0) != (word == 1)))[0]
        assert set(wrong.tolist()) <= set(out.changed.tolist())
        checked += 1
    assert checked > 0


def test_limit_stop_has_no_later_writes():
    _, job, p = _job(2, 52, -1.0, es_syn=False, es_crc=False, iter_limit=3)
    block = job.result.decoded[0]
    assert block.iterations == 3
    values = job.result.engine_inputs[0]
    out = ldpc.soft_output(values, p.bg, p.zc, p.kp, p.f, p.ncb, p.rows[0], 3, 3, 1)
    assert out.changed.size == 0
    systematic = out.values[:p.kp - 2 * p.zc]
    bits = block.bits[2 * p.zc:]
    assert np.all((systematic < 0)[systematic != 0] == (bits == 1)[systematic != 0])


def test_untouched_block_is_its_input():
    # A block at one iteration of a graph whose every value is far from 0
    # keeps the signs of its input, and the load and readout are inverses
    _, job, p = _job(1, 15, 30.0)
    values = np.asarray(job.result.engine_inputs[0])
    out = ldpc.soft_output(values, p.bg, p.zc, p.kp, p.f, p.ncb, p.rows[0], 1, 1, 1)
    strong = np.abs(values) > 40
    assert np.all(np.sign(out.values[strong]) == np.sign(values[strong]))


def test_packets_follow_the_harq_layout():
    run, job, p = _job(1, 384, 3.0, cbs=2, soft=True)
    beats, masks = soft.beats_and_masks(run)
    lines = -(-(p.ncb - p.f) // 32)
    assert len(beats) == p.c * lines and all(masks)
    first = job.result.soft.blocks[0].values
    tuser, tlast, keep, data = beats[lines - 1]
    assert tuser == job.desc.tag | 0 << 16 and tlast == 1 and keep == soft.KEEP_ALL
    tail = (p.ncb - p.f) - 32 * (lines - 1)
    for i in range(32):
        lane = (data >> 8 * i) & 0xFF
        expected = int(first[32 * (lines - 1) + i]) & 0xFF if i < tail else 0
        assert lane == expected
    assert beats[-1][0] == job.desc.tag | 1 << 16 | 1 << 24
    assert dict(run.statistics())["soft"] == p.c


def test_descriptor_flag_round_trip():
    _, job, _ = _job(2, 52, 10.0, soft=True)
    words = descriptor.pack(job.desc)
    assert words[6] >> 24 & 1
    assert descriptor.unpack(words).soft


def test_jobs_without_tb_send_no_soft_packet():
    run = session.build(session.Settings(tbs=0, ack=4, csi1=12, prb=4, jobs=2, soft=True))
    assert soft.beats_and_masks(run) == ([], [])
    assert dict(run.statistics())["soft"] == 0


def test_soft_share_keeps_the_jobs_of_the_seed(tmp_path):
    plain = mix.build(4, 12)
    flagged = mix.build(4, 12, soft_share=0.5)
    assert [j.desc.tag for j in plain.jobs] == [j.desc.tag for j in flagged.jobs]
    assert any(j.desc.soft for j in flagged.jobs) and not any(j.desc.soft for j in plain.jobs)
    for a, b in zip(plain.jobs, flagged.jobs):
        assert np.array_equal(a.llrs, b.llrs)
    vectors.write_all(str(tmp_path), plain)
    assert not (tmp_path / "soft.txt").exists()
    assert "soft" not in (tmp_path / "stats.txt").read_text()
