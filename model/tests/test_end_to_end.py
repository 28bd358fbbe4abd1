import os
import subprocess
import sys

import numpy as np
import pytest

from pudmodel import coding, nrcore, receiver, session, vectors

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))


def run(**kwargs):
    defaults = dict(snr=30.0, seed=11)
    defaults.update(kwargs)
    return session.build(session.Settings(**defaults))


def check_uci(job):
    """Recovered UCI signs agree with the code words that were sent."""
    desc = job.desc
    for name, o in (("ack", desc.o_ack), ("csi1", desc.o_csi1), ("csi2", desc.o_csi2)):
        packets = job.result.uci.get(name, [])
        if o == 0 or (name == "csi2" and desc.part1):
            assert packets == []
            continue
        words = job.tx.uci_words[name]
        u = job.result.setup.uci[name]
        assert len(packets) == len(words) == (u.segments if u.mode == nrcore.UCI_POLAR else 1)
        for word, packet in zip(words, packets):
            if u.mode == nrcore.UCI_SMALL:
                payload = job.tx.uci_payload[name]
                expected = [payload[0]] if o == 1 else [payload[0], payload[1], payload[0] ^ payload[1]]
                assert np.array_equal(packet > 0, np.array(expected) == 0)
                continue
            known = np.ones(packet.size, dtype=bool)
            if u.mode == nrcore.UCI_POLAR and u.rm_type != nrcore.RM_REPEAT:
                y_index = np.empty(u.n, dtype=np.int64)
                y_index[coding.subblock_permutation(u.n)] = np.arange(u.n)
                if u.rm_type == nrcore.RM_PUNCTURE:
                    hole = y_index < u.n - u.e
                    assert not packet[hole].any()
                else:
                    hole = y_index >= u.e
                    assert (packet[hole] == 127).all()
                known = ~hole
            elif u.mode == nrcore.UCI_RM and u.e < 32:
                known[u.e:] = False
            sure = known & (packet != 0)
            assert np.array_equal(packet[sure] > 0, word[sure] == 0)
            assert sure.sum() >= 0.5 * known.sum()


def check_decoded(sess):
    assert sess.decoded, sess.decode_error
    for job in sess.jobs:
        check_uci(job)
        if job.result.setup.has_ulsch:
            assert job.result.status & 1, job.desc
            assert np.array_equal(job.result.tb_bits, job.tb_bits)


@pytest.mark.parametrize("bg,zc,qm,layers,uci", [
    (1, 384, 2, 1, (0, 0, 0)),
    (1, 2, 2, 1, (1, 0, 0)),
    (2, 3, 4, 1, (2, 3, 0)),
    (2, 384, 6, 2, (4, 20, 60)),
    (2, 52, 8, 4, (2, 12, 40)),
    (1, 208, 1, 1, (3, 0, 0)),
    (1, 15, 2, 1, (0, 0, 0)),
])
def test_decodes_at_high_snr(bg, zc, qm, layers, uci):
    sess = run(bg=bg, zc=zc, qm=qm, layers=layers, ack=uci[0], csi1=uci[1], csi2=uci[2])
    assert sess.jobs[0].result.setup.ulsch.zc == zc
    check_decoded(sess)


def test_three_blocks_and_rv3_through_fillers():
    sess = run(bg=1, zc=384, cbs=3, qm=4, rv_seq=[0, 3], tbs=24000, ack=2, csi1=8)
    p = sess.jobs[1].result.setup.ulsch
    assert p.c == 3 and p.f > 0 and p.k0nf + p.e[0] > p.nf_len
    check_decoded(sess)


def test_uci_only_job():
    sess = run(bg=1, zc=384, tbs=0, ack=2, csi1=30, csi2=100)
    job = sess.jobs[0]
    assert not job.result.setup.has_ulsch and job.result.tb_bits is None
    assert job.result.record[0] >> 25 & 1 == 0
    check_uci(job)


def test_two_bit_ack_punctures_data_on_hop_boundary():
    sess = run(bg=2, zc=52, qm=2, ack=2, snr=25.0)
    job = sess.jobs[0]
    desc = job.desc
    first_hop2 = next(i for i, s in enumerate(desc.symbols) if s.hop)
    assert desc.symbols[first_hop2 + 1].ack_cnt > 0
    values, cbits = receiver.descramble(job.llrs, desc)
    streams = receiver.demultiplex(values, cbits, job.result.setup)
    zeros = np.count_nonzero(streams["ulsch"][0] == 0)
    assert zeros >= desc.g_ack
    check_decoded(sess)


def test_retransmission_at_another_modulation_order_combines():
    sess = run(bg=2, zc=52, qm_seq=[2, 4], rv_seq=[0, 2], snr=4.0, llr_scale=1.0)
    first, second = sess.jobs
    assert second.desc.combine and second.desc.qm == 4
    assert first.result.setup.ulsch.e0 != second.result.setup.ulsch.e0
    p = second.result.setup.ulsch
    new1, touched1 = first.result.blocks[0]
    new2, touched2 = second.result.blocks[0]
    combined = np.clip(new1 + new2, -127, 127)
    assert np.array_equal(second.result.engine_inputs[0], combined)
    base = receiver.block_address(second.desc, 0)
    for line in range(p.nlines):
        expect = np.zeros(32, dtype=np.int64)
        stop = min(32, p.nf_len - 32 * line)
        expect[:stop] = combined[32 * line:32 * line + stop]
        assert np.array_equal(sess.memory_after[base + 32 * line], expect)


def test_combining_job_keeps_untouched_lines():
    sess = run(bg=1, zc=384, qm=8, rate=0.9, combine_seq=[1], snr=30.0, decode=False)
    job = sess.jobs[0]
    p = job.result.setup.ulsch
    new, touched = job.result.blocks[0]
    assert not touched.all()
    base = receiver.block_address(job.desc, 0)
    for line in range(p.nlines):
        address = base + 32 * line
        before = sess.memory_before[address]
        after = sess.memory_after[address]
        if touched[line]:
            expect = np.clip(before + np.pad(new, (0, 32 * p.nlines - p.nf_len))[32 * line:32 * line + 32], -127, 127)
            expect[max(0, p.nf_len - 32 * line):] = 0
            assert np.array_equal(after, expect)
        else:
            assert np.array_equal(after, before)


def test_new_transmission_overwrites_every_line():
    sess = run(bg=2, zc=52, rate=0.9, decode=False)
    job = sess.jobs[0]
    p = job.result.setup.ulsch
    new, touched = job.result.blocks[0]
    assert not touched.all()
    base = receiver.block_address(job.desc, 0)
    flat = np.concatenate([sess.memory_after[base + 32 * line] for line in range(p.nlines)])
    assert np.array_equal(flat[:p.nf_len], new) and not flat[p.nf_len:].any()


def test_four_transmissions_on_one_process():
    sess = run(bg=1, zc=384, qm=2, jobs=4, rv_seq=[0, 2, 3, 1], snr=30.0)
    assert [j.desc.rv for j in sess.jobs] == [0, 2, 3, 1]
    assert [j.desc.combine for j in sess.jobs] == [False, True, True, True]
    assert all(j.result.setup.ulsch.rows == (46,) for j in sess.jobs[1:])
    check_decoded(sess)


def test_part1_pass_then_full_job():
    sess = run(bg=2, zc=52, ack=3, csi1=20, csi2=60, part1=True)
    first, second = sess.jobs
    assert first.desc.part1 and not second.desc.part1
    assert first.result.tb_bits is None and "csi2" not in first.result.uci
    for name in ("ack", "csi1"):
        for a, b in zip(first.result.uci[name], second.result.uci[name]):
            assert np.array_equal(a, b)
    assert first.result.record[0] >> 26 & 1 == 1
    check_decoded(sess)


def test_llr_beats_rebuild_the_stream():
    sess = run(bg=2, zc=52, qm=6, layers=3, ack=2, csi1=6, decode=False)
    job = sess.jobs[0]
    for lanes in (16, 8):
        beats = vectors.llr_beats(job.desc, job.llrs, lanes)
        assert beats[0][0] == 3 and beats[-1][1] == 1
        assert sum(b[1] for b in beats) == 1
        values = []
        for tuser, tlast, tkeep, data, symbol in beats:
            tdata = vectors.lanes_to_int(data, 8)
            for lane in range(lanes):
                if tkeep >> lane & 1:
                    byte = tdata >> (8 * lane) & 0xFF
                    values.append(byte - 256 if byte > 127 else byte)
        assert np.array_equal(values, job.llrs)
        starts = sum(b[0] & 1 for b in beats)
        assert starts == len(job.desc.symbols)


def test_command_line_writes_every_file(tmp_path):
    out = tmp_path / "vec"
    cmd = [sys.executable, os.path.join(ROOT, "model", "pusch.py"), "--bg", "2", "--zc", "52", "--qm", "4",
           "--layers", "2", "--rv", "0", "--ack", "2", "--csi1", "12", "--csi2", "40", "--snr", "20",
           "--seed", "7", "--out", str(out)]
    done = subprocess.run(cmd, capture_output=True, text=True, check=True)
    assert done.stdout.startswith("wrote 1 job")
    for name in ("job.txt", "desc.txt", "llr16.txt", "llr8.txt", "ack.txt", "csi1.txt", "csi2.txt",
                 "tb.txt", "comp.txt", "harq_before.txt", "harq_after.txt", "axi_err.txt"):
        assert (out / name).exists(), name
    keys = dict(line.split() for line in (out / "job.txt").read_text().splitlines() if not line.startswith("#"))
    assert int(keys["llr_beats16"], 16) == len((out / "llr16.txt").read_text().splitlines())
    assert len((out / "desc.txt").read_text().splitlines()) == 128
    for line in (out / "ack.txt").read_text().splitlines():
        assert [len(f) for f in line.split()] == [5, 1, 8, 64]
    for line in (out / "tb.txt").read_text().splitlines():
        assert [len(f) for f in line.split()] == [5, 1, 2, 16]
    for line in (out / "harq_after.txt").read_text().splitlines():
        assert [len(f) for f in line.split()] == [10, 64]
    comp = (out / "comp.txt").read_text().split()
    assert len(comp) == 4 and int(comp[0], 16) >> 24 & 3 == 3


def test_help_names_every_option():
    done = subprocess.run([sys.executable, os.path.join(ROOT, "model", "pusch.py"), "--help"],
                          capture_output=True, text=True, check=True)
    for option in ("--bg", "--zc", "--qm", "--layers", "--rv", "--ack", "--csi1", "--csi2", "--snr",
                   "--seed", "--out", "--jobs", "--rv-seq", "--qm-seq", "--combine-seq", "--part1"):
        assert option in done.stdout


def test_combining_recovers_what_rv1_alone_cannot():
    alone = run(bg=1, zc=384, qm=2, rv=1, snr=-1.0, seed=5)
    assert not alone.jobs[0].result.status & 1
    sess = run(bg=1, zc=384, qm=2, jobs=4, rv_seq=[0, 2, 3, 1], snr=-1.0, seed=5)
    assert sess.jobs[-1].desc.rv == 1 and sess.jobs[-1].result.status & 1
    assert np.array_equal(sess.jobs[-1].result.tb_bits, sess.jobs[-1].tb_bits)


def test_limited_circular_buffer():
    sess = run(bg=1, zc=384, qm=4, nref=20000, rv_seq=[0, 2], snr=30.0)
    p = sess.jobs[1].result.setup.ulsch
    assert p.ncb == 20000 and p.nf_len == 20000 and p.k0 == (33 * 20000 // 25344) * 384
    check_decoded(sess)


def test_filler_gap_of_the_review_case():
    sess = run(bg=1, zc=384, qm=2, tbs=8048)
    p = sess.jobs[0].result.setup.ulsch
    assert p.f == 376 and p.fs == 8072 - 2 * 384
    check_decoded(sess)


@pytest.mark.parametrize("combine_seq", [[0, 1, 1], [1, 1]])
def test_jobs_back_to_back_on_one_process(combine_seq):
    sess = run(bg=1, zc=384, cbs=3, qm=4, combine_seq=combine_seq, rv_seq=[0, 2, 3], tbs=24000,
               rate=0.8, decode=False)
    expect = {k: v.copy() for k, v in sess.memory_before.items()}
    for job in sess.jobs:
        p = job.result.setup.ulsch
        assert p.c == 3
        for r, (new, touched) in enumerate(job.result.blocks):
            base = receiver.block_address(job.desc, r)
            padded = np.zeros(32 * p.nlines, dtype=np.int64)
            padded[:p.nf_len] = new
            for line in range(p.nlines):
                if job.desc.combine and not touched[line]:
                    continue
                value = padded[32 * line:32 * line + 32]
                if job.desc.combine:
                    value = np.clip(expect[base + 32 * line] + value, -127, 127)
                    value[max(0, p.nf_len - 32 * line):] = 0
                expect[base + 32 * line] = value
    assert expect.keys() == sess.memory_after.keys()
    for address in expect:
        assert np.array_equal(expect[address], sess.memory_after[address]), hex(address)


def test_command_line_sequences_and_errors(tmp_path):
    out = tmp_path / "seq"
    cmd = [sys.executable, os.path.join(ROOT, "model", "pusch.py"), "--bg", "2", "--zc", "52", "--jobs", "3",
           "--rv-seq", "0,2", "--qm-seq", "2,4", "--combine-seq", "0,1,0", "--process-seq", "1,1,2", "--part1",
           "--ack", "2", "--csi1", "8", "--bad-desc", "2", "--frame-error", "1:early-tlast:6", "--records",
           "--out", str(out)]
    done = subprocess.run(cmd, capture_output=True, text=True, check=True)
    assert done.stdout.startswith("wrote 6 job(s)")
    comp = [line.split() for line in (out / "comp.txt").read_text().splitlines()]
    flags = [int(words[0], 16) >> 16 & 0xFF for words in comp]
    assert flags == [0, 2, 1, 0, 0, 0]
    part1 = [int(words[0], 16) >> 26 & 1 for words in comp]
    assert part1 == [1, 0, 1, 0, 1, 0]
    assert len((out / "rec_ijob.txt").read_text().splitlines()) == 6
    assert len((out / "rec_hblk.txt").read_text().splitlines()) == 3
    stats = dict(line.split() for line in (out / "stats.txt").read_text().splitlines())
    assert int(stats["jobs"], 16) == 6 and int(stats["desc_err"], 16) == 1
    assert int(stats["blocks"], 16) == 3 and int(stats["frame_err16"], 16) >= 1


def test_failed_harq_read_is_taken_as_zeros():
    sess = run(bg=2, zc=52, rv_seq=[0, 0], harq_errors=[(1, 0, 3)], snr=3.0, llr_scale=1.0, decode=False)
    first, second = sess.jobs
    assert second.result.record[0] >> 16 & 0xFF == 1 << receiver.ERR_HARQ_AXI
    assert first.result.record[0] >> 16 & 0xFF == 0
    address = receiver.block_address(second.desc, 0) + 32 * 3
    assert sess.read_errors == [(address, 1)]
    new, touched = second.result.blocks[0]
    assert touched[3]
    assert np.array_equal(sess.memory_after[address], new[96:128])
    assert np.array_equal(second.result.engine_inputs[0][96:128], new[96:128])
    assert not np.array_equal(second.result.engine_inputs[0][64:96], new[64:96])


def test_failed_harq_writes_mark_the_job_and_decerr_writes_nothing():
    base = dict(bg=2, zc=52, qm=4, rv_seq=[0, 2], snr=30.0, decode=False)
    clean = run(**base)
    first = receiver.block_address(clean.jobs[0].desc, 0)
    retx = clean.jobs[1].result.writes[0]
    errors = [session.AxiError(0, "harq-write", 1, 0, receiver.RESP_DECERR),
              session.AxiError(1, "harq-write", (retx - first) // 512, 0, receiver.RESP_SLVERR)]
    sess = run(**base, axi_errors=errors)
    assert sess.axi_errors == [(session.PORT_HARQ_B, first + 512, 1, receiver.RESP_DECERR),
                               (session.PORT_HARQ_B, retx, 2, receiver.RESP_SLVERR)]
    for job in sess.jobs:
        assert job.result.record[0] >> 16 & 0xFF == 1 << receiver.ERR_HARQ_AXI
    assert dict(sess.statistics())["axi_err"] == 2

    # The second job reads back the old values of the dropped burst
    new, touched = sess.jobs[1].result.blocks[0]
    for line in range(16, min(32, clean.jobs[0].result.setup.ulsch.nlines)):
        old = sess.memory_before[first + 32 * line]
        expect = np.clip(old + np.pad(new, (0, 32))[32 * line:32 * line + 32], -127, 127)
        expect[max(0, new.size - 32 * line):] = 0
        assert np.array_equal(sess.jobs[1].result.engine_inputs[0][32 * line:32 * line + 32],
                              expect[:max(0, min(32, new.size - 32 * line))])
        if not touched[line]:
            assert np.array_equal(sess.memory_after[first + 32 * line], old)

    # The SLVERR burst is written as if it had passed
    for line in range(16):
        address = retx + 32 * line
        assert np.array_equal(sess.memory_after[address], clean.memory_after[address])


def test_failed_descriptor_read_rejects_the_job_alone():
    base = dict(bg=2, zc=52, jobs=3, combine_seq=[0, 0, 0], process_seq=[0, 1, 2], ack=4, csi1=12, snr=30.0,
                bad_desc=[2])
    errors = [session.AxiError(1, "desc", 5, resp=receiver.RESP_DECERR),
              session.AxiError(1, "desc", 63), session.AxiError(2, "desc", 1)]
    sess = run(**base, axi_errors=errors)
    flags = [job.result.record[0] >> 16 & 0xFF for job in sess.jobs]
    assert flags == [0, 1 << receiver.ERR_DESC_AXI, 1 << receiver.ERR_DESC_AXI]
    assert [job.result.record[0] & 0xFFFF for job in sess.jobs] == [job.desc.tag for job in sess.jobs]
    assert sess.jobs[1].result.uci == {} and sess.jobs[1].result.tb_bits is None
    stats = dict(sess.statistics())
    assert stats["desc_err"] == 0 and stats["axi_err"] == 3 and stats["jobs"] == 3
    ring = session.RING_BASE + session.DESC_BYTES
    assert [e[:2] for e in sess.axi_errors] == [(0, ring + 40), (0, ring + 504), (0, ring + 512 + 8)]
    # The rejected job's region is not in the memory image, so any access to it shows
    assert receiver.block_address(sess.jobs[1].desc, 0) not in sess.memory_before
    assert sess.jobs[0].result.status & 1


@pytest.mark.parametrize("error", [session.AxiError(0, "desc", 64), session.AxiError(0, "harq-read", 0),
                                   session.AxiError(1, "harq-write", 0, 3), session.AxiError(2, "desc", 1)])
def test_impossible_axi_errors_are_refused(error):
    with pytest.raises(ValueError):
        run(bg=2, zc=52, rv_seq=[0, 2], decode=False, axi_errors=[error])
