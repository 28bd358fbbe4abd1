"""Transmitter channel coding: LDPC, polar, Reed-Muller and small blocks."""

from functools import lru_cache

import numpy as np
from py3gpp.helper import frozen_pos_table
from py3gpp.nrLDPCEncode import _encode, _gen_submat, _load_basegraph

from . import nrcore

FILLER = -1
PLACEHOLDER_X = 2
PLACEHOLDER_Y = 3


# UL-SCH segmentation and CRCs


def tb_code_blocks(tb_bits, p):
    """Code blocks c_r of length K with FILLER in the filler positions."""
    b = nrcore.crc_attach(tb_bits, nrcore.tb_crc_name(p.a))
    blocks = np.full((p.c, p.k), FILLER, dtype=np.int8)
    data_len = p.kp - (24 if p.c > 1 else 0)
    for r in range(p.c):
        chunk = b[r * data_len:(r + 1) * data_len]
        if p.c > 1:
            chunk = nrcore.crc_attach(chunk, "24B")
        blocks[r, :p.kp] = chunk
    return blocks


# LDPC


@lru_cache(maxsize=None)
def base_matrix(bg, zc):
    return _load_basegraph(nrcore.lifting_set(zc), bg)


@lru_cache(maxsize=None)
def encoder_parts(bg, zc):
    return _gen_submat(base_matrix(bg, zc), nrcore.SYSTEMATIC_COLUMNS[bg], zc, bg)


def ldpc_encode(block, bg, zc):
    """Codeword d of length N (first 2 Zc bits dropped), FILLER kept.

    We call py3gpp's encoder core with matrices cached per lifting size.
    Its nrLDPCEncode does the same but picks the wrong set index for BG2
    below K = 640, and the tests compare the two where it is right.
    """
    block = np.asarray(block, dtype=np.int64)
    bits = np.where(block == FILLER, 0, block)
    word = _encode(bits, *encoder_parts(bg, zc)).astype(np.int8)
    word[:block.size][block == FILLER] = FILLER
    d = word[2 * zc:]
    if not ldpc_syndrome_clean(block, d, bg, zc):
        raise RuntimeError(f"LDPC encoding failed its parity check (BG{bg}, Zc {zc})")
    return d


def ldpc_syndrome_clean(block, d, bg, zc):
    """Every row of the lifted base graph checks on the full code word."""
    head = np.asarray(block, dtype=np.int64)[:2 * zc]
    word = np.concatenate([head, np.asarray(d, dtype=np.int64)])
    return _check_rows(base_matrix(bg, zc), np.where(word == FILLER, 0, word), zc)


def _check_rows(bm, word, zc):
    columns = word.reshape(-1, zc)
    for row in range(bm.shape[0]):
        acc = np.zeros(zc, dtype=np.int64)
        for col in np.nonzero(bm[row] >= 0)[0]:
            acc ^= np.roll(columns[col], -int(bm[row, col]) % zc)
        if acc.any():
            return False
    return True


def ldpc_rate_match(d, p, e):
    """Bit selection from k0, skipping filler bits (38.212, 5.4.2.1)."""
    d = np.asarray(d)[:p.ncb]
    buffer = d[d != FILLER]
    selected = buffer[(p.k0nf + np.arange(e)) % buffer.size]
    return selected


def bit_interleave(e_bits, qm):
    e_bits = np.asarray(e_bits)
    return e_bits.reshape(qm, -1).T.reshape(-1)


# Small blocks and Reed-Muller

RM_BASIS = np.array([
    [1, 1, 0, 0, 0, 0, 0, 0, 0, 0, 1],
    [1, 1, 1, 0, 0, 0, 0, 0, 0, 1, 1],
    [1, 0, 0, 1, 0, 0, 1, 0, 1, 1, 1],
    [1, 0, 1, 1, 0, 0, 0, 0, 1, 0, 1],
    [1, 1, 1, 1, 0, 0, 0, 1, 0, 0, 1],
    [1, 1, 0, 0, 1, 0, 1, 1, 1, 0, 1],
    [1, 0, 1, 0, 1, 0, 1, 0, 1, 1, 1],
    [1, 0, 0, 1, 1, 0, 0, 1, 1, 0, 1],
    [1, 1, 0, 1, 1, 0, 0, 1, 0, 1, 1],
    [1, 0, 1, 1, 1, 0, 1, 0, 0, 1, 1],
    [1, 0, 1, 0, 0, 1, 1, 1, 0, 1, 1],
    [1, 1, 1, 0, 0, 1, 1, 0, 1, 0, 1],
    [1, 0, 0, 1, 0, 1, 0, 1, 1, 1, 1],
    [1, 1, 0, 1, 0, 1, 0, 1, 0, 1, 1],
    [1, 0, 0, 0, 1, 1, 0, 1, 0, 0, 1],
    [1, 1, 0, 0, 1, 1, 1, 1, 0, 1, 1],
    [1, 1, 1, 0, 1, 1, 1, 0, 0, 1, 0],
    [1, 0, 0, 1, 1, 1, 0, 0, 1, 0, 0],
    [1, 1, 0, 1, 1, 1, 1, 1, 0, 0, 0],
    [1, 0, 0, 0, 0, 1, 1, 0, 0, 0, 0],
    [1, 0, 1, 0, 0, 0, 1, 0, 0, 0, 1],
    [1, 1, 0, 1, 0, 0, 0, 0, 0, 1, 1],
    [1, 0, 0, 0, 1, 0, 0, 1, 1, 0, 1],
    [1, 1, 1, 0, 1, 0, 0, 0, 1, 1, 1],
    [1, 1, 1, 1, 1, 0, 1, 1, 1, 1, 0],
    [1, 1, 0, 0, 0, 1, 1, 1, 0, 0, 1],
    [1, 0, 1, 1, 0, 1, 0, 0, 1, 1, 0],
    [1, 1, 1, 1, 0, 1, 0, 1, 1, 1, 0],
    [1, 0, 1, 0, 1, 1, 1, 0, 1, 0, 0],
    [1, 0, 1, 1, 1, 1, 1, 1, 1, 0, 0],
    [1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1],
    [1, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0],
], dtype=np.uint8)


def small_block_encode(bits, qm):
    """38.212, 5.3.3.1 and 5.3.3.2, with PLACEHOLDER_X and PLACEHOLDER_Y."""
    x, y = PLACEHOLDER_X, PLACEHOLDER_Y
    bits = [int(b) for b in bits]
    if len(bits) == 1:
        c0 = bits[0]
        if qm == 1:
            return np.array([c0], dtype=np.int8)
        return np.array([c0, y] + [x] * (qm - 2), dtype=np.int8)
    c0, c1 = bits
    c2 = c0 ^ c1
    if qm == 1:
        return np.array([c0, c1, c2], dtype=np.int8)
    if qm == 2:
        return np.array([c0, c1, c2, c0, c1, c2], dtype=np.int8)
    pad = [x] * (qm - 2)
    return np.array([c0, c1] + pad + [c2, c0] + pad + [c1, c2] + pad, dtype=np.int8)


def rm_encode(bits):
    bits = np.asarray(bits, dtype=np.uint8)
    return (RM_BASIS[:, :bits.size].astype(np.int64) @ bits % 2).astype(np.int8)


def repeat_to(codeword, e):
    """38.212, 5.4.3: e_k = c_(k mod N)."""
    codeword = np.asarray(codeword)
    return codeword[np.arange(e) % codeword.size]


# Polar

SUBBLOCK_PATTERN = np.array([
    0, 1, 2, 4, 3, 5, 6, 7, 8, 16, 9, 17, 10, 18, 11, 19,
    12, 20, 13, 21, 14, 22, 15, 23, 24, 25, 26, 28, 27, 29, 30, 31,
])


@lru_cache(maxsize=None)
def subblock_permutation(n):
    """J(k) of 38.212, 5.4.1.1, so that y_k = d_J(k)."""
    k = np.arange(n)
    return SUBBLOCK_PATTERN[(32 * k) // n] * (n // 32) + k % (n // 32)


def reliability_order(n):
    """Q_0^(N-1) in ascending reliability."""
    table = np.asarray(frozen_pos_table)
    return table[table < n]


def polar_info_positions(k, e, n, pc_bits=0, pc_wm=0):
    """Information set Q_I and parity-check set Q_PC (38.212, 5.3.1.2)."""
    order = reliability_order(n)
    jseq = subblock_permutation(n)
    frozen = set()
    if e < n:
        if 16 * k <= 7 * e:
            frozen.update(int(v) for v in jseq[:n - e])
            if 4 * e >= 3 * n:
                limit = -(-(3 * n - 2 * e) // 4)
            else:
                limit = -(-(9 * n - 4 * e) // 16)
            frozen.update(range(limit))
        else:
            frozen.update(int(v) for v in jseq[e:])
    candidates = [int(v) for v in order if int(v) not in frozen]
    info = candidates[len(candidates) - (k + pc_bits):]
    pc = []
    if pc_bits:
        pc = info[:pc_bits - pc_wm]
        if pc_wm:
            rest = info[pc_bits:]
            weights = [bin(v).count("1") for v in rest]
            low = min(weights)
            best = [v for v, w in zip(rest, weights) if w == low]
            pc.append(best[-1])
    return sorted(info), sorted(pc)


def polar_transform(u):
    x = np.array(u, dtype=np.uint8)
    n = x.size
    step = 1
    while step < n:
        x = x.reshape(-1, 2 * step)
        x[:, :step] ^= x[:, step:]
        x = x.reshape(-1)
        step *= 2
    return x


def polar_encode(bits, e, n):
    """Polar code word d of length N for K bits after CRC (I_IL = 0)."""
    bits = np.asarray(bits, dtype=np.uint8)
    k = bits.size
    pc_bits = 3 if 18 <= k <= 25 else 0
    pc_wm = 1 if pc_bits and e - k + 3 > 192 else 0
    info, pc = polar_info_positions(k, e, n, pc_bits, pc_wm)
    info_set = set(info)
    pc_set = set(pc)
    u = np.zeros(n, dtype=np.uint8)
    register = [0] * 5
    index = 0
    for pos in range(n):
        register = register[1:] + register[:1]
        if pos in info_set:
            if pos in pc_set:
                u[pos] = register[0]
            else:
                u[pos] = bits[index]
                index += 1
                register[0] ^= int(u[pos])
        else:
            u[pos] = 0
    return polar_transform(u)


def polar_rate_match(d, e, k):
    """Sub-block interleave and bit selection (38.212, 5.4.1.1, 5.4.1.2)."""
    n = d.size
    y = np.asarray(d)[subblock_permutation(n)]
    if e >= n:
        return y[np.arange(e) % n]
    if 16 * k <= 7 * e:
        return y[n - e:]
    return y[:e]


@lru_cache(maxsize=None)
def triangle_order(e):
    """Output index f_k = e_order[k] of the coded-bit interleaver (5.4.1.3)."""
    t = 0
    while t * (t + 1) // 2 < e:
        t += 1
    grid = np.full((t, t), -1, dtype=np.int64)
    k = 0
    for i in range(t):
        for j in range(t - i):
            if k < e:
                grid[i, j] = k
            k += 1
    order = []
    for j in range(t):
        for i in range(t - j):
            if grid[i, j] >= 0:
                order.append(grid[i, j])
    return np.array(order, dtype=np.int64)


def uci_encode(payload, u, qm):
    """Rate-matched sequence of one UCI class (length G) and its code words."""
    payload = np.asarray(payload, dtype=np.uint8)
    if u.mode == nrcore.UCI_NONE:
        return np.zeros(0, dtype=np.int8), []
    if u.mode == nrcore.UCI_SMALL:
        word = small_block_encode(payload, qm)
        return repeat_to(word, u.g).astype(np.int8), [word]
    if u.mode == nrcore.UCI_RM:
        word = rm_encode(payload)
        return repeat_to(word, u.g).astype(np.int8), [word]
    crc = "6" if u.crc_len == 6 else "11"
    if u.segments == 2:
        padded_len = -(-u.o // 2) * 2
        padded = np.concatenate([np.zeros(padded_len - u.o, dtype=np.uint8), payload])
        parts = [padded[:padded_len // 2], padded[padded_len // 2:]]
    else:
        parts = [payload]
    out = []
    words = []
    for part in parts:
        coded = nrcore.crc_attach(part, crc)
        d = polar_encode(coded, u.e, u.n)
        words.append(d)
        selected = polar_rate_match(d, u.e, u.k)
        out.append(selected[triangle_order(u.e)])
    seq = np.concatenate(out).astype(np.int8)
    if seq.size < u.g:
        # G odd with two segments: the spare LLR carries a zero bit
        seq = np.concatenate([seq, np.zeros(u.g - seq.size, dtype=np.int8)])
    return seq, words
