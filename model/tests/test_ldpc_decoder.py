"""Checks of the layered decoder models against py3gpp and a plain decoder."""

import os
import sys

import numpy as np
import pytest

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))

from model import ber  # noqa: E402
from model import ldpc_decoder as ldpc  # noqa: E402
from model import ldpc_schedule  # noqa: E402

CODES = [(1, 2), (1, 15), (1, 104), (1, 384), (2, 2), (2, 52), (2, 72), (2, 384)]


def make_block(bg, zc, rng, kp=None, crc_sel=None, zero_head=0):
    """Random block, its non-filler buffer and the code parameters."""
    k = ldpc.SYSTEMATIC_COLUMNS[bg] * zc
    kp = kp or k - zc // 2 - 1
    info = np.zeros(k, np.uint8)
    info[zero_head:kp] = rng.integers(0, 2, kp - zero_head)
    if crc_sel is not None:
        width = ldpc.CRC_POLYS[crc_sel][0]
        payload = info[: kp - width]
        padded = np.concatenate([payload, np.zeros(width, np.uint8)])
        info[kp - width : kp] = ldpc.crc_remainder(padded, crc_sel)[0]
    codeword = ber.encode(info[None, :], bg, zc)[0].astype(np.int64)
    ncb = (ldpc.SYSTEMATIC_COLUMNS[bg] + ldpc.GRAPH_ROWS[bg] - 2) * zc
    buffer = ber.circular_buffer(codeword[None, :], zc, kp, k, ncb)[0]
    return info[:kp], codeword, buffer, kp, k - kp, ncb


def awgn_llr(bits, es_n0_db, rng):
    n0 = 10.0 ** (-es_n0_db / 10.0)
    received = (1.0 - 2.0 * bits) / np.sqrt(2.0)
    received = received + rng.normal(0.0, np.sqrt(n0 / 2.0), received.shape)
    return 2.0 * np.sqrt(2.0) * received / n0


def quantize(llr, scale=4.0):
    return np.clip(np.rint(llr * scale), -127, 127).astype(np.int8)


@pytest.mark.parametrize("bg, zc", CODES)
def test_encoded_words_satisfy_every_row(bg, zc):
    rng = np.random.default_rng(zc)
    _, codeword, _, _, _, _ = make_block(bg, zc, rng)
    decisions = codeword.reshape(1, -1, zc).astype(bool)
    assert ldpc.syndrome_clean(decisions, bg, zc, ldpc.GRAPH_ROWS[bg])[0]


def test_py3gpp_encoder_is_used_where_it_picks_the_right_set():
    from py3gpp import nrLDPCEncode

    rng = np.random.default_rng(5)
    for bg, zc in [(1, 2), (1, 384), (2, 72), (2, 384)]:
        info, codeword, _, _, _, _ = make_block(bg, zc, rng)
        k = ldpc.SYSTEMATIC_COLUMNS[bg] * zc
        message = np.zeros((k, 1), np.int64)
        message[: len(info), 0] = info
        direct = nrLDPCEncode(message, bg)[:, 0]
        assert np.array_equal(direct, codeword[2 * zc :])


@pytest.mark.parametrize("bg, zc", CODES)
def test_both_decoders_decode_at_high_snr(bg, zc):
    rng = np.random.default_rng(100 + zc)
    info, _, buffer, kp, f, ncb = make_block(bg, zc, rng)
    rows = ldpc.GRAPH_ROWS[bg]
    llr = awgn_llr(buffer, 3.0, rng)

    fixed = ldpc.decode_fixed(quantize(llr), bg, zc, kp, f, ncb, rows, 8, 2, 1, 0,
                              ldpc.CRC_24A)
    assert np.array_equal(fixed.bits, info)
    assert fixed.stop_reason == ldpc.STOP_SYNDROME
    assert fixed.iterations < 8

    floating = ldpc.decode_float(llr, bg, zc, kp, f, ncb, rows, 8, 0.5, es_syn=True)
    assert np.array_equal(floating.bits, info)
    assert floating.stop_reason == ldpc.STOP_SYNDROME


@pytest.mark.parametrize("bg, zc", [(1, 16), (2, 72), (2, 13)])
def test_float_matches_py3gpp_layered_min_sum(bg, zc):
    # nrLDPCDecode runs plain min-sum in natural row order whatever Algorithm
    # says, so we compare with offset 0 and natural order, bit for bit.
    from py3gpp import nrLDPCDecode

    rng = np.random.default_rng(7)
    kp = ldpc.SYSTEMATIC_COLUMNS[bg] * zc
    rows = ldpc.GRAPH_ROWS[bg]
    for snr in (-1.0, 0.5, 3.0):
        info, _, buffer, _, _, ncb = make_block(bg, zc, rng, kp=kp)
        llr = awgn_llr(buffer, snr, rng)
        ours = ldpc.decode_float(llr, bg, zc, kp, 0, ncb, rows, 5, 0.0, natural=True)
        theirs, _ = nrLDPCDecode(llr.reshape(-1, 1).copy(), bg, 5)
        assert np.array_equal(ours.bits, theirs[:kp, 0])
        if snr > 2:
            engine_order = ldpc.decode_float(llr, bg, zc, kp, 0, ncb, rows, 5, 0.0)
            assert np.array_equal(engine_order.bits, info)
            assert np.array_equal(theirs[:kp, 0], info)


def plain_fixed_decoder(nf_values, bg, zc, kp, f, ncb, rows, iterations, offset):
    """Straight per-lane fixed-point layered decoder in the engine's orders."""
    app = ldpc.channel_columns(nf_values, bg, zc, kp, f, ncb)[0].astype(int).tolist()
    plan = ldpc.layer_plan(bg, zc, rows)
    stored = {}
    for _ in range(iterations):
        for position, (_, reads, _, _) in enumerate(plan):
            for j in range(zc):
                old = stored.get((position, j), [0] * len(reads))
                q = [app[c][(j + s) % zc] - old[k] for k, (c, s) in enumerate(reads)]
                min1 = min2 = 127
                idx = 0
                for k, value in enumerate(q):
                    magnitude = min(abs(value), 127)
                    if magnitude < min1:
                        min1, min2, idx = magnitude, min1, k
                    elif magnitude < min2:
                        min2 = magnitude
                m1 = max(min1 - offset, 0)
                m2 = max(min2 - offset, 0)
                product = sum(value < 0 for value in q) % 2
                new = []
                for k, value in enumerate(q):
                    magnitude = m2 if k == idx else m1
                    negative = product ^ int(value < 0)
                    new.append(-magnitude if negative else magnitude)
                for k, (c, s) in enumerate(reads):
                    lane = (j + s) % zc
                    total = app[c][lane] + new[k] - old[k]
                    app[c][lane] = max(-511, min(511, total))
                stored[(position, j)] = new
    systematic = ldpc.SYSTEMATIC_COLUMNS[bg]
    bits = [int(app[c][lane] < 0) for c in range(systematic) for lane in range(zc)]
    return np.array(bits[:kp], np.uint8)


@pytest.mark.parametrize("bg, zc, snr", [(2, 8, 0.0), (1, 5, 0.5), (2, 3, -0.5)])
def test_fresh_reads_match_plain_fixed_decoder(bg, zc, snr):
    rng = np.random.default_rng(zc)
    for rows in (ldpc.GRAPH_ROWS[bg], 6):
        _, _, buffer, kp, f, ncb = make_block(bg, zc, rng)
        values = quantize(awgn_llr(buffer, snr, rng))
        expected = plain_fixed_decoder(values, bg, zc, kp, f, ncb, rows, 4, 1)
        result = ldpc.decode_fixed(values, bg, zc, kp, f, ncb, rows, 4, 1, 0, 0,
                                   ldpc.CRC_24A, stale=False)
        assert np.array_equal(result.bits, expected)
        assert result.iterations == 4
        assert result.stop_reason == ldpc.STOP_LIMIT
        assert result.stale_reads == 0


@pytest.mark.parametrize("bg, zc", [(1, 384), (2, 52)])
def test_stale_reads_follow_the_schedule(bg, zc):
    layers = ldpc_schedule.schedule(bg)
    for rows in (ldpc.GRAPH_ROWS[bg], 18, 4):
        events, length, *_, stale = ldpc.engine_timeline(bg, zc, rows, 3)
        assert stale == ldpc_schedule.stale_reads(layers, rows=rows)
        edges = sum(len(reads) for _, reads, _, _ in ldpc.layer_plan(bg, zc, rows))
        assert edges <= length <= edges + 12


def test_stale_reads_change_the_decode():
    rng = np.random.default_rng(3)
    bg, zc = 2, 52
    differ = 0
    for _ in range(4):
        _, _, buffer, kp, f, ncb = make_block(bg, zc, rng)
        values = quantize(awgn_llr(buffer, -4.0, rng))
        args = (values, bg, zc, kp, f, ncb, 42, 3, 2, 0, 0, ldpc.CRC_24A)
        stale = ldpc.decode_fixed(*args)
        fresh = ldpc.decode_fixed(*args, stale=False)
        differ += int(not np.array_equal(stale.bits, fresh.bits))
        assert stale.stale_reads > 0
    assert differ > 0


def test_batch_matches_single_blocks():
    rng = np.random.default_rng(11)
    bg, zc = 2, 16
    blocks = [make_block(bg, zc, rng) for _ in range(3)]
    _, _, _, kp, f, ncb = blocks[0]
    values = np.stack([quantize(awgn_llr(b[2], 0.0, rng)) for b in blocks])
    batch = ldpc.decode_fixed(values, bg, zc, kp, f, ncb, 42, 6, 2, 1, 1, ldpc.CRC_24B, c=2)
    for i in range(3):
        single = ldpc.decode_fixed(values[i], bg, zc, kp, f, ncb, 42, 6, 2, 1, 1,
                                   ldpc.CRC_24B, c=2)
        assert np.array_equal(batch.bits[i], single.bits)
        assert batch.iterations[i] == single.iterations
        assert batch.stop_reason[i] == single.stop_reason


@pytest.mark.parametrize("crc_sel", [ldpc.CRC_24A, ldpc.CRC_24B, ldpc.CRC_16])
def test_crc_matches_py3gpp(crc_sel):
    from py3gpp import nrCRCEncode

    names = {ldpc.CRC_24A: "24A", ldpc.CRC_24B: "24B", ldpc.CRC_16: "16"}
    rng = np.random.default_rng(crc_sel)
    payload = rng.integers(0, 2, 100)
    coded = np.asarray(nrCRCEncode(payload.reshape(-1, 1), names[crc_sel])).ravel()
    assert ldpc.crc_passes(coded.astype(np.uint8), crc_sel)[0]
    coded[17] ^= 1
    assert not ldpc.crc_passes(coded.astype(np.uint8), crc_sel)[0]


def test_early_stop_rules():
    rng = np.random.default_rng(21)
    bg, zc = 2, 36
    info, _, buffer, kp, f, ncb = make_block(bg, zc, rng, crc_sel=ldpc.CRC_16)
    values = quantize(awgn_llr(buffer, 4.0, rng))
    args = (values, bg, zc, kp, f, ncb, 42, 10, 2)

    syndrome_only = ldpc.decode_fixed(*args, 1, 0, ldpc.CRC_16)
    assert syndrome_only.stop_reason == ldpc.STOP_SYNDROME
    assert np.array_equal(syndrome_only.bits, info)
    crc_only = ldpc.decode_fixed(*args, 0, 1, ldpc.CRC_16)
    assert crc_only.stop_reason == ldpc.STOP_CRC
    assert np.array_equal(crc_only.bits, info)
    both = ldpc.decode_fixed(*args, 1, 1, ldpc.CRC_16)
    assert both.iterations == min(syndrome_only.iterations, crc_only.iterations)

    # With no channel errors and zeros in the punctured columns no sign ever
    # flips, so both rules hold after one iteration and the syndrome wins
    info, _, buffer, kp, f, ncb = make_block(bg, zc, rng, crc_sel=ldpc.CRC_16,
                                             zero_head=2 * zc)
    clean = np.where(buffer == 1, -100, 100).astype(np.int8)
    first = ldpc.decode_fixed(clean, bg, zc, kp, f, ncb, 42, 10, 2, 1, 1, ldpc.CRC_16)
    assert (first.iterations, first.stop_reason) == (1, ldpc.STOP_SYNDROME)
    # Over several blocks C > 1 makes the engine check CRC24B instead
    wrong_crc = ldpc.decode_fixed(*args, 0, 1, ldpc.CRC_16, c=2)
    assert wrong_crc.stop_reason == ldpc.STOP_LIMIT
    assert wrong_crc.iterations == 10

    noise = rng.integers(-20, 21, values.shape).astype(np.int8)
    limit = ldpc.decode_fixed(noise, bg, zc, kp, f, ncb, 42, 3, 2, 1, 1, ldpc.CRC_16)
    assert limit.stop_reason == ldpc.STOP_LIMIT
    assert limit.iterations == 3


def test_channel_load_layout():
    bg, zc, kp = 2, 4, 30
    k = 10 * zc
    f = k - kp
    ncb = 100
    values = np.arange(1, ncb - f + 1, dtype=np.int16).clip(max=127)
    image = ldpc.channel_columns(values, bg, zc, kp, f, ncb)[0].reshape(-1)
    assert np.all(image[: 2 * zc] == 0)
    assert np.array_equal(image[2 * zc : kp], values[: kp - 2 * zc])
    assert np.all(image[kp:k] == ldpc.APP_MAX)
    assert np.array_equal(image[k : 2 * zc + ncb], values[kp - 2 * zc :])
    assert np.all(image[2 * zc + ncb :] == 0)


def test_ber_set_up():
    assert ber.single_block_kp(1, 384) == 8448
    assert ber.single_block_kp(2, 52) == 416
    assert ber.reached_rows(1, 384, 8448, 25344) == 46
    assert ber.reached_rows(2, 52, 416, 1248) == 18
    points = [-1.0, -0.5, 0.0]
    assert ber.snr_at_target(points, [0.5, 0.1, 0.01]) == pytest.approx(-0.5)
    assert ber.snr_at_target(points, [0.9, 0.5, 0.2]) is None


def test_ber_statistics():
    low, high = ber.wilson(10, 100)
    assert (low, high) == (pytest.approx(0.0552, abs=1e-4), pytest.approx(0.1744, abs=1e-4))
    low, high = ber.wilson(0, 50)
    assert low == 0.0 and high == pytest.approx(0.0714, abs=1e-4)

    # Curves a step apart, in pairs that always agree or never do
    points = [-0.2, -0.1, 0.0, 0.1, 0.2]
    curve = np.array([0.4, 0.2, 0.1, 0.05, 0.02])
    assert ber.crossings(points, np.stack([curve, curve[::-1]]))[0] == pytest.approx(0.0)
    assert np.isnan(ber.crossings(points, np.stack([curve, curve[::-1]]))[1])
    blocks = 20000
    same = np.zeros((5, 4), np.int64)
    same[:, 3] = np.rint(curve * blocks)
    same[:, 0] = blocks - same[:, 3]
    assert ber.loss_interval(points, same, 200, 1) == (0.0, 0.0, 0)
    shifted = np.zeros((5, 4), np.int64)
    fixed = np.append(curve[:1] * 2, curve[:-1])
    both = np.minimum(fixed, curve)
    shifted[:, 3] = np.rint(both * blocks)
    shifted[:, 2] = np.rint((fixed - both) * blocks)
    shifted[:, 1] = np.rint((curve - both) * blocks)
    shifted[:, 0] = blocks - shifted[:, 1:].sum(axis=1)
    low, high, undecided = ber.loss_interval(points, shifted, 400, 1)
    assert undecided == 0
    assert 0.07 < low < 0.1 < high < 0.13


@pytest.mark.parametrize("bg", [1, 2])
def test_schedule_search_counts_what_the_model_counts(bg):
    layers = ldpc_schedule.schedule(bg)
    order = [l.row for l in layers]
    reads = {l.row: l.reads for l in layers}
    writes = {l.row: l.writes for l in layers}
    idles = {l.row: l.idle_before for l in layers}
    nrows = ldpc.GRAPH_ROWS[bg]
    for rows in range(ldpc_schedule.MIN_ROWS, nrows + 1):
        counted = ldpc_schedule._fast_stale(order, reads, writes, idles, rows)
        assert counted == ldpc_schedule.stale_reads(layers, rows if rows < nrows else None)


def test_schedule_search_keeps_a_valid_schedule():
    weights = {18: 1.0, 42: 1.0}
    layers = ldpc_schedule.schedule(2)
    start = sum(ldpc_schedule.stale_reads(layers, rows) / sum(l.degree for l in layers if l.row < rows)
                for rows in weights)
    order, reads, writes, idles = ldpc_schedule.search_schedule(2, 400, weights, seed=3)
    columns = ldpc_schedule.row_columns(2)
    assert sorted(order) == list(range(42))
    assert sum(sum(v) for v in idles.values()) <= ldpc_schedule.IDLE_LIMIT
    for row in order:
        assert sorted(reads[row]) == sorted(writes[row]) == columns[row]
        assert len(idles[row]) == len(columns[row]) and min(idles[row]) >= 0
    found = sum(ldpc_schedule._fast_stale(order, reads, writes, idles, rows)
                / sum(len(columns[r]) for r in range(rows)) for rows in weights)
    assert found <= start + 1e-12

