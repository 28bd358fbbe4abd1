import numpy as np
import pytest
from py3gpp import nrCRCEncode, nrPRBS
from py3gpp.nrDLSCHInfo import getCBSInfo

from pudmodel import nrcore


@pytest.mark.parametrize("name", ["24A", "24B", "16", "11", "6"])
def test_crc_matches_py3gpp(name):
    rng = np.random.default_rng(3)
    for length in (1, 7, 40, 333, 1000):
        bits = rng.integers(0, 2, length)
        ours = nrcore.crc_attach(bits, name)
        ref = nrCRCEncode(bits.astype(int), name)[:, 0]
        assert np.array_equal(ours, ref)
        assert nrcore.crc_check(ours, name)
        ours[length // 2] ^= 1
        assert not nrcore.crc_check(ours, name)


def test_gold_sequence_matches_py3gpp():
    for c_init in (0, 1, 0x4601 * 2 ** 15 + 0x155, 2 ** 31 - 1):
        ref = nrPRBS(c_init, 5000).astype(np.uint8)
        assert np.array_equal(nrcore.gold_sequence(c_init, 5000), ref)
        assert np.array_equal(nrcore.gold_sequence(c_init, 100, offset=4321), ref[4321:4421])


@pytest.mark.parametrize("bg", [1, 2])
def test_segmentation_matches_py3gpp(bg):
    rng = np.random.default_rng(bg)
    sizes = list(rng.integers(1, 200000, 2000)) + [24, 3824, 3825, 8424, 8448, 8449, 3840, 292, 640, 641]
    checked = 0
    for a in sizes:
        a = int(a)
        try:
            ours = nrcore.segment(a, bg)
        except nrcore.ParameterError:
            continue
        ref = getCBSInfo(a + (24 if a > 3824 else 16), bg)
        assert (ours.c, ours.zc, ours.k, ours.f) == (ref["C"], ref["Zc"], ref["K"], ref["F"]), a
        checked += 1
    assert checked > 100


def test_frontend_chapter_examples():
    p = nrcore.ulsch_params(8448, 1, 0, 12672 * 2, 2, 1)
    assert (p.crc_len, p.b, p.c, p.kp, p.zc, p.ils, p.k, p.f) == (24, 8472, 2, 4260, 208, 6, 4576, 316)
    p = nrcore.ulsch_params(8424, 1, 3, 25344, 2, 1)
    assert (p.ncb, p.f, p.k0, p.k0nf) == (25344, 0, 21504, 21504)
    p = nrcore.ulsch_params(8424, 1, 0, 12672, 2, 1)
    assert p.rows == (13,)
    assert nrcore.ulsch_params(8424, 1, 0, 12672, 2, 1, combine=True).rows == (46,)
    u = nrcore.uci_params(71, 1104)
    assert (u.crc_len, u.segments, u.k, u.e, u.n, u.rm_type, u.tri_t) == (11, 1, 82, 1104, 1024, nrcore.RM_REPEAT, 47)
    p = nrcore.segment(100, 2)
    assert (p.c, p.kp, p.crc_sel) == (1, 116, nrcore.CRC_16)


def test_k0_inside_filler_moves_to_first_after():
    # BG2, A = 8 gives K' = 24 and F = 16 at Zc = 4, filler positions 16 to 31
    p = nrcore.ulsch_params(8, 2, 1, 200, 2, 1)
    assert (p.zc, p.fs, p.f) == (4, 16, 16)
    assert p.k0 == 52 and p.k0nf == 36
    p = nrcore.ulsch_params(8, 2, 1, 200, 2, 1, nref=180)
    assert p.ncb == 180 and p.nf_len == 164


def test_block_lengths():
    e, c_e0, e0, e1 = nrcore.block_lengths(6 * 101, 3, 2, 3)
    assert e == [198, 204, 204] and c_e0 == 1
    assert sum(e) == 606
