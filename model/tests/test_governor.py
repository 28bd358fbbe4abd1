"""The governor's formulas, stop order, status words and governed jobs."""

import os
import re

import numpy as np
import pytest

from pudmodel import descriptor, governor, receiver, session, vectors
from pudmodel.governor import STOP_CRC, STOP_DEADLINE, STOP_LIMIT, STOP_SYNDROME

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))


def _c_header():
    text = open(os.path.join(ROOT, "include", "pud_regs.h")).read()
    return dict(re.findall(r"#define\s+(\w+)(?:\(\w+\))?\s+(.*)", text))


def _shift(macro_body):
    """Low bit of a field macro such as (((v) >> 3) & 0x3Fu) or (1u << 22)."""
    m = re.search(r">>\s*(\d+)", macro_body) or re.search(r"<<\s*(\d+)", macro_body)
    return int(m.group(1)) if m else 0


# Iteration timing


def test_timing_matches_interface_table():
    rows_seen = 0
    for line in open(os.path.join(ROOT, "doc", "iteration_timing.rst")):
        cells = line.split()
        if len(cells) != 5 or not cells[0].isdigit():
            continue
        rows = int(cells[0])
        assert governor.iteration_timing(1, rows) == (int(cells[1]), int(cells[2]))
        if cells[3] != "-":
            assert governor.iteration_timing(2, rows) == (int(cells[3]), int(cells[4]))
        rows_seen += 1
    assert rows_seen == 43


# Cap and backstop


def test_cap_worked_examples():
    # BG1 at every row, T_ITER 324: one block left, 4,000 cycles ahead
    # gives (4000 - 200 - 160) / 324 = 11.2, so 11
    assert governor.grant_cap(5000, 1000, 1, 324, 2, 16) == 11
    # two blocks per engine left: (4000 - 200 - 320) / 648 = 5.4
    assert governor.grant_cap(5000, 1000, 2, 324, 2, 16) == 5
    # clamps
    assert governor.grant_cap(5000, 1000, 1, 324, 2, 8) == 8
    assert governor.grant_cap(1500, 1000, 1, 324, 2, 8) == 2
    assert governor.grant_cap(1000, 1000, 1, 324, 3, 8) == 3
    # exactly one iteration's worth
    assert governor.grant_cap(1000 + 200 + 160 + 3 * 100, 1000, 1, 100, 1, 63) == 3
    assert governor.grant_cap(1000 + 200 + 160 + 3 * 100 - 1, 1000, 1, 100, 1, 63) == 2


def test_cap_signed_across_the_wrap():
    t = 0xFFFF_FF00
    deadline = (t + 5_000) & 0xFFFF_FFFF
    assert governor.grant_cap(deadline, t, 1, 100, 1, 63) == (5_000 - 360) // 100
    # a deadline behind t by the signed difference gives MIN_ITER
    assert governor.grant_cap((t - 5) & 0xFFFF_FFFF, t, 1, 100, 4, 63) == 4
    # the numerator is one 32-bit difference, so a deadline more than
    # 2^31 - 360 cycles behind t wraps to a far one
    assert governor.grant_cap(0x8000_0000 + 361, 0, 1, 100, 4, 63) == 4
    assert governor.grant_cap(0x8000_0000 + 359, 0, 1, 100, 4, 63) == 63
    assert governor.grant_cap(0x7FFF_0000, 0, 1, 100, 4, 63) == 63


def test_blocks_left():
    assert [governor.blocks_left(5, r, 2) for r in range(5)] == [3, 2, 2, 1, 1]
    assert [governor.blocks_left(3, r, 1) for r in range(3)] == [3, 2, 1]


def test_backstop_threshold():
    # n = 3, MIN_ITER 2, T_ITER 100: DEADLINE - 200 - 2 x (160 + 200)
    assert governor.backstop_threshold(10_000, 3, 2, 100) == 10_000 - 200 - 720
    assert governor.backstop_threshold(100, 1, 2, 100) == (100 - 200) & 0xFFFF_FFFF
    rule = governor.Governed(cap=10, min_iter=3, threshold=0xFFFF_FFF0, governed=True)
    assert not rule.backstop(3, 0xFFFF_FFEF)
    assert rule.backstop(3, 0xFFFF_FFF0)
    assert rule.backstop(3, 0x10)
    assert not rule.backstop(2, 0x10)


# Decisions of the bit-exact decoder


def _block(snr, seed=3, bg=2, zc=52, cbs=1):
    s = session.build(session.Settings(bg=bg, zc=zc, cbs=cbs, snr=snr, seed=seed, iter_limit=20))
    job = s.jobs[0]
    return job.result.setup.ulsch, job.result.engine_inputs


@pytest.mark.parametrize("snr", [-1.0, 0.5, 3.0])
@pytest.mark.parametrize("es", [(True, True), (True, False), (False, True), (False, False)])
def test_replay_equals_release_decoder(snr, es):
    """Stopping on the trace by the decision order gives exactly what the
    release decoder gives at ITER_LIMIT, for every limit."""
    from model import ldpc_decoder

    p, inputs = _block(snr)
    values = np.asarray(inputs[0], dtype=np.int8)
    trace = governor.trace_block(values, p, 0, 12, 1)
    assert len(trace) == 12
    for limit in (1, 2, 5, 12):
        out = ldpc_decoder.decode_fixed(values, p.bg, p.zc, p.kp, p.f, p.ncb, p.rows[0], limit, 1,
                                        es[0], es[1], p.crc_sel)
        count, stop = governor.stop_decision(trace, es[0], es[1], governor.plain(limit))
        assert (count, stop) == (out.iterations, out.stop_reason)
        assert np.array_equal(trace[count - 1][0], out.bits)


def test_trace_prefix_matches_shorter_decodes():
    from model import ldpc_decoder

    p, inputs = _block(0.0)
    values = np.asarray(inputs[0], dtype=np.int8)
    trace = governor.trace_block(values, p, 0, 6, 1)
    for k in range(1, 7):
        out = ldpc_decoder.decode_fixed(values, p.bg, p.zc, p.kp, p.f, p.ncb, p.rows[0], k, 1,
                                        False, False, p.crc_sel)
        assert np.array_equal(trace[k - 1][0], out.bits)


def _fake_trace(clean_at=None, crc_at=None, length=20):
    bits = np.zeros(4, np.uint8)
    return [(bits, clean_at is not None and k + 1 >= clean_at, crc_at is not None and k + 1 >= crc_at)
            for k in range(length)]


def test_decision_order():
    rule = governor.Governed(cap=6, min_iter=2, threshold=1000, governed=True)

    def time_at(k):
        return 900 + 40 * k

    # the backstop holds from iteration 3 (TIME 1020)
    assert governor.stop_decision(_fake_trace(), True, True, rule, time_at) == (3, STOP_DEADLINE)
    # syndrome and CRC win over the backstop, syndrome over CRC
    assert governor.stop_decision(_fake_trace(clean_at=3, crc_at=3), True, True, rule, time_at) == (3, STOP_SYNDROME)
    assert governor.stop_decision(_fake_trace(crc_at=3), True, True, rule, time_at) == (3, STOP_CRC)
    assert governor.stop_decision(_fake_trace(clean_at=3), False, True, rule, time_at) == (3, STOP_DEADLINE)
    # MIN_ITER holds the backstop off
    rule.min_iter = 5
    assert governor.stop_decision(_fake_trace(), True, True, rule, time_at) == (5, STOP_DEADLINE)
    # the cap wins over the backstop at the same decision
    rule.cap = 5
    assert governor.stop_decision(_fake_trace(), True, True, rule, time_at) == (5, STOP_LIMIT)
    # an ungoverned block never meets the backstop
    assert governor.stop_decision(_fake_trace(), True, True, governor.plain(9)) == (9, STOP_LIMIT)


def test_governed_blocks_from_start_times():
    p, inputs = _block(-1.5, bg=1, zc=384, cbs=2)
    desc = descriptor.Descriptor(tag=1, a=p.a, bg=1, qm=2, nl=1, rv=0, gov=True, min_iter=2,
                                 iter_limit=16, deadline=20_000)
    traces = [governor.trace_block(v, p, r, 16, 1) for r, v in enumerate(inputs)]
    t_iter, t_dec = governor.iteration_timing(p.bg, p.rows[0])
    # a late start on one engine: block 0 (n = 2) and block 1 (n = 1)
    out = governor.governed_blocks(traces, desc, p, 1, [10_000, 13_000])
    assert out[0].cap == governor.grant_cap(20_000, 10_000, 2, t_iter, 2, 16)
    assert out[1].cap == governor.grant_cap(20_000, 13_000, 1, t_iter, 2, 16)
    for o in out:
        assert o.iterations <= o.cap
        assert o.duration == t_dec + (o.iterations - 1) * t_iter
    # the first block's backstop lies ahead of its cap, so it never fires
    # before the cap, and a past deadline gives MIN_ITER
    past = governor.governed_blocks(traces, desc, p, 1, [30_000, 31_000])
    assert [o.cap for o in past] == [2, 2]
    assert all(o.iterations <= 2 for o in past)


def test_backstop_stops_a_block_that_started_late():
    p, inputs = _block(-1.5, bg=1, zc=384, cbs=2)
    desc = descriptor.Descriptor(tag=1, a=p.a, bg=1, qm=2, nl=1, rv=0, gov=True, min_iter=2,
                                 iter_limit=16, deadline=20_000)
    traces = [governor.trace_block(v, p, r, 16, 1) for r, v in enumerate(inputs)]
    t_iter, t_dec = governor.iteration_timing(p.bg, p.rows[0])
    rule = governor.for_block(desc, 2, 0, 0, t_iter, 1)
    # TIME jumps ahead by 14,000 cycles after the cap was granted, as after a write
    count, stop = governor.stop_decision(traces[0], False, False, rule,
                                         lambda k: t_dec + (k - 1) * t_iter + 14_000)
    threshold = governor.backstop_threshold(20_000, 2, 2, t_iter)
    expect = next(k for k in range(2, 17) if t_dec + (k - 1) * t_iter + 14_000 >= threshold)
    assert rule.cap > expect
    assert (count, stop) == (expect, STOP_DEADLINE)


# Words and descriptor fields against the shared header


def test_status_word_fields_match_header():
    h = _c_header()
    word = governor.BlockStatus(True, STOP_DEADLINE, 17, 33, 0xBEEF, 0x1234_5678).word()
    assert word & 1 and "1u << 0" in h["PUD_CBST_CRC_OK"]
    assert (word >> _shift(h["PUD_CBST_STOP"])) & 3 == STOP_DEADLINE
    assert (word >> _shift(h["PUD_CBST_ITERS"])) & 0x3F == 17
    assert (word >> _shift(h["PUD_CBST_CAP"])) & 0x3F == 33
    assert (word >> _shift(h["PUD_CBST_DURATION"])) & 0xFFFF == 0xBEEF
    assert word >> 32 == 0x1234_5678
    assert governor.unpack_status(word) == governor.BlockStatus(True, 3, 17, 33, 0xBEEF, 0x1234_5678)
    assert int(h["PUD_STOP_DEADLINE"].rstrip("u")) == STOP_DEADLINE
    assert int(h["PUD_STOP_CRC"].rstrip("u")) == STOP_CRC


def test_record_word3_matches_header():
    h = _c_header()
    summary = governor.JobSummary(capped=300, min_cap=5, late=True)
    word = governor.record_word3(0x0007, summary)
    assert word & 0xFFFF == 7
    assert (word >> _shift(h["PUD_COMP3_CAPPED"])) & 0xFF == 255
    assert (word >> _shift(h["PUD_COMP3_MIN_CAP"])) & 0x3F == 5
    assert word >> _shift(h["PUD_COMP3_LATE"]) & 1


def test_descriptor_fields_match_header():
    h = _c_header()
    d = descriptor.Descriptor(tag=5, a=100, bg=2, qm=2, nl=1, rv=0, gov=True, cbs=True, min_iter=7,
                              deadline=0xDEAD_BEEF)
    words = descriptor.pack(d)
    assert words[0] >> _shift(h["PUD_DESC0_GOV"]) & 1
    assert words[0] >> _shift(h["PUD_DESC0_CBS"]) & 1
    assert (words[6] >> _shift(h["PUD_DESC6_MIN_ITER"])) & 0x3F == 7
    assert words[int(h["PUD_DESC_WORD_DEADLINE"].rstrip("u"))] == 0xDEAD_BEEF
    back = descriptor.unpack(words)
    assert (back.gov, back.cbs, back.min_iter, back.deadline) == (True, True, 7, 0xDEAD_BEEF)
    plain = descriptor.pack(descriptor.Descriptor(tag=5, a=100, bg=2, qm=2, nl=1, rv=0))
    assert plain[0] >> 21 & 7 == 0 and plain[15] == 0 and plain[6] >> 16 == 0


def test_min_iter_checks():
    base = dict(snr=20.0, seed=4, bg=2, zc=52, iter_limit=6)
    s = session.build(session.Settings(gov=True, min_iter=6, **base))
    assert s.jobs[0].result.setup.errors == 0
    d = s.jobs[0].desc
    for bad in (0, 7):
        d.min_iter = bad
        assert receiver.derive(d).errors == 1 << receiver.ERR_DESC
    d.gov = False
    assert receiver.derive(d).errors == 0


# Governed jobs of a session


def _run(**kwargs):
    base = dict(snr=-1.0, seed=9, bg=1, zc=384, cbs=2, iter_limit=10, jobs=2, combine_seq=[0])
    base.update(kwargs)
    return session.build(session.Settings(**base))


def test_far_deadline_equals_ungoverned():
    plain = _run()
    far = _run(gov=True, block_status=True, min_iter=2, deadline="far")
    for a, b in zip(plain.jobs, far.jobs):
        assert np.array_equal(a.result.tb_bits, b.result.tb_bits)
        assert a.result.status == b.result.status
        assert a.result.record[:3] == b.result.record[:3]
        g = b.result.gov
        assert g.predicted and g.summary.capped == 0 and g.summary.min_cap == 10 and not g.summary.late
        for block, o in zip(a.result.decoded, g.outcomes):
            assert (block.iterations, block.stop, o.cap) == (o.iterations, o.stop, 10)
    assert dict(far.statistics())["capped"] == 0


def test_past_deadline_gives_min_iter():
    plain = _run()
    past = _run(gov=True, block_status=True, min_iter=3, deadline="past")
    stats = dict(past.statistics())
    for a, b in zip(plain.jobs, past.jobs):
        g = b.result.gov
        assert g.summary.late and g.summary.min_cap == 3 and g.summary.capped == 2
        assert b.result.record[3] >> 30 & 1
        for block, o in zip(a.result.decoded, g.outcomes):
            assert o.cap == 3
            if block.iterations <= 3:
                assert (o.iterations, o.stop) == (block.iterations, block.stop)
            else:
                assert (o.iterations, o.stop) == (3, STOP_LIMIT)
    assert stats["late"] == 2 and stats["capped"] == 4 and stats["dl_stop"] == 0


def test_block_status_alone_and_tb_beats():
    plain = _run(jobs=1)
    cbs = _run(jobs=1, block_status=True)
    a, b = plain.jobs[0].result, cbs.jobs[0].result
    assert a.record == b.record and a.status == b.status
    plain_beats = vectors.tb_beats(1, a.tb_bits, a.status)
    words = b.gov.summary.words
    beats = vectors.tb_beats(1, b.tb_bits, b.status, words)
    assert beats[:-1 - len(words)] == plain_beats[:-1] and beats[-1] == plain_beats[-1]
    p = b.setup.ulsch
    for word, block in zip(words, b.decoded):
        s = governor.unpack_status(word)
        t_iter, t_dec = governor.iteration_timing(p.bg, p.rows[0])
        assert (s.iterations, s.stop, s.cap) == (block.iterations, block.stop, 10)
        assert s.duration == t_dec + (block.iterations - 1) * t_iter
        assert s.crc_ok == receiver.nrcore.crc_check(block.bits, "24B")
    masks = governor.tb_masks(cbs.jobs[0])
    assert masks[-1] == governor.WORD_ALL and masks[-2] == governor.WORD_NO_T


def test_deadline_stops_count_apart_from_early_stops():
    p, inputs = _block(-1.5, bg=1, zc=384, cbs=2)
    results = [receiver.BlockResult(np.zeros(p.kp, np.uint8), 4, STOP_DEADLINE),
               receiver.BlockResult(np.zeros(p.kp, np.uint8), 2, STOP_CRC)]
    _, _, status = receiver.desegment(results, p)
    assert status >> 32 & 0xFF == 1
    assert status >> 56 & 0xFF == 1
    assert status >> 40 & 0xFFFF == 6


def test_uci_only_governed_job():
    s = session.build(session.Settings(tbs=0, ack=4, csi1=12, prb=4, gov=True, block_status=True, min_iter=1,
                                       deadline="past"))
    g = s.jobs[0].result.gov
    assert s.jobs[0].result.tb_bits is None
    assert g.summary.capped == 0 and g.summary.min_cap == 0 and not g.summary.late
    assert s.jobs[0].result.record[3] == 0


def test_train_deadlines_load():
    jobs = [(2, [5000, 5000], 1000), (1, [5000], 500)] * 6
    deadlines, period = governor.train_deadlines(jobs, 2, 16, 1.5)
    need = 9 * 5000
    assert period == pytest.approx(need / (1.5 * 12))
    assert deadlines[1] - deadlines[0] in (int(period), int(period) + 1)


def test_governed_mix_keeps_the_jobs_of_the_seed():
    from pudmodel import mix

    plain = mix.build(3, 8, decode=False)
    governed = mix.build(3, 8, decode=False, governed=True)
    drawn = 0
    for a, b in zip(plain.jobs, governed.jobs):
        words_a = descriptor.pack(a.desc)
        words_b = descriptor.pack(b.desc)
        drawn += b.desc.gov or b.desc.cbs
        assert words_a[0] & ~(3 << 22) == words_b[0] & ~(3 << 22)
        assert words_a[6] & 0xFFFF == words_b[6] & 0xFFFF
        assert words_a[1:6] == words_b[1:6] and words_a[7:15] == words_b[7:15] and words_a[16:] == words_b[16:]
        assert np.array_equal(a.llrs, b.llrs)
        if b.desc.gov:
            assert 1 <= b.desc.min_iter <= b.desc.iter_limit
    assert drawn > 0
