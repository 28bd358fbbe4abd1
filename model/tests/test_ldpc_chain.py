import numpy as np
import pytest
from py3gpp import nrCodeBlockSegmentLDPC, nrLDPCEncode
from py3gpp.nrRateMatchLDPC import _rateMatch
from py3gpp.nrRateRecoverLDPC import _rateRecover

from pudmodel import coding, nrcore, receiver

# (BG, A) pairs that reach the smallest and largest lifting sizes and a few between
CASES = [(1, 24), (1, 8424), (1, 30000), (2, 8), (2, 400), (2, 3800), (2, 2000)]


def blocks_for(bg, a, seed=0):
    p = nrcore.segment(a, bg)
    tb = np.random.default_rng(seed).integers(0, 2, a).astype(np.uint8)
    return p, tb, coding.tb_code_blocks(tb, p)


@pytest.mark.parametrize("bg,a", CASES)
def test_code_blocks_match_py3gpp(bg, a):
    p, tb, blocks = blocks_for(bg, a)
    with_crc = nrcore.crc_attach(tb, nrcore.tb_crc_name(a))
    ref = nrCodeBlockSegmentLDPC(with_crc.astype(int), bg)
    assert np.array_equal(blocks.T, ref)


@pytest.mark.parametrize("bg,a", CASES)
def test_ldpc_encoding_matches_py3gpp(bg, a):
    p, _, blocks = blocks_for(bg, a)
    ours = np.stack([coding.ldpc_encode(b, bg, p.zc) for b in blocks], axis=1)
    if bg == 1 or p.zc >= 72:
        ref = nrLDPCEncode(blocks.T.astype(int), bg)
        assert np.array_equal(ours, ref)
    for r in range(p.c):
        assert coding.ldpc_syndrome_clean(blocks[r], ours[:, r], bg, p.zc)


def test_py3gpp_bg2_small_lifting_sizes_are_wrong():
    # the reason the model calls the encoder core itself below Zc = 72
    p, _, blocks = blocks_for(2, 400)
    try:
        ref = nrLDPCEncode(blocks.T.astype(int), 2)[:, 0]
    except ValueError:
        return
    assert not coding.ldpc_syndrome_clean(blocks[0], ref, 2, p.zc)


@pytest.mark.parametrize("bg,a", CASES)
@pytest.mark.parametrize("rv", [0, 1, 2, 3])
@pytest.mark.parametrize("qm", [1, 2, 6])
def test_rate_matching_matches_py3gpp(bg, a, rv, qm):
    p, _, blocks = blocks_for(bg, a, seed=rv)
    d = coding.ldpc_encode(blocks[0], bg, p.zc)
    for e in (qm * 7, qm * ((p.n - p.f) // qm), qm * (3 * p.n // (2 * qm))):
        q = nrcore.ulsch_params(a, bg, rv, e * p.c, qm, 1)
        ours = coding.bit_interleave(coding.ldpc_rate_match(d, q, e), qm)
        ref = _rateMatch(d.astype(int), e, q.k0, q.ncb, qm)
        assert np.array_equal(ours, ref)


def _py3gpp_recover(llr, q, qm):
    info = {"K": q.k, "Zc": q.zc, "F": q.f, "N": q.n}
    out = _rateRecover(llr.astype(float), info, q.k0, q.ncb, qm)
    return out[nrcore.nf_to_codeword(q, np.arange(q.nf_len))]


@pytest.mark.parametrize("bg,a", CASES)
@pytest.mark.parametrize("rv", [0, 1, 2, 3])
def test_rate_recovery_matches_py3gpp(bg, a, rv):
    rng = np.random.default_rng(rv)
    p = nrcore.segment(a, bg)
    qm = 2
    compared = 0
    for e in (qm * 5, qm * (nrcore.NZ[bg] * p.zc // 3), qm * (5 * nrcore.NZ[bg] * p.zc // 6)):
        q = nrcore.ulsch_params(a, bg, rv, e * p.c, qm, 1)
        if e % q.nf_len == 0:
            continue
        llr = rng.integers(-40, 41, e * q.c)
        ours, touched = receiver.ulsch_recover(llr, q, qm)[-1]
        assert np.array_equal(ours, _py3gpp_recover(llr[-e:], q, qm))
        hit = np.zeros(q.nf_len, dtype=bool)
        hit[(q.k0nf + np.arange(e)) % q.nf_len] = True
        lines = np.zeros(q.nlines, dtype=bool)
        lines[np.nonzero(hit)[0] // 32] = True
        assert np.array_equal(touched, lines)
        compared += 1
    assert compared >= 2


def test_rate_recovery_saturates_in_chapter_order():
    # Qm = 2, E = 40, NF_LEN = 16: position 0 takes e indices 0, 32 and 16 in
    # that order (row 0 and row 1 of group 0, then row 0 of group 1)
    q = nrcore.ulsch_params(8, 2, 0, 40, 2, 1, nref=32)
    assert q.nf_len == 16
    e_values = np.zeros(40, dtype=np.int64)
    e_values[[0, 16, 32]] = [100, 100, -100]
    ours, _ = receiver.ulsch_recover(coding.bit_interleave(e_values, 2), q, 2)[0]
    assert ours[0] == 100
    # 100 + 100 clamps to 127 before the -100, where e order would give 100
    e_values[[0, 16, 32]] = [100, -100, 100]
    ours, _ = receiver.ulsch_recover(coding.bit_interleave(e_values, 2), q, 2)[0]
    assert ours[0] == 27
    e_values[[0, 16, 32]] = [100, 100, 100]
    ours, _ = receiver.ulsch_recover(coding.bit_interleave(e_values, 2), q, 2)[0]
    assert ours[0] == 127


def test_rv3_wraps_through_fillers():
    # BG2 at Zc = 4 with 16 filler bits: rv 3 starts near the end and wraps
    a, bg, qm = 8, 2, 2
    p, _, blocks = blocks_for(bg, a, seed=5)
    d = coding.ldpc_encode(blocks[0], bg, p.zc)
    e = 300
    q = nrcore.ulsch_params(a, bg, 3, e, qm, 1)
    assert q.k0nf + e > q.nf_len and q.f > 0
    sent = coding.ldpc_rate_match(d, q, e)
    assert not (sent == coding.FILLER).any()
    llr = np.where(coding.bit_interleave(sent, qm) == 0, 10, -10)
    ours, _ = receiver.ulsch_recover(llr, q, qm)[0]
    assert np.array_equal(ours, _py3gpp_recover(llr, q, qm))
    buffer = d[d != coding.FILLER]
    assert np.array_equal(ours > 0, buffer == 0)
