"""Front-end records of every job, packed as the shared Verilog include lays them out."""

import os
import re
from functools import lru_cache

from . import nrcore, receiver

DEFS = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "rtl", "include", "pud_defs.vh")
SLOTS = 16


@lru_cache(maxsize=None)
def field_map(path=DEFS):
    """{record: {field: (msb, lsb)}} from the `define lines of the include."""
    fields = {}
    pattern = re.compile(r"`define\s+PUD_(IJOB|SREC|UJOB|LJOB|HBLK|ECMD)_(\w+)\s+(\d+)(?::(\d+))?\s*$")
    with open(path) as text:
        for line in text:
            match = pattern.match(line.strip())
            if not match:
                continue
            record, name, msb, lsb = match.groups()
            if name == "W":
                continue
            msb = int(msb)
            fields.setdefault(record, {})[name] = (msb, int(lsb) if lsb is not None else msb)
    return fields


def pack(record, values):
    layout = field_map()[record]
    word = 0
    for name, value in values.items():
        msb, lsb = layout[name]
        width = msb - lsb + 1
        if value < 0 or value >= 1 << width:
            raise ValueError(f"{record}.{name} = {value} does not fit {width} bits")
        word |= value << lsb
    return word


def job_records(job_index, desc):
    """All records of one job as {record: [packed words]} in queue order."""
    setup = receiver.derive(desc)
    slot = job_index % SLOTS
    out = {name: [] for name in ("IJOB", "SREC", "UJOB", "LJOB", "HBLK", "ECMD")}
    if setup.errors:
        out["IJOB"].append(pack("IJOB", {"SLOT": slot, "TAG": desc.tag, "DRAIN": 1}))
        return out
    lpr = desc.nl * desc.qm
    out["IJOB"].append(pack("IJOB", {
        "SLOT": slot, "TAG": desc.tag, "CINIT": desc.c_init, "BYPASS": int(desc.bypass),
        "PART1": int(desc.part1), "ULSCH": int(setup.has_ulsch), "ACK_SMALL": int(desc.o_ack <= 2),
        "QM": desc.qm, "NL": desc.nl, "NSYM": len(desc.symbols), "LLR_PER_RE": lpr,
        "TOTAL_LLR": setup.total_llr,
    }))
    for index, sym in enumerate(desc.symbols):
        out["SREC"].append(pack("SREC", {
            "NLLR": sym.nre * lpr, "NRE": sym.nre, "RSV_CNT": sym.rsv_cnt, "RSV_D": sym.rsv_d,
            "ACK_CNT": sym.ack_cnt, "ACK_D": sym.ack_d, "CSI1_CNT": sym.csi1_cnt, "CSI1_D": sym.csi1_d,
            "CSI2_CNT": sym.csi2_cnt, "CSI2_D": sym.csi2_d, "HOP": int(sym.hop), "DMRS": int(sym.dmrs),
            "LAST": int(index == len(desc.symbols) - 1),
        }))
    for name in receiver.CLASSES:
        u = setup.uci[name]
        polar = u.mode == nrcore.UCI_POLAR
        out["UJOB"].append(pack("UJOB", {
            "SLOT": slot, "TAG": desc.tag, "MODE": u.mode, "OBITS": u.o, "ETOTAL": u.g,
            "TWO_SEG": int(polar and u.segments == 2),
            "NLOG2": u.nlog2 if u.mode in (nrcore.UCI_POLAR, nrcore.UCI_RM) else 0,
            "ESEG": u.e if polar else 0, "RM_TYPE": u.rm_type if polar else 0,
            "TRI_T": u.tri_t if polar else 0, "QM": desc.qm,
            "DROP": int(name == "csi2" and desc.part1),
        }))
    if not setup.has_ulsch:
        return out
    p = setup.ulsch
    out["LJOB"].append(pack("LJOB", {
        "SLOT": slot, "QM": desc.qm, "C": p.c, "E0": p.e0, "E1": p.e1, "C_E0": p.c_e0,
        "EROW0": p.e0 // desc.qm, "EROW1": p.e1 // desc.qm, "K0NF": p.k0nf, "NF_LEN": p.nf_len,
        "NLINES": p.nlines,
    }))
    for r in range(p.c):
        out["HBLK"].append(pack("HBLK", {
            "SLOT": slot, "CB": r, "ADDR": receiver.block_address(desc, r), "NLINES": p.nlines,
            "COMBINE": int(desc.combine), "LAST_CB": int(r == p.c - 1),
        }))
        out["ECMD"].append(pack("ECMD", {
            "SLOT": slot, "CB": r, "C": p.c, "BG": p.bg - 1, "ILS": p.ils, "ZC": p.zc, "KP": p.kp,
            "F": p.f, "NF_LEN": p.nf_len, "ROWS": p.rows[r], "ITER_LIMIT": desc.iter_limit,
            "OFFSET": desc.offset, "ES_SYN": int(desc.es_syn), "ES_CRC": int(desc.es_crc),
            "CRC_SEL": p.crc_sel, "A": p.a, "TAG": desc.tag,
        }))
    return out


def completion_words(record, ring_index, first_beat_lost=False):
    """The completion record as software reads it. Word 3 carries the ring
    index, and a descriptor whose first beat had an error response leaves
    TAG and PART1 at 0."""
    words = list(record)
    if first_beat_lost:
        words[0] &= ~(0xFFFF | 1 << 26)
    words[3] = (words[3] & ~0xFFFF) | (ring_index & 0xFFFF)
    return words


def write_records(folder, descs):
    widths = {}
    for line in open(DEFS):
        match = re.match(r"\s*`define\s+PUD_(IJOB|SREC|UJOB|LJOB|HBLK|ECMD)_W\s+(\d+)", line)
        if match:
            widths[match.group(1)] = int(match.group(2))
    files = {name: open(os.path.join(folder, f"rec_{name.lower()}.txt"), "w") for name in widths}
    try:
        for index, desc in enumerate(descs):
            for name, words in job_records(index, desc).items():
                digits = -(-widths[name] // 4)
                for word in words:
                    files[name].write(f"{word:0{digits}x}\n")
    finally:
        for handle in files.values():
            handle.close()
