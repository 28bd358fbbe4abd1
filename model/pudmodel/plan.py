"""UCI multiplexing on PUSCH (38.212, 6.2.7 and 6.3.2.4), as L1 software does it."""

import math
from dataclasses import dataclass, field

import numpy as np

ACK, CSI1, CSI2, ULSCH = 0, 1, 2, 3
CLASS_NAMES = ("ack", "csi1", "csi2", "ulsch")

BETAS = (8.0, 4.0, 4.0)
ALPHA = 1.0
UCI_ONLY_RATE = 0.5


@dataclass
class Symbol:
    nre: int
    dmrs: bool
    hop: int
    hop_start: bool = False
    rsv: list = field(default_factory=list)
    ack: list = field(default_factory=list)
    csi1: list = field(default_factory=list)
    csi2: list = field(default_factory=list)
    counts: dict = field(default_factory=dict)
    spacing: dict = field(default_factory=dict)


@dataclass
class Plan:
    symbols: list
    nl: int
    qm: int
    n_prb: int
    g: dict
    q_prime: dict


def uci_crc_len(o):
    if o <= 11:
        return 0
    return 6 if o <= 19 else 11


def symbol_layout(n_prb, n_symbols, hops, nl, dmrs_data=True):
    """Symbols of the allocation with DMRS at the start of each hop."""
    if hops == 2:
        first = n_symbols // 2
        hop_of = [0 if s < first else 1 for s in range(n_symbols)]
        dmrs = {0, first}
    else:
        hop_of = [0] * n_symbols
        dmrs = {0} | ({n_symbols // 2 + 1} if n_symbols >= 8 else set())
    symbols = []
    for s in range(n_symbols):
        if s in dmrs:
            # Type 1 DMRS leaves the other CDM group to data only up to two
            # layers, and a UCI-only job leaves it empty because UCI never
            # goes into a DMRS symbol.
            nre = 6 * n_prb if nl <= 2 and dmrs_data else 0
        else:
            nre = 12 * n_prb
        symbols.append(Symbol(nre=nre, dmrs=s in dmrs, hop=hop_of[s]))
    return symbols


def _first_after_dmrs(symbols, hop):
    seen = False
    for index, sym in enumerate(symbols):
        if sym.hop != hop:
            continue
        if sym.dmrs:
            seen = True
        elif seen:
            return index
    return None


def _first_data(symbols, hop):
    for index, sym in enumerate(symbols):
        if sym.hop == hop and not sym.dmrs:
            return index
    return None


def _place(total, start, symbols, hop, available, lpr):
    """Spread `total` LLRs over the symbols of a hop from `start`."""
    chosen = {}
    if total == 0 or start is None:
        return chosen
    placed = 0
    for index in range(start, len(symbols)):
        if symbols[index].hop != hop:
            continue
        if placed >= total:
            break
        pool = available[index]
        if not pool:
            continue
        remaining = total - placed
        if remaining >= len(pool) * lpr:
            d, count = 1, len(pool)
        else:
            d = len(pool) * lpr // remaining
            count = -(-remaining // lpr)
        chosen[index] = ([pool[j * d] for j in range(count)], d)
        placed += count * lpr
    if placed < total:
        raise ValueError("the allocation is too small for the UCI of one hop")
    return chosen


def q_primes(o, symbols, nl, qm, sum_k, betas=BETAS, alpha=ALPHA):
    """Coded modulation symbols per layer of each UCI class (38.212, 6.3.2.4.1)."""
    o_ack, o_csi1, o_csi2 = o
    m_all = sum(0 if s.dmrs else s.nre for s in symbols)
    l0 = _first_after_dmrs(symbols, 0)
    m_l0 = sum(0 if s.dmrs else s.nre for s in symbols[l0:]) if l0 is not None else 0
    beta_ack, beta_csi1, beta_csi2 = betas
    limit = math.ceil(alpha * m_l0)
    limit_all = math.ceil(alpha * m_all)
    ack_bits = max(o_ack, 2) if o_ack else 0

    def size(bits, beta):
        if bits == 0:
            return 0
        payload = bits + uci_crc_len(bits)
        if sum_k:
            return math.ceil(payload * beta * m_all / sum_k)
        return math.ceil(payload * beta / (UCI_ONLY_RATE * qm))

    q_ack = min(size(o_ack, beta_ack), limit) if o_ack else 0
    q_rvd = min(size(ack_bits, beta_ack), limit) if 0 < o_ack <= 2 else 0
    ack_for_csi1 = q_ack if o_ack > 2 else q_rvd
    ack_for_csi2 = q_ack if o_ack > 2 else 0
    if sum_k:
        q_csi1 = min(size(o_csi1, beta_csi1), limit_all - ack_for_csi1) if o_csi1 else 0
        q_csi2 = min(size(o_csi2, beta_csi2), limit_all - ack_for_csi2 - q_csi1) if o_csi2 else 0
    else:
        if o_csi2:
            q_csi1 = min(size(o_csi1, beta_csi1), m_all - ack_for_csi1)
            q_csi2 = m_all - ack_for_csi2 - q_csi1
        else:
            q_csi1 = m_all - ack_for_csi1
            q_csi2 = 0
    return q_ack, q_rvd, q_csi1, q_csi2


def build_plan(o, n_prb, n_symbols, hops, nl, qm, sum_k, betas=BETAS, alpha=ALPHA):
    """Run 38.212, 6.2.7 and return the symbol plan and the class totals."""
    o_ack, o_csi1, o_csi2 = o
    lpr = nl * qm
    symbols = symbol_layout(n_prb, n_symbols, hops, nl, dmrs_data=sum_k > 0)
    q_ack, q_rvd, q_csi1, q_csi2 = q_primes(o, symbols, nl, qm, sum_k, betas, alpha)
    if sum_k == 0 and (0 < o_ack <= 2) and o_csi2 == 0:
        raise ValueError("a UCI-only job with a 1- or 2-bit HARQ-ACK needs CSI part 2")

    def split(q):
        total = lpr * q
        if hops == 1:
            return [total]
        first = lpr * (q // 2)
        return [first, total - first]

    available = [list(range(s.nre)) if not s.dmrs else [] for s in symbols]
    small_ack = 0 < o_ack <= 2

    # reserved REs
    if small_ack:
        for hop, total in enumerate(split(q_rvd)):
            start = _first_after_dmrs(symbols, hop)
            for index, (res, d) in _place(total, start, symbols, hop, available, lpr).items():
                symbols[index].rsv = res
                symbols[index].spacing["rsv"] = d

    # HARQ-ACK above 2 bits
    if o_ack > 2:
        for hop, total in enumerate(split(q_ack)):
            start = _first_after_dmrs(symbols, hop)
            for index, (res, d) in _place(total, start, symbols, hop, available, lpr).items():
                symbols[index].ack = res
                symbols[index].spacing["ack"] = d
                taken = set(res)
                available[index] = [k for k in available[index] if k not in taken]

    # CSI part 1
    if o_csi1:
        rsv_sets = [set(sym.rsv) for sym in symbols]
        without_rsv = [[k for k in pool if k not in rsv] for pool, rsv in zip(available, rsv_sets)]
        for hop, total in enumerate(split(q_csi1)):
            start = _first_data(symbols, hop)
            for index, (res, d) in _place(total, start, symbols, hop, without_rsv, lpr).items():
                symbols[index].csi1 = res
                symbols[index].spacing["csi1"] = d
                taken = set(res)
                available[index] = [k for k in available[index] if k not in taken]

    # CSI part 2
    if o_csi2:
        for hop, total in enumerate(split(q_csi2)):
            start = _first_data(symbols, hop)
            for index, (res, d) in _place(total, start, symbols, hop, available, lpr).items():
                symbols[index].csi2 = res
                symbols[index].spacing["csi2"] = d

    # HARQ-ACK on reserved REs
    if small_ack:
        rsv_pools = [list(sym.rsv) for sym in symbols]
        for hop, total in enumerate(split(q_ack)):
            start = _first_after_dmrs(symbols, hop)
            for index, (res, d) in _place(total, start, symbols, hop, rsv_pools, lpr).items():
                symbols[index].ack = res
                symbols[index].spacing["ack"] = d

    for sym in symbols:
        sym.counts = {"rsv": len(sym.rsv), "ack": len(sym.ack), "csi1": len(sym.csi1), "csi2": len(sym.csi2)}
        for name in sym.counts:
            if sym.counts[name] == 0:
                sym.spacing[name] = 0

    ack_large = o_ack > 2
    g_ulsch = lpr * sum(
        s.nre - len(s.csi1) - len(s.csi2) - (len(s.ack) if ack_large else 0) for s in symbols
    ) if sum_k else 0
    g = {
        "ack": lpr * q_ack,
        "csi1": lpr * q_csi1,
        "csi2": lpr * q_csi2,
        "ulsch": g_ulsch,
    }
    return Plan(symbols=symbols, nl=nl, qm=qm, n_prb=n_prb, g=g,
                q_prime={"ack": q_ack, "rsv": q_rvd, "csi1": q_csi1, "csi2": q_csi2})


def re_owners(plan, o_ack, has_ulsch):
    """Per symbol, the class of each RE and the HARQ-ACK REs that puncture it."""
    owners = []
    for sym in plan.symbols:
        owner = np.full(sym.nre, ULSCH if has_ulsch else -1, dtype=np.int64)
        owner[sym.csi2] = CSI2
        owner[sym.csi1] = CSI1
        punct = np.zeros(sym.nre, dtype=bool)
        if o_ack > 2:
            owner[sym.ack] = ACK
        else:
            punct[sym.ack] = True
        owners.append((owner, punct))
    return owners


def sent_symbols(plan):
    """Symbols that carry LLRs, with the hop flag on the first one of hop 2."""
    sent = [sym for sym in plan.symbols if sym.nre > 0]
    seen_second = False
    for sym in sent:
        sym.hop_start = sym.hop == 1 and not seen_second
        seen_second = seen_second or sym.hop == 1
    return sent


def multiplex(plan, o_ack, sequences, has_ulsch):
    """Multiplexed code word g of the job from each class's rate-matched bits."""
    lpr = plan.nl * plan.qm
    pointers = [0, 0, 0, 0]
    out = []
    for owner, punct in re_owners(plan, o_ack, has_ulsch):
        for k in range(owner.size):
            cls = int(owner[k])
            if cls < 0:
                raise ValueError("an RE has no class")
            chunk = sequences[cls][pointers[cls]:pointers[cls] + lpr]
            pointers[cls] += lpr
            if punct[k]:
                chunk = sequences[ACK][pointers[ACK]:pointers[ACK] + lpr]
                pointers[ACK] += lpr
            out.append(chunk)
    for cls in range(4):
        if pointers[cls] != len(sequences[cls]):
            raise ValueError(f"class {CLASS_NAMES[cls]} used {pointers[cls]} of {len(sequences[cls])} bits")
    return np.concatenate(out) if out else np.zeros(0, dtype=np.int8)
