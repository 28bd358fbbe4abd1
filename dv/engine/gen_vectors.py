#!/usr/bin/env python3
"""Engine test vectors: encoded blocks, noise, quantization and expected outputs."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(__file__))
import engine_ref  # noqa: E402
from engine_ref import ldpc_schedule  # noqa: E402

# Command and header fields, as in rtl/include/pud_defs.vh
ECMD = {"slot": (0, 4), "cb": (4, 8), "c": (12, 8), "bg": (20, 1), "ils": (21, 3),
        "zc": (24, 9), "kp": (33, 14), "f": (47, 14), "nf_len": (61, 15), "rows": (76, 6),
        "iter_limit": (82, 6), "offset": (88, 4), "es_syn": (92, 1), "es_crc": (93, 1),
        "crc_sel": (94, 2), "a": (96, 21), "tag": (117, 16)}
DHDR = {"slot": (0, 4), "cb": (4, 8), "c": (12, 8), "kp": (20, 14), "crc_sel": (34, 2),
        "a": (36, 21), "tag": (57, 16), "iters": (73, 6), "stop": (79, 2)}


def pack(fields, layout):
    word = 0
    for name, (low, width) in layout.items():
        value = fields.get(name, 0)
        assert 0 <= value < (1 << width), (name, value)
        word |= value << low
    return word


def encode_block(bg, zc, ils, bits):
    word = engine_ref.encode(bg, zc, ils, bits)
    kb = ldpc_schedule.GRAPH[bg][2]
    if bg == 1 or kb * zc > 640:
        from py3gpp.nrLDPCEncode import nrLDPCEncode
        ref = nrLDPCEncode(np.asarray(bits, dtype=np.int8).reshape(-1, 1), bg)[:, 0]
        assert (ref == word[2 * zc:]).all(), "encoder differs from py3gpp"
    assert engine_ref.check_codeword(bg, zc, ils, word)
    return word


def make_block(rng, bg, zc, snr_db, limit, es_syn, es_crc, c, full_rows, tag, variant=None):
    nrows, ncol, kb = ldpc_schedule.GRAPH[bg]
    ils = ldpc_schedule.set_index(zc)
    k = kb * zc
    fmax = max(0, min(zc + 7, k - 2 * zc - 40))
    f = int(rng.integers(0, fmax + 1))
    kp = k - f
    if c > 1:
        crc_sel = 0
        msg = engine_ref.crc_attach(list(rng.integers(0, 2, kp - 24)), 0)
    else:
        crc_sel = int(rng.choice([1, 2])) if kp > 40 else 2
        length = 24 if crc_sel == 1 else 16
        msg = engine_ref.crc_attach(list(rng.integers(0, 2, kp - length)), crc_sel)
    bits = np.array(msg + [0] * f)
    word = encode_block(bg, zc, ils, bits)

    n = (ncol - 2) * zc
    ncb = n if full_rows or rng.random() < 0.5 else int(rng.integers(k, n + 1))
    fs = kp - 2 * zc
    nf_len = ncb - min(max(ncb - fs, 0), f)
    q = np.arange(ncb)
    keep = ~((q >= fs) & (q < fs + f))
    tx = word[q[keep] + 2 * zc]
    assert len(tx) == nf_len
    e = nf_len if full_rows else int(rng.integers(min(nf_len, kp), nf_len + 1))
    rate = kp / max(e, 1)
    sigma = np.sqrt(1.0 / (2 * rate * 10 ** (snr_db / 10)))
    y = (1 - 2 * tx[:e].astype(float)) + sigma * rng.standard_normal(e)
    llr = np.clip(np.round(2 * y / sigma ** 2 * 2), -128, 127).astype(int)
    values = np.zeros(nf_len, dtype=int)
    values[:e] = llr

    # rows as the front end derives them
    p = e - 1
    qmax = p if p < fs else p + f
    col = (qmax + 2 * zc) // zc
    rows = nrows if full_rows else min(nrows, max(4, col + 1 - kb))
    cmd = {"slot": tag % 16, "cb": tag % 256, "c": c, "bg": bg - 1, "ils": ils, "zc": zc, "kp": kp,
           "f": f, "nf_len": nf_len, "rows": rows, "iter_limit": limit,
           "offset": int(rng.integers(0, 4)), "es_syn": es_syn, "es_crc": es_crc,
           "crc_sel": crc_sel, "a": kp - (24 if crc_sel != 2 else 16) if c == 1 else 0,
           "tag": tag}
    ref_cmd = dict(cmd)
    ref_cmd["bg"] = bg
    stats = {}
    out, iters, stop = engine_ref.decode(ref_cmd, values, variant=variant, stats=stats)
    hdr = {"slot": cmd["slot"], "cb": cmd["cb"], "c": c, "kp": kp, "crc_sel": crc_sel,
           "a": cmd["a"], "tag": tag, "iters": iters, "stop": stop}
    errors = int((out != np.asarray(msg)).sum())
    return cmd, values, out, hdr, errors, stats


def write_block(fh, cmd, values, out, hdr):
    nlines = (len(values) + 31) // 32
    padded = np.zeros(nlines * 32, dtype=int)
    padded[:len(values)] = values
    beats = (len(out) + 63) // 64
    bits = np.zeros(beats * 64, dtype=int)
    bits[:len(out)] = out
    fh.write(f"B {pack(cmd, ECMD):034x} {nlines} {beats} {pack(hdr, DHDR):021x}\n")
    for line in range(nlines):
        word = 0
        for i in range(32):
            word |= (int(padded[32 * line + i]) & 0xFF) << (8 * i)
        fh.write(f"L {word:064x}\n")
    for beat in range(beats):
        word = 0
        for i in range(64):
            word |= int(bits[64 * beat + i]) << i
        fh.write(f"D {word:016x}\n")


SUITES = {
    # bg, zc, snr dB, limit, es_syn, es_crc, c, full rows
    "smoke": [(2, 15, 4.0, 4, 1, 0, 2, True)],
    "engine": [
        (1, 2, 3.0, 6, 1, 1, 2, True),
        (2, 15, 1.0, 5, 0, 0, 1, True),
        (1, 15, 2.0, 4, 1, 0, 2, False),
        (2, 2, 6.0, 8, 0, 1, 1, False),
        (2, 52, 3.0, 6, 1, 1, 3, True),
        (1, 52, 0.5, 3, 0, 0, 2, True),
        (2, 3, 8.0, 8, 1, 0, 2, False),
        (2, 13, 1.5, 6, 0, 1, 2, False),
        (1, 208, 5.0, 4, 1, 0, 2, True),
        (2, 384, 5.0, 3, 1, 1, 2, True),
        (1, 5, 3.0, 4, 1, 1, 1, True),
        (2, 7, 2.0, 4, 0, 1, 2, False),
        (1, 9, 6.0, 5, 1, 0, 2, True),
        (2, 11, 4.0, 5, 1, 1, 1, True),
    ],
    # Every lifting size fits 32 lanes, for the engine's netlist at that width
    "lanes32": [
        (1, 2, 3.0, 6, 1, 1, 2, True),
        (2, 15, 1.0, 5, 0, 0, 1, True),
        (1, 15, 2.0, 4, 1, 0, 2, False),
        (2, 2, 6.0, 8, 0, 1, 1, False),
        (2, 3, 8.0, 8, 1, 0, 2, False),
        (2, 13, 1.5, 6, 0, 1, 2, False),
        (1, 32, 5.0, 4, 1, 1, 2, True),
        (2, 32, 2.0, 4, 0, 0, 1, True),
        (1, 5, 3.0, 4, 1, 1, 1, True),
        (2, 7, 2.0, 4, 0, 1, 2, False),
        (1, 9, 6.0, 5, 1, 0, 2, True),
        (2, 11, 4.0, 5, 1, 1, 1, True),
    ],
    "r2": [
        (1, 15, 2.0, 3, 0, 0, 2, True),
        (2, 20, 2.0, 3, 0, 0, 2, True),
        (1, 4, 6.0, 4, 1, 0, 2, True),
    ],
    "large": [
        (1, 384, 5.0, 3, 1, 0, 2, True),
        (2, 256, 2.0, 3, 0, 1, 1, True),
        (1, 320, 1.5, 2, 0, 0, 2, False),
        (2, 224, 5.0, 3, 1, 1, 2, True),
        (1, 288, 3.0, 2, 0, 1, 3, False),
        (2, 352, 1.0, 2, 1, 0, 2, True),
        (1, 240, 5.0, 3, 1, 1, 1, True),
    ],
}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--suite", default="engine", choices=sorted(SUITES))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    parser.add_argument("--schedule", default=None, help="test schedule variant, as r2")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    with open(args.out, "w") as fh:
        for tag, (bg, zc, snr, limit, es_syn, es_crc, c, full) in enumerate(SUITES[args.suite]):
            cmd, values, out, hdr, errors, stats = make_block(rng, bg, zc, snr, limit, es_syn, es_crc, c,
                                                       full, tag, args.schedule)
            if snr >= 5.0 and full:
                assert errors == 0, f"block {tag} did not decode at {snr} dB"
            print(f"block {tag}: BG{bg} Zc {zc} K' {cmd['kp']} rows {cmd['rows']} "
                  f"iterations {hdr['iters']} stop {hdr['stop']} bit errors {errors} "
                  f"stale reads {stats['stale']} of {stats['reads']}")
            write_block(fh, cmd, values, out, hdr)
        fh.write("E\n")


if __name__ == "__main__":
    main()
