"""Transmitter side: L1 software's job set-up and the UE's PUSCH chain."""

from dataclasses import dataclass, field

import numpy as np

from . import channel, coding, nrcore, plan
from .descriptor import Descriptor, SymbolRecord

DEFAULT_RATE = {1: 0.2, 2: 1 / 3, 4: 0.5, 6: 0.6, 8: 0.75}
MAX_PRB = 273


class SetupError(ValueError):
    pass


def choose_tb_size(bg, zc, blocks):
    """Largest A (a whole number of bytes where possible) that segments into
    `blocks` code blocks of lifting size `zc`."""
    top = blocks * nrcore.KCB[bg]
    for step in (8, 1):
        for a in range(top - top % step, 0, -step):
            try:
                p = nrcore.segment(a, bg)
            except nrcore.ParameterError:
                continue
            if p.zc == zc and p.c == blocks:
                return a
    raise SetupError(f"no TB size gives Zc = {zc} with {blocks} code block(s) on BG{bg}")


def uci_fits(o, g):
    """Every UCI class has a rate below 1 and polar segments the block takes."""
    for bits, total in zip(o, (g["ack"], g["csi1"], g["csi2"])):
        if not bits:
            continue
        u = nrcore.uci_params(bits, total)
        if u.mode == nrcore.UCI_POLAR and not u.k < u.e <= 8192:
            return False
        if u.mode == nrcore.UCI_RM and total < 32:
            return False
    return True


def _prb_counts(coarse):
    n_prb = 1
    while n_prb <= MAX_PRB:
        yield n_prb
        n_prb = max(n_prb + 1, n_prb * 5 // 4) if coarse else n_prb + 1


def choose_prb(o, a, bg, qm, nl, n_symbols, hops, rate, betas=plan.BETAS, alpha=plan.ALPHA, coarse=False):
    """Smallest PRB count whose UL-SCH share carries the TB at `rate` or below.
    A coarse search tries counts about 25% apart, which is much quicker on
    large allocations and need not find the smallest."""
    if a == 0:
        need = 0
        sum_k = 0
    else:
        p = nrcore.segment(a, bg)
        sum_k = p.c * p.k
        need = max(p.c * p.kp / rate, nl * qm * p.c)
    uci_need = [2 * (bits + plan.uci_crc_len(bits)) * (1 if bits > 2 else qm) for bits in o if bits]
    for n_prb in _prb_counts(coarse):
        # No class can get more LLRs than the allocation holds, so we skip
        # the plan of every PRB count below that bound.
        capacity = nl * qm * sum(s.nre for s in plan.symbol_layout(n_prb, n_symbols, hops, nl, a > 0))
        if (a and capacity < need) or (not a and capacity < max(uci_need, default=0)):
            continue
        try:
            job_plan = plan.build_plan(o, n_prb, n_symbols, hops, nl, qm, sum_k, betas, alpha)
        except ValueError:
            continue
        g = job_plan.g
        if not uci_fits(o, g):
            continue
        if a and g["ulsch"] >= need:
            return n_prb, job_plan
        if not a and all(g[name] >= 2 * (bits + plan.uci_crc_len(bits)) * (1 if bits > 2 else qm)
                         for name, bits in zip(("ack", "csi1", "csi2"), o) if bits):
            return n_prb, job_plan
    raise SetupError(f"no PRB count up to {MAX_PRB} carries the job at code rate {rate:.3g} next to "
                     "its UCI; raise --rate, lower --cbs or the UCI sizes, or give --beta or --prb")


def choose_allocation(o, a, bg, qm, nl, n_symbols, hops, rate, betas=None, alpha=plan.ALPHA, coarse=False):
    """PRB count and beta offsets. Without given betas we halve the defaults
    up to three times when the UCI would otherwise crowd out the TB."""
    if betas is not None:
        n_prb, _ = choose_prb(o, a, bg, qm, nl, n_symbols, hops, rate, betas, alpha, coarse)
        return n_prb, tuple(betas)
    error = None
    for scale in (1, 0.5, 0.25, 0.125):
        trial = tuple(beta * scale for beta in plan.BETAS)
        try:
            n_prb, _ = choose_prb(o, a, bg, qm, nl, n_symbols, hops, rate, trial, alpha, coarse)
            return n_prb, trial
        except SetupError as exc:
            error = exc
    raise error


def descriptor_symbols(job_plan):
    records = []
    for sym in plan.sent_symbols(job_plan):
        records.append(SymbolRecord(
            nre=sym.nre, hop=sym.hop_start, dmrs=sym.dmrs,
            rsv_cnt=sym.counts["rsv"], rsv_d=sym.spacing.get("rsv", 0),
            ack_cnt=sym.counts["ack"], ack_d=sym.spacing.get("ack", 0),
            csi1_cnt=sym.counts["csi1"], csi1_d=sym.spacing.get("csi1", 0),
            csi2_cnt=sym.counts["csi2"], csi2_d=sym.spacing.get("csi2", 0),
        ))
    return records


@dataclass
class Transmission:
    desc: Descriptor
    plan: object
    llrs: np.ndarray
    g_bits: np.ndarray
    scrambled: np.ndarray
    uci_words: dict = field(default_factory=dict)
    uci_payload: dict = field(default_factory=dict)
    ulsch: object = None
    code_blocks: object = None
    codewords: list = field(default_factory=list)


def transmit(desc, job_plan, tb_bits, uci_payload, snr_db, rng, llr_scale=channel.DEFAULT_LLR_SCALE,
             noiseless=False):
    """Encode, multiplex, scramble, modulate, add noise and demap one job."""
    qm, nl = desc.qm, desc.nl
    sequences = [np.zeros(0, dtype=np.int8)] * 4
    words = {}
    for index, (name, o, g) in enumerate((("ack", desc.o_ack, desc.g_ack),
                                          ("csi1", desc.o_csi1, desc.g_csi1),
                                          ("csi2", desc.o_csi2, desc.g_csi2))):
        u = nrcore.uci_params(o, g)
        seq, cw = coding.uci_encode(uci_payload[name], u, qm)
        sequences[index] = seq
        words[name] = cw
    tx = Transmission(desc=desc, plan=job_plan, llrs=None, g_bits=None, scrambled=None,
                      uci_words=words, uci_payload=uci_payload)
    has_ulsch = desc.a > 0
    if has_ulsch:
        p = nrcore.ulsch_params(desc.a, desc.bg, desc.rv, desc.g_ulsch, qm, nl, desc.nref, desc.combine)
        blocks = coding.tb_code_blocks(tb_bits, p)
        parts = []
        for r in range(p.c):
            d = coding.ldpc_encode(blocks[r], desc.bg, p.zc)
            tx.codewords.append(d)
            e = coding.ldpc_rate_match(d, p, p.e[r])
            parts.append(coding.bit_interleave(e, qm))
        sequences[3] = np.concatenate(parts).astype(np.int8)
        tx.ulsch = p
        tx.code_blocks = blocks
    g_bits = plan.multiplex(job_plan, desc.o_ack, sequences, has_ulsch)
    scrambled, c = channel.scramble(g_bits, desc.c_init)
    symbols = channel.modulate(scrambled, qm)
    if noiseless:
        received, n0 = symbols, 10 ** (-snr_db / 10)
    else:
        received, n0 = channel.add_noise(symbols, snr_db, rng)
    llrs = channel.quantize(channel.demap(received, qm, n0), llr_scale)
    if desc.bypass:
        llrs = np.where(c == 1, -np.maximum(llrs, -127), llrs)
    tx.llrs = llrs
    tx.g_bits = g_bits
    tx.scrambled = scrambled
    return tx
