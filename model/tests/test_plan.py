import numpy as np
import pytest

from pudmodel import descriptor, plan, receiver, transmitter
from pudmodel.descriptor import SymbolRecord

CONFIGS = [
    # (O_ack, O_csi1, O_csi2), PRBs, symbols, hops, NL, Qm, sum K
    ((4, 12, 40), 3, 14, 2, 4, 8, 8448),
    ((2, 6, 20), 1, 14, 2, 2, 4, 520),
    ((1, 0, 0), 2, 14, 2, 1, 2, 1000),
    ((2, 30, 100), 10, 14, 1, 1, 6, 8448 * 2),
    ((71, 200, 400), 20, 12, 2, 2, 2, 8448),
    ((2, 20, 60), 4, 14, 2, 1, 2, 0),
    ((11, 40, 0), 4, 10, 1, 1, 4, 0),
]


@pytest.mark.parametrize("o,prb,nsym,hops,nl,qm,sum_k", CONFIGS)
def test_demultiplexer_follows_the_plan(o, prb, nsym, hops, nl, qm, sum_k):
    job_plan = plan.build_plan(o, prb, nsym, hops, nl, qm, sum_k)
    has_ulsch = sum_k > 0
    sent = plan.sent_symbols(job_plan)
    records = transmitter.descriptor_symbols(job_plan)
    tx_owners = plan.re_owners(job_plan, o[0], has_ulsch)
    tx_by_symbol = [owners for sym, owners in zip(job_plan.symbols, tx_owners) if sym.nre > 0]
    for record, (owner, punct) in zip(records, tx_by_symbol):
        rx_owner, rx_punct = receiver.symbol_classes(record, o[0] <= 2, has_ulsch)
        assert np.array_equal(owner, rx_owner)
        assert np.array_equal(punct, rx_punct)
    assert len(records) == len(sent)
    lpr = nl * qm
    g = job_plan.g
    assert g["ack"] == lpr * job_plan.q_prime["ack"]
    assert g["csi1"] == lpr * job_plan.q_prime["csi1"]
    assert g["csi2"] == lpr * job_plan.q_prime["csi2"]
    desc = descriptor.Descriptor(
        tag=1, a=1000 if has_ulsch else 0, bg=1, qm=qm, nl=nl, rv=0,
        o_ack=o[0], g_ack=g["ack"], o_csi1=o[1], g_csi1=g["csi1"], o_csi2=o[2], g_csi2=g["csi2"],
        g_ulsch=g["ulsch"], symbols=records,
    )
    setup = receiver.derive(descriptor.unpack(descriptor.pack(desc)))
    assert setup.errors == 0


def test_interface_example_small_ack_on_reserved():
    record = SymbolRecord(nre=120, rsv_cnt=40, rsv_d=3, ack_cnt=20, ack_d=2)
    owner, punct = receiver.symbol_classes(record, True, True)
    assert list(np.nonzero(punct)[0]) == list(range(0, 115, 6))
    assert (owner == plan.ULSCH).all()


def test_small_ack_on_the_first_symbol_of_the_second_hop():
    job_plan = plan.build_plan((2, 0, 0), 4, 14, 2, 1, 2, 2000)
    sent = plan.sent_symbols(job_plan)
    second = next(i for i, s in enumerate(sent) if s.hop_start)
    assert sent[second].dmrs
    assert sent[second + 1].counts["rsv"] > 0 and sent[second + 1].counts["ack"] > 0
    assert all(s.counts["ack"] == 0 for s in sent[:second] if s.dmrs)


def test_descriptor_round_trip():
    desc = descriptor.Descriptor(
        tag=0xBEEF, a=123456, bg=2, qm=6, nl=3, rv=3, part1=True, bypass=True, combine=True,
        es_syn=False, es_crc=True, iter_limit=63, offset=15, process=15,
        harq_base=0xAB_CDEF_1200, proc_stride=0x1234_5600, nref=25344, rnti=0xFFFF, nid=1023,
        o_ack=1706, g_ack=0x1FFFFF, o_csi1=5, g_csi1=6, o_csi2=7, g_csi2=8, g_ulsch=9,
        symbols=[SymbolRecord(nre=4095 - s, hop=s == 7, dmrs=s in (0, 7), rsv_cnt=s, rsv_d=2 * s,
                              ack_cnt=3 * s, ack_d=4 * s, csi1_cnt=5 * s, csi1_d=6 * s,
                              csi2_cnt=7 * s, csi2_d=8 * s) for s in range(14)],
    )
    words = descriptor.pack(desc)
    assert len(words) == 128 and words[0] >> 24 == 0xA5
    back = descriptor.unpack(words)
    for name in desc.__dataclass_fields__:
        assert getattr(back, name) == getattr(desc, name), name


@pytest.mark.parametrize("word,bit", [(0, 24), (1, 28), (2, 0), (2, 8), (2, 16)])
def test_front_end_rejects_bad_fields(word, bit):
    job_plan = plan.build_plan((0, 0, 0), 2, 14, 2, 1, 2, 1000)
    desc = descriptor.Descriptor(tag=1, a=400, bg=2, qm=2, nl=1, rv=0, g_ulsch=job_plan.g["ulsch"],
                                 symbols=transmitter.descriptor_symbols(job_plan))
    words = descriptor.pack(desc)
    assert receiver.derive(descriptor.unpack(words)).errors == 0
    mask = {24: 0xFF, 28: 0xF, 0: 0x7, 8: 0xF, 16: 0x3F}[bit]
    words[word] &= ~(mask << bit)
    assert receiver.derive(descriptor.unpack(words)).errors == 1 << receiver.ERR_DESC


def _field(word, record, name):
    from pudmodel import records
    msb, lsb = records.field_map()[record][name]
    return word >> lsb & ((1 << (msb - lsb + 1)) - 1)


def test_front_end_records_of_the_chapter_example():
    from pudmodel import records
    job_plan = plan.build_plan((71, 0, 0), 40, 14, 2, 1, 2, 2 * 4576)
    desc = descriptor.Descriptor(
        tag=0x42, a=8448, bg=1, qm=2, nl=1, rv=0, harq_base=0x1_0000_0000, proc_stride=2 * 25600,
        process=3, o_ack=71, g_ack=job_plan.g["ack"], g_ulsch=job_plan.g["ulsch"],
        symbols=transmitter.descriptor_symbols(job_plan),
    )
    out = records.job_records(17, desc)
    assert [len(out[name]) for name in ("IJOB", "SREC", "UJOB", "LJOB", "HBLK", "ECMD")] == [1, 14, 3, 1, 2, 2]
    ecmd = out["ECMD"][1]
    assert _field(ecmd, "ECMD", "SLOT") == 1 and _field(ecmd, "ECMD", "CB") == 1
    assert [_field(ecmd, "ECMD", f) for f in ("C", "ILS", "ZC", "KP", "F", "A", "TAG")] == [2, 6, 208, 4260, 316, 8448, 0x42]
    hblk = out["HBLK"][1]
    assert _field(hblk, "HBLK", "ADDR") == 0x1_0000_0000 + 3 * 2 * 25600 + 25600
    assert _field(hblk, "HBLK", "LAST_CB") == 1
    ujob = out["UJOB"][0]
    assert _field(ujob, "UJOB", "MODE") == 3 and _field(ujob, "UJOB", "ETOTAL") == job_plan.g["ack"]
    assert _field(out["SREC"][-1], "SREC", "LAST") == 1
    assert _field(out["IJOB"][0], "IJOB", "ACK_SMALL") == 0
    desc.magic = 0
    rejected = records.job_records(17, desc)
    assert rejected["IJOB"] and not rejected["SREC"]
    assert _field(rejected["IJOB"][0], "IJOB", "DRAIN") == 1
