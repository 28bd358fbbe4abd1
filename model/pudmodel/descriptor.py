"""Job descriptor layout of the interface specification (128 words)."""

from dataclasses import dataclass, field

DESC_WORDS = 128
MAGIC = 0xA5
SYMBOL_BASE = 16
SYMBOL_WORDS = 5
MAX_SYMBOLS = 14


@dataclass
class SymbolRecord:
    nre: int
    hop: bool = False
    dmrs: bool = False
    rsv_cnt: int = 0
    rsv_d: int = 0
    ack_cnt: int = 0
    ack_d: int = 0
    csi1_cnt: int = 0
    csi1_d: int = 0
    csi2_cnt: int = 0
    csi2_d: int = 0


@dataclass
class Descriptor:
    tag: int
    a: int
    bg: int
    qm: int
    nl: int
    rv: int
    part1: bool = False
    bypass: bool = False
    combine: bool = False
    es_syn: bool = True
    es_crc: bool = True
    harq4: bool = False
    gov: bool = False
    cbs: bool = False
    soft: bool = False
    urgent: bool = False
    min_iter: int = 0
    deadline: int = 0
    magic: int = MAGIC
    iter_limit: int = 8
    offset: int = 1
    process: int = 0
    harq_base: int = 0
    proc_stride: int = 0
    nref: int = 0
    rnti: int = 0
    nid: int = 0
    o_ack: int = 0
    g_ack: int = 0
    o_csi1: int = 0
    g_csi1: int = 0
    o_csi2: int = 0
    g_csi2: int = 0
    g_ulsch: int = 0
    symbols: list = field(default_factory=list)

    @property
    def c_init(self):
        return self.rnti * 2 ** 15 + self.nid


def _field(word, low, width):
    return (word >> low) & ((1 << width) - 1)


def pack(desc):
    words = [0] * DESC_WORDS
    words[0] = (
        (desc.tag & 0xFFFF)
        | int(desc.part1) << 16
        | int(desc.bypass) << 17
        | int(desc.combine) << 18
        | int(desc.es_syn) << 19
        | int(desc.es_crc) << 20
        | int(desc.harq4) << 21
        | int(desc.gov) << 22
        | int(desc.cbs) << 23
        | (desc.magic & 0xFF) << 24
    )
    words[1] = (desc.a & 0x1FFFFF) | (desc.bg - 1) << 24 | (desc.qm & 0xF) << 28
    words[2] = (
        (desc.nl & 0x7)
        | (desc.rv & 0x3) << 4
        | (len(desc.symbols) & 0xF) << 8
        | (desc.iter_limit & 0x3F) << 16
        | (desc.offset & 0xF) << 24
        | (desc.process & 0xF) << 28
    )
    words[3] = desc.harq_base & 0xFFFFFE00
    words[4] = (desc.harq_base >> 32) & 0xFF
    words[5] = desc.proc_stride & 0xFFFFFE00
    words[6] = desc.nref & 0x7FFF | (desc.min_iter & 0x3F) << 16 | int(desc.soft) << 24 | int(desc.urgent) << 25
    words[7] = (desc.rnti & 0xFFFF) | (desc.nid & 0x3FF) << 16
    words[8] = desc.o_ack & 0x7FF
    words[9] = desc.g_ack & 0x1FFFFF
    words[10] = desc.o_csi1 & 0x7FF
    words[11] = desc.g_csi1 & 0x1FFFFF
    words[12] = desc.o_csi2 & 0x7FF
    words[13] = desc.g_csi2 & 0x1FFFFF
    words[14] = desc.g_ulsch & 0x1FFFFF
    words[15] = desc.deadline & 0xFFFFFFFF
    for s, sym in enumerate(desc.symbols):
        base = SYMBOL_BASE + SYMBOL_WORDS * s
        words[base] = (sym.nre & 0xFFF) | int(sym.hop) << 12 | int(sym.dmrs) << 13
        words[base + 1] = (sym.rsv_cnt & 0xFFF) | (sym.rsv_d & 0xFFF) << 16
        words[base + 2] = (sym.ack_cnt & 0xFFF) | (sym.ack_d & 0xFFF) << 16
        words[base + 3] = (sym.csi1_cnt & 0xFFF) | (sym.csi1_d & 0xFFF) << 16
        words[base + 4] = (sym.csi2_cnt & 0xFFF) | (sym.csi2_d & 0xFFF) << 16
    return words


def unpack(words):
    w = words
    nsym = _field(w[2], 8, 4)
    desc = Descriptor(
        tag=_field(w[0], 0, 16),
        part1=bool(_field(w[0], 16, 1)),
        bypass=bool(_field(w[0], 17, 1)),
        combine=bool(_field(w[0], 18, 1)),
        es_syn=bool(_field(w[0], 19, 1)),
        es_crc=bool(_field(w[0], 20, 1)),
        harq4=bool(_field(w[0], 21, 1)),
        gov=bool(_field(w[0], 22, 1)),
        cbs=bool(_field(w[0], 23, 1)),
        min_iter=_field(w[6], 16, 6),
        soft=bool(_field(w[6], 24, 1)),
        urgent=bool(_field(w[6], 25, 1)),
        deadline=w[15] & 0xFFFFFFFF,
        magic=_field(w[0], 24, 8),
        a=_field(w[1], 0, 21),
        bg=_field(w[1], 24, 1) + 1,
        qm=_field(w[1], 28, 4),
        nl=_field(w[2], 0, 3),
        rv=_field(w[2], 4, 2),
        iter_limit=_field(w[2], 16, 6),
        offset=_field(w[2], 24, 4),
        process=_field(w[2], 28, 4),
        harq_base=(w[3] & 0xFFFFFE00) | _field(w[4], 0, 8) << 32,
        proc_stride=w[5] & 0xFFFFFE00,
        nref=_field(w[6], 0, 15),
        rnti=_field(w[7], 0, 16),
        nid=_field(w[7], 16, 10),
        o_ack=_field(w[8], 0, 11),
        g_ack=_field(w[9], 0, 21),
        o_csi1=_field(w[10], 0, 11),
        g_csi1=_field(w[11], 0, 21),
        o_csi2=_field(w[12], 0, 11),
        g_csi2=_field(w[13], 0, 21),
        g_ulsch=_field(w[14], 0, 21),
    )
    for s in range(min(nsym, MAX_SYMBOLS)):
        base = SYMBOL_BASE + SYMBOL_WORDS * s
        desc.symbols.append(SymbolRecord(
            nre=_field(w[base], 0, 12),
            hop=bool(_field(w[base], 12, 1)),
            dmrs=bool(_field(w[base], 13, 1)),
            rsv_cnt=_field(w[base + 1], 0, 12),
            rsv_d=_field(w[base + 1], 16, 12),
            ack_cnt=_field(w[base + 2], 0, 12),
            ack_d=_field(w[base + 2], 16, 12),
            csi1_cnt=_field(w[base + 3], 0, 12),
            csi1_d=_field(w[base + 3], 16, 12),
            csi2_cnt=_field(w[base + 4], 0, 12),
            csi2_d=_field(w[base + 4], 16, 12),
        ))
    desc.nsym_field = nsym
    return desc
