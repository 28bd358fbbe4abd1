import numpy as np
import pytest

from pudmodel import descriptor, receiver, session, vectors
from pudmodel.descriptor import SymbolRecord


def small_job(tag, nres=(5, 3), magic=descriptor.MAGIC):
    # QPSK, one layer: 10 and 6 LLRs, so two beats and one beat at 8 lanes
    symbols = [SymbolRecord(nre=n) for n in nres]
    desc = descriptor.Descriptor(tag=tag, a=0, bg=1, qm=2, nl=1, rv=0, magic=magic, symbols=symbols,
                                 g_ulsch=2 * sum(nres))
    return desc, receiver.derive(desc)


def beats_of(desc, values, lanes=8):
    return vectors.llr_beats(desc, np.asarray(values), lanes)


def test_clean_stream():
    d0, s0 = small_job(1)
    d1, s1 = small_job(2)
    stream = beats_of(d0, range(1, 17)) + beats_of(d1, range(20, 36))
    out, dropped = receiver.ingest(stream, [d0, d1], [s0, s1], 8)
    assert dropped == 0
    assert out[0].llrs.tolist() == list(range(1, 17)) and not out[0].frame_error
    assert out[1].llrs.tolist() == list(range(20, 36)) and not out[1].frame_error


def test_early_tlast_fills_erasures_and_drops_the_rest():
    d0, s0 = small_job(1)
    d1, s1 = small_job(2)
    first = vectors.frame_error(beats_of(d0, range(1, 17)), "early-tlast", 0)
    stream = first + beats_of(d1, range(20, 36))
    out, dropped = receiver.ingest(stream, [d0, d1], [s0, s1], 8)
    assert out[0].llrs.tolist() == list(range(1, 11)) + [0] * 6 and out[0].frame_error
    assert out[1].llrs.tolist() == list(range(20, 36)) and not out[1].frame_error
    assert dropped == 1


def test_missing_tlast_then_two_jobs_of_equal_length():
    descs, setups = zip(*[small_job(t) for t in (1, 2, 3)])
    stream = vectors.frame_error(beats_of(descs[0], range(1, 17)), "no-tlast", 1)
    stream += beats_of(descs[1], range(20, 36)) + beats_of(descs[2], range(40, 56))
    out, dropped = receiver.ingest(stream, list(descs), list(setups), 8)
    assert out[0].frame_error and out[0].llrs.tolist() == list(range(1, 17))
    assert out[1].llrs.tolist() == list(range(20, 36)) and not out[1].frame_error
    assert out[2].llrs.tolist() == list(range(40, 56)) and not out[2].frame_error
    assert dropped == 0


def test_job_start_inside_a_job():
    d0, s0 = small_job(1)
    d1, s1 = small_job(2)
    first = vectors.frame_error(beats_of(d0, range(1, 17)), "cut", 0)
    out, dropped = receiver.ingest(first + beats_of(d1, range(20, 36)), [d0, d1], [s0, s1], 8)
    assert out[0].llrs.tolist() == list(range(1, 11)) + [0] * 6 and out[0].frame_error
    assert out[1].llrs.tolist() == list(range(20, 36))


def test_rejected_job_is_drained():
    d0, s0 = small_job(1, magic=0x11)
    d1, s1 = small_job(2)
    assert s0.errors
    stream = beats_of(d0, range(1, 17)) + beats_of(d1, range(20, 36))
    out, dropped = receiver.ingest(stream, [d0, d1], [s0, s1], 8)
    assert out[0] is None and dropped == 0
    assert out[1].llrs.tolist() == list(range(20, 36))


@pytest.mark.parametrize("kind", ["bad-start", "bad-keep"])
def test_sideband_errors_keep_the_data(kind):
    d0, s0 = small_job(1)
    stream = vectors.frame_error(beats_of(d0, range(1, 17)), kind, 1)
    out, dropped = receiver.ingest(stream, [d0], [s0], 8)
    assert out[0].frame_error and out[0].llrs.tolist() == list(range(1, 17))


def test_session_with_errors_gives_flags_in_the_records():
    sess = session.build(session.Settings(
        bg=2, zc=52, jobs=4, combine_seq=[0, 0, 0, 0], snr=30.0, seed=3, bad_desc=[1],
        frame_errors=[(0, "no-tlast", 13), (0, "trailing", 0), (2, "cut", 5)],
    ))
    flags = [job.result.record[0] >> 16 & 0xFF for job in sess.jobs]
    assert flags == [1 << receiver.ERR_FRAME, 1 << receiver.ERR_DESC, 1 << receiver.ERR_FRAME, 0]
    assert sess.dropped == {16: 3, 8: 3}
    assert sess.decoded, sess.decode_error
    assert sess.jobs[0].result.status & 1 and sess.jobs[3].result.status & 1
    assert sess.jobs[1].result.tb_bits is None


def test_tb_packet_layout_of_the_chapter_example():
    bits = np.zeros(100, dtype=np.uint8)
    bits[0] = 1
    bits[99] = 1
    beats = vectors.tb_beats(0x1234, bits, 0xABCD)
    assert len(beats) == 3
    assert beats[0][2] == 0xFF and beats[1][2] == 0x1F
    assert beats[0][3] & 0xFF == 0x80
    assert beats[1][3] >> 32 & 0xFF == 0x10
    assert beats[2] == (0x11234, 1, 0xFF, 0xABCD)


def test_uci_packet_layout():
    beats = vectors.uci_beats(7, 1, np.arange(-20, 20))
    assert [b[1] for b in beats] == [0, 1]
    assert beats[1][2] == 0xFF and beats[0][0] == 7 | 1 << 16
    assert beats[0][3] & 0xFF == 0xEC


def test_records_carry_the_ring_index_and_lose_the_tag_on_a_first_beat_error():
    errors = [session.AxiError(0, "desc", 0), session.AxiError(2, "desc", 0, resp=receiver.RESP_DECERR),
              session.AxiError(2, "desc", 30)]
    sess = session.build(session.Settings(
        bg=2, zc=52, jobs=2, part1=True, ack=4, csi1=12, csi2=20, snr=30.0, seed=5, axi_errors=errors,
    ))
    assert [job.desc.part1 for job in sess.jobs] == [True, False, True, False]
    words = [job.result.record for job in sess.jobs]
    assert [w[3] for w in words] == [0, 1, 2, 3]
    for index in (0, 2):
        assert words[index][0] == 1 << 16 + receiver.ERR_DESC_AXI
        assert words[index][1:3] == [0, 0]
    for index in (1, 3):
        desc = sess.jobs[index].desc
        assert words[index][0] & 0xFFFF == desc.tag and not words[index][0] >> 16 & 0xFF
    assert sess.axi_errors[0][1] == session.RING_BASE and sess.axi_errors[1][1] == session.RING_BASE + 2 * 512


def test_a_later_beat_keeps_the_tag_and_part1():
    sess = session.build(session.Settings(
        bg=2, zc=52, jobs=1, part1=True, ack=4, csi1=12, csi2=20, snr=30.0, seed=5,
        axi_errors=[session.AxiError(0, "desc", 63)],
    ))
    word = sess.jobs[0].result.record[0]
    assert word & 0xFFFF == sess.jobs[0].desc.tag and word >> 26 & 1
    assert word >> 16 & 0xFF == 1 << receiver.ERR_DESC_AXI


def test_a_descriptor_beat_past_the_burst_is_refused():
    with pytest.raises(ValueError):
        session.build(session.Settings(bg=2, zc=52, jobs=1, snr=30.0, seed=5,
                                       axi_errors=[session.AxiError(0, "desc", 64)]))
