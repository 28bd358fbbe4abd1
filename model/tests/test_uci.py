import numpy as np
import pytest
from py3gpp import nrPolarEncode, nrRateMatchPolar, nrRateRecoverPolar

from pudmodel import coding, nrcore, receiver


def polar_case(o, g, seed=0):
    u = nrcore.uci_params(o, g)
    payload = np.random.default_rng(seed).integers(0, 2, o).astype(np.uint8)
    return u, payload


@pytest.mark.parametrize("o,g", [(40, 1024), (71, 1104), (200, 1100), (30, 2000)])
def test_polar_encoding_matches_py3gpp_for_repetition(o, g):
    u, payload = polar_case(o, g)
    assert u.rm_type == nrcore.RM_REPEAT and u.k > 25
    coded = nrcore.crc_attach(payload, "11")
    ours = coding.polar_encode(coded, u.e, u.n)
    ref = nrPolarEncode(coded.astype(int), u.e, nmax=u.nlog2)
    assert np.array_equal(ours, ref)
    ours_rm = coding.polar_rate_match(ours, u.e, u.k)
    assert np.array_equal(ours_rm, nrRateMatchPolar(ref, u.k, u.e))


@pytest.mark.parametrize("o,g", [(40, 1024), (71, 1104), (30, 2000)])
def test_polar_recovery_matches_py3gpp_for_repetition(o, g):
    u, _ = polar_case(o, g)
    rng = np.random.default_rng(o)
    e_values = rng.integers(-30, 31, u.e)
    f_values = e_values[coding.triangle_order(u.e)]
    ours = receiver.uci_recover(f_values, np.zeros(u.e, dtype=np.uint8), u, 2)[0]
    ref = nrRateRecoverPolar(e_values.astype(float), u.k, u.n, discardRepetition=False)
    assert np.array_equal(ours, ref)


def test_triangle_interleaver_small_example():
    # E = 5 gives T = 3: rows e0 e1 e2 / e3 e4 / NULL, read by columns
    assert list(coding.triangle_order(5)) == [0, 3, 1, 4, 2]
    order = coding.triangle_order(1104)
    assert sorted(order) == list(range(1104))


@pytest.mark.parametrize("o,g,kind", [
    (30, 80, nrcore.RM_SHORTEN),
    (20, 200, nrcore.RM_PUNCTURE),
    (12, 40, nrcore.RM_SHORTEN),
    (19, 100, nrcore.RM_PUNCTURE),
    (500, 1800, nrcore.RM_PUNCTURE),
])
def test_polar_round_trip_without_noise(o, g, kind):
    u, payload = polar_case(o, g, seed=g)
    assert u.rm_type == kind
    seq, words = coding.uci_encode(payload, u, 2)
    llr = np.where(seq == 0, 9, -9)
    packets = receiver.uci_recover(llr, np.zeros(llr.size, dtype=np.uint8), u, 2)
    assert len(packets) == u.segments
    jseq = coding.subblock_permutation(u.n)
    for word, packet in zip(words, packets):
        y_index = np.empty(u.n, dtype=np.int64)
        y_index[jseq] = np.arange(u.n)
        if kind == nrcore.RM_PUNCTURE:
            hole = y_index < u.n - u.e
            assert (packet[hole] == 0).all()
        else:
            hole = y_index >= u.e
            assert (packet[hole] == 127).all()
        assert np.array_equal(packet[~hole] > 0, word[~hole] == 0)


def test_polar_frozen_set_avoids_punctured_positions():
    u, payload = polar_case(20, 200)
    info, pc = coding.polar_info_positions(u.k, u.e, u.n, 3, 0)
    jseq = coding.subblock_permutation(u.n)
    assert not set(info) & set(int(v) for v in jseq[:u.n - u.e])
    assert len(info) == u.k + 3 and len(pc) == 3


def test_two_segment_polar():
    u, payload = polar_case(401, 2000)
    assert u.segments == 2 and u.k == 201 + 11 and u.e == 1000
    seq, words = coding.uci_encode(payload, u, 2)
    assert len(words) == 2 and seq.size == 2000


def test_reed_muller_table_has_full_rank():
    basis = coding.RM_BASIS.astype(np.int64)
    rank = 0
    rows = basis.T.copy()
    for col in range(32):
        pivot = [r for r in range(rank, 11) if rows[r, col]]
        if not pivot:
            continue
        rows[[rank, pivot[0]]] = rows[[pivot[0], rank]]
        for r in range(11):
            if r != rank and rows[r, col]:
                rows[r] ^= rows[rank]
        rank += 1
    assert rank == 11


@pytest.mark.parametrize("o", [3, 7, 11])
def test_reed_muller_folds_to_32(o):
    u = nrcore.uci_params(o, 100)
    payload = np.random.default_rng(o).integers(0, 2, o)
    seq, words = coding.uci_encode(payload, u, 2)
    llr = np.where(seq == 0, 5, -5)
    packet = receiver.uci_recover(llr, np.zeros(100, dtype=np.uint8), u, 2)[0]
    counts = np.bincount(np.arange(100) % 32, minlength=32)
    assert np.array_equal(np.abs(packet), 5 * counts)
    assert np.array_equal(packet > 0, words[0] == 0)


@pytest.mark.parametrize("qm", [1, 2, 4, 6, 8])
@pytest.mark.parametrize("o", [1, 2])
def test_small_blocks_with_placeholders(qm, o):
    rng = np.random.default_rng(qm * 10 + o)
    payload = rng.integers(0, 2, o)
    g = 6 * qm
    u = nrcore.uci_params(o, g)
    seq, words = coding.uci_encode(payload, u, qm)
    c_init = 0x4601 * 2 ** 15 + 0x155
    from pudmodel import channel
    scrambled, c = channel.scramble(seq, c_init)
    llr_tx = np.where(scrambled == 0, 7, -7)
    values, cbits = llr_tx.copy(), c
    values = np.where(c == 1, -values, values)
    packet = receiver.uci_recover(values, cbits, u, qm)[0]
    expected = [payload[0]] if o == 1 else [payload[0], payload[1], payload[0] ^ payload[1]]
    assert np.array_equal(packet > 0, np.array(expected) == 0)
    layout = receiver.small_positions(o, qm)
    hits = np.zeros(len(expected), dtype=np.int64)
    for i in range(g):
        slot = layout[i % len(layout)]
        if slot == "y":
            hits[0] += 1
        elif slot != "x":
            hits[slot] += 1
    assert np.array_equal(np.abs(packet), np.minimum(7 * hits, 127))
