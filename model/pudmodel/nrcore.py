"""Code parameters, CRCs and the Gold sequence of 38.211 and 38.212."""

from dataclasses import dataclass

import numpy as np

LIFTING_SETS = (
    (2, 4, 8, 16, 32, 64, 128, 256),
    (3, 6, 12, 24, 48, 96, 192, 384),
    (5, 10, 20, 40, 80, 160, 320),
    (7, 14, 28, 56, 112, 224),
    (9, 18, 36, 72, 144, 288),
    (11, 22, 44, 88, 176, 352),
    (13, 26, 52, 104, 208),
    (15, 30, 60, 120, 240),
)
LIFTING_SIZES = tuple(sorted(z for sizes in LIFTING_SETS for z in sizes))

SYSTEMATIC_COLUMNS = {1: 22, 2: 10}
GRAPH_ROWS = {1: 46, 2: 42}
NZ = {1: 66, 2: 50}
KCB = {1: 8448, 2: 3840}
K0_FACTOR = {1: (0, 17, 33, 56), 2: (0, 13, 25, 43)}

CRC_24B = 0
CRC_24A = 1
CRC_16 = 2

# Generator polynomials without the leading term
CRC_POLYS = {
    "24A": (24, 0x864CFB),
    "24B": (24, 0x800063),
    "24C": (24, 0xB2B117),
    "16": (16, 0x1021),
    "11": (11, 0x621),
    "6": (6, 0x21),
}
CRC_NAMES = {CRC_24B: "24B", CRC_24A: "24A", CRC_16: "16"}

HARQ_CB_STRIDE = 25600
LINE_VALUES = 32


def lifting_set(zc):
    for index, sizes in enumerate(LIFTING_SETS):
        if zc in sizes:
            return index
    raise ValueError(f"{zc} is not a lifting size")


def clamp(values, low=-127, high=127):
    return np.clip(np.asarray(values, dtype=np.int64), low, high)


# CRC


def crc_remainder(bits, name):
    """Remainder of the sequence times D^L divided by the generator."""
    length, poly = CRC_POLYS[name]
    top = 1 << (length - 1)
    mask = (1 << length) - 1
    state = 0
    for bit in np.asarray(bits, dtype=np.uint8).tolist():
        feedback = ((state & top) != 0) ^ bit
        state = (state << 1) & mask
        if feedback:
            state ^= poly
    return state


def crc_bits(bits, name):
    length, _ = CRC_POLYS[name]
    value = crc_remainder(bits, name)
    return np.array([(value >> (length - 1 - i)) & 1 for i in range(length)], dtype=np.uint8)


def crc_attach(bits, name):
    bits = np.asarray(bits, dtype=np.uint8)
    return np.concatenate([bits, crc_bits(bits, name)])


def crc_check(bits_with_parity, name):
    length, _ = CRC_POLYS[name]
    bits = np.asarray(bits_with_parity, dtype=np.uint8)
    return np.array_equal(crc_bits(bits[:-length], name), bits[-length:])


# Gold sequence


def gold_sequence(c_init, length, offset=0):
    """c(n) for n = offset .. offset + length - 1 (38.211, 5.2.1)."""
    total = 1600 + offset + length
    x1 = np.zeros(total + 31, dtype=np.uint8)
    x2 = np.zeros(total + 31, dtype=np.uint8)
    x1[0] = 1
    for i in range(31):
        x2[i] = (c_init >> i) & 1
    n = 0
    while n < total:
        step = min(28, total - n)
        x1[n + 31:n + 31 + step] = x1[n + 3:n + 3 + step] ^ x1[n:n + step]
        x2[n + 31:n + 31 + step] = (
            x2[n + 3:n + 3 + step] ^ x2[n + 2:n + 2 + step] ^ x2[n + 1:n + 1 + step] ^ x2[n:n + step]
        )
        n += step
    start = 1600 + offset
    return x1[start:start + length] ^ x2[start:start + length]


# UL-SCH code parameters


@dataclass
class UlschParams:
    a: int
    bg: int
    crc_len: int
    b: int
    c: int
    kp: int
    kb: int
    zc: int
    ils: int
    k: int
    f: int
    crc_sel: int
    n: int = 0
    ncb: int = 0
    k0: int = 0
    fs: int = 0
    nf_len: int = 0
    k0nf: int = 0
    nlines: int = 0
    e: tuple = ()
    c_e0: int = 0
    e0: int = 0
    e1: int = 0
    rows: tuple = ()


class ParameterError(ValueError):
    pass


def segment(a, bg):
    """38.212, 5.2.2 for a TB of A bits on base graph 1 or 2."""
    crc_len = 24 if a > 3824 else 16
    b = a + crc_len
    kcb = KCB[bg]
    if b <= kcb:
        c = 1
        bp = b
    else:
        c = -(-b // (kcb - 24))
        bp = b + 24 * c
    if bp % c:
        raise ParameterError(f"K' is not an integer for A = {a}")
    kp = bp // c
    if bg == 1:
        kb = 22
    elif b > 640:
        kb = 10
    elif b > 560:
        kb = 9
    elif b > 192:
        kb = 8
    else:
        kb = 6
    candidates = [z for z in LIFTING_SIZES if kb * z >= kp]
    if not candidates:
        raise ParameterError(f"no lifting size for K' = {kp}")
    zc = candidates[0]
    k = SYSTEMATIC_COLUMNS[bg] * zc
    if c > 1:
        crc_sel = CRC_24B
    else:
        crc_sel = CRC_24A if a > 3824 else CRC_16
    return UlschParams(
        a=a, bg=bg, crc_len=crc_len, b=b, c=c, kp=kp, kb=kb, zc=zc,
        ils=lifting_set(zc), k=k, f=k - kp, crc_sel=crc_sel,
    )


def tb_crc_name(a):
    return "24A" if a > 3824 else "16"


def block_lengths(g, c, qm, nl):
    """Rate-matched length E of every block (38.212, 5.4.2.1)."""
    q = nl * qm
    gq = g // q
    qd = gq // c
    rem = gq - c * qd
    c_e0 = c - rem
    e0 = q * qd
    e1 = q * (qd + 1) if rem else e0
    return [e0 if r < c_e0 else e1 for r in range(c)], c_e0, e0, e1


def active_rows(p, e, combine):
    rmax = GRAPH_ROWS[p.bg]
    if combine:
        return rmax
    if e == 0:
        return 4
    if p.k0nf + e > p.nf_len:
        qmax = p.ncb - 1
    else:
        last = p.k0nf + e - 1
        qmax = last if last < p.fs else last + p.f
    col = (qmax + 2 * p.zc) // p.zc
    return min(rmax, max(4, col + 1 - SYSTEMATIC_COLUMNS[p.bg]))


def ulsch_params(a, bg, rv, g, qm, nl, nref=0, combine=False):
    p = segment(a, bg)
    p.n = NZ[bg] * p.zc
    p.ncb = min(p.n, nref) if nref else p.n
    p.k0 = (K0_FACTOR[bg][rv] * p.ncb // p.n) * p.zc
    p.fs = p.kp - 2 * p.zc
    p.nf_len = p.ncb - min(max(p.ncb - p.fs, 0), p.f)
    p.k0nf = p.k0 - min(max(p.k0 - p.fs, 0), p.f)
    p.nlines = -(-p.nf_len // LINE_VALUES)
    e, p.c_e0, p.e0, p.e1 = block_lengths(g, p.c, qm, nl)
    p.e = tuple(e)
    p.rows = tuple(active_rows(p, er, combine) for er in e)
    return p


def nf_to_codeword(p, positions):
    """Circular-buffer position q of each non-filler index."""
    positions = np.asarray(positions)
    return np.where(positions < p.fs, positions, positions + p.f)


# UCI code parameters

UCI_NONE = 0
UCI_SMALL = 1
UCI_RM = 2
UCI_POLAR = 3

RM_REPEAT = 0
RM_PUNCTURE = 1
RM_SHORTEN = 2


@dataclass
class UciParams:
    o: int
    g: int
    mode: int
    crc_len: int = 0
    segments: int = 1
    k: int = 0
    e: int = 0
    n: int = 0
    nlog2: int = 0
    rm_type: int = RM_REPEAT
    tri_t: int = 0


def uci_params(o, g):
    """38.212, 6.3.1 and 5.3.1 for one UCI class with O bits on G LLRs."""
    if o == 0:
        return UciParams(o=o, g=g, mode=UCI_NONE)
    if o <= 2:
        return UciParams(o=o, g=g, mode=UCI_SMALL, e=g)
    if o <= 11:
        return UciParams(o=o, g=g, mode=UCI_RM, e=g, n=32, nlog2=5)
    crc_len = 6 if o <= 19 else 11
    segments = 2 if (o >= 1013 or (o >= 360 and g >= 1088)) else 1
    k = -(-o // segments) + crc_len
    e = g // segments
    ce = (e - 1).bit_length()
    if 8 * e <= 9 * 2 ** (ce - 1) and 16 * k < 9 * e:
        n1 = ce - 1
    else:
        n1 = ce
    n2 = (8 * k - 1).bit_length()
    nlog2 = max(min(n1, n2, 10), 5)
    n = 1 << nlog2
    if e >= n:
        rm_type = RM_REPEAT
    elif 16 * k <= 7 * e:
        rm_type = RM_PUNCTURE
    else:
        rm_type = RM_SHORTEN
    tri_t = 0
    while tri_t * (tri_t + 1) // 2 < e:
        tri_t += 1
    return UciParams(
        o=o, g=g, mode=UCI_POLAR, crc_len=crc_len, segments=segments, k=k, e=e,
        n=n, nlog2=nlog2, rm_type=rm_type, tri_t=tri_t,
    )


def uci_packet_length(u):
    """Soft values per packet of a UCI class."""
    if u.mode == UCI_SMALL:
        return 1 if u.o == 1 else 3
    if u.mode == UCI_RM:
        return 32
    if u.mode == UCI_POLAR:
        return u.n
    return 0
