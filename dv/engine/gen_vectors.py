#!/usr/bin/env python3
"""Engine test vectors: encoded blocks, noise, quantization and expected outputs."""

import argparse
import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(__file__))
import engine_ref  # noqa: E402
from engine_ref import ldpc_schedule  # noqa: E402
import ldpc_decoder  # noqa: E402

# Command and header fields, as in rtl/include/pud_defs.vh
ECMD = {"slot": (0, 4), "cb": (4, 8), "c": (12, 8), "bg": (20, 1), "ils": (21, 3),
        "zc": (24, 9), "kp": (33, 14), "f": (47, 14), "nf_len": (61, 15), "rows": (76, 6),
        "iter_limit": (82, 6), "offset": (88, 4), "es_syn": (92, 1), "es_crc": (93, 1),
        "crc_sel": (94, 2), "a": (96, 21), "tag": (117, 16), "gov": (133, 1), "cbs": (134, 1),
        "min_iter": (135, 6), "deadline": (141, 32), "t_iter": (173, 9), "soft": (182, 1)}
DHDR = {"slot": (0, 4), "cb": (4, 8), "c": (12, 8), "kp": (20, 14), "crc_sel": (34, 2),
        "a": (36, 21), "tag": (57, 16), "iters": (73, 6), "stop": (79, 2), "cap": (81, 6),
        "t": (87, 32), "duration": (119, 16), "capped": (135, 1), "gov": (136, 1), "cbs": (137, 1),
        "deadline": (138, 32)}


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


def make_block(rng, bg, zc, snr_db, limit, es_syn, es_crc, c, full_rows, tag, variant=None, extra=None):
    extra = extra or {}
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
    if "ncb" in extra:
        ncb = k + int(extra["ncb"] * (n - k))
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
    rows = extra.get("rows", rows)
    if variant is None:
        t_iter, t_dec = engine_ref.iteration_timing()[(bg, rows)]
    else:
        t_iter, t_dec = engine_ref.variant_timing(bg, rows, variant)
    cb = extra.get("cb", tag % 256)
    # the governor fields of an ungoverned block come from a stream of their own,
    # so that the blocks of the older suites stay as they were
    side = np.random.default_rng(0x60F + tag)
    cmd = {"slot": tag % 16, "cb": cb, "c": c, "bg": bg - 1, "ils": ils, "zc": zc, "kp": kp,
           "f": f, "nf_len": nf_len, "rows": rows, "iter_limit": limit,
           "offset": int(rng.integers(0, 4)), "es_syn": es_syn, "es_crc": es_crc,
           "crc_sel": crc_sel, "a": kp - (24 if crc_sel != 2 else 16) if c == 1 else 0,
           "tag": tag, "gov": extra.get("gov", 0), "cbs": int(side.integers(0, 2)),
           "min_iter": extra.get("min_iter", int(side.integers(0, 64))),
           "deadline": extra.get("deadline", int(side.integers(0, 1 << 32))) & 0xFFFFFFFF,
           "t_iter": t_iter, "soft": extra.get("soft", 0)}
    ref_cmd = dict(cmd)
    ref_cmd["bg"] = bg
    stats = {}
    iterations = []
    images = []
    out, iters, stop = engine_ref.decode(ref_cmd, values, variant=variant, stats=stats,
                                         per_iteration=iterations, soft=images)
    # The header as an ungoverned block gives it; t is checked apart
    hdr = {"slot": cmd["slot"], "cb": cmd["cb"], "c": c, "kp": kp, "crc_sel": crc_sel,
           "a": cmd["a"], "tag": tag, "iters": iters, "stop": stop, "cap": limit, "t": 0,
           "duration": t_dec + (iters - 1) * t_iter, "capped": 0, "gov": cmd["gov"],
           "cbs": cmd["cbs"], "deadline": cmd["deadline"]}
    errors = int((out != np.asarray(msg)).sum())
    soft = [engine_ref.soft_lines(cmd, image) for image in images] if cmd["soft"] else []
    if soft and variant is None:
        # The model's soft values must agree with this reference at every
        # iteration that the block can stop at, and the vectors carry the model's
        stops = range(1, len(iterations) + 1) if cmd["gov"] else [iters]
        for count in stops:
            model = ldpc_decoder.soft_output(values, bg, zc, kp, f, ncb, rows, count, limit,
                                             cmd["offset"])
            lines = model_lines(model.values)
            assert lines == soft[count - 1], f"block {tag}: model and reference soft values differ"
            soft[count - 1] = lines
    return cmd, values, out, hdr, errors, stats, iterations, t_dec, soft


def model_lines(values):
    """32-value lines of the model's soft values, value 32 L + i in bits 8 i + 7 to 8 i."""
    lines = []
    for start in range(0, len(values), 32):
        lines.append(sum((int(v) & 0xFF) << (8 * i) for i, v in enumerate(values[start:start + 32])))
    return lines


def write_beats(fh, out):
    beats = (len(out) + 63) // 64
    bits = np.zeros(beats * 64, dtype=int)
    bits[:len(out)] = out
    for beat in range(beats):
        word = 0
        for i in range(64):
            word |= int(bits[64 * beat + i]) << i
        fh.write(f"D {word:016x}\n")


def write_block(fh, cmd, values, out, hdr, iterations, t_dec, soft):
    nlines = (len(values) + 31) // 32
    padded = np.zeros(nlines * 32, dtype=int)
    padded[:len(values)] = values
    beats = (len(out) + 63) // 64
    governed = len(iterations) if cmd["gov"] else 0
    # soft packets: the one of the block's own stop, or one per iteration when governed
    groups = (governed or 1) if cmd["soft"] else 0
    fh.write(f"B {pack(cmd, ECMD):046x} {nlines} {beats} {pack(hdr, DHDR):043x} {t_dec} {governed} "
             f"{groups}\n")
    for line in range(nlines):
        word = 0
        for i in range(32):
            word |= (int(padded[32 * line + i]) & 0xFF) << (8 * i)
        fh.write(f"L {word:064x}\n")
    write_beats(fh, out)
    # a governed block can stop at any iteration up to its own stop at ITER_LIMIT
    for snapshot, _, _ in iterations[:governed]:
        write_beats(fh, snapshot)
    chosen = soft[:governed] if governed else soft[hdr["iters"] - 1:hdr["iters"]]
    for lines in chosen[:groups]:
        for word in lines:
            fh.write(f"S {word:064x}\n")


def timing_suite():
    """Every row count of both graphs at Zc = 4, two full iterations each."""
    return [(bg, 4, 3.0, 2, 0, 0, 2, True, {"rows": rows})
            for bg, top in ((1, 46), (2, 42)) for rows in range(4, top + 1)]


# Governed blocks. The testbench adds its own TIME at the command's send to
# DEADLINE, so the deadlines here are offsets. The first run has deadlines
# far ahead, already past and in between, and MIN_ITER = ITER_LIMIT; the
# testbench's TIME jump lands in block 7 and brings its backstop forward.
FAR = 1 << 30
GOV_BLOCKS = [
    (1, 15, 1.0, 8, 0, 0, 3, True, {"gov": 1, "min_iter": 2, "deadline": FAR, "cb": 0}),
    (2, 13, 0.5, 8, 0, 1, 2, True, {"gov": 1, "min_iter": 3, "deadline": -500, "cb": 1}),
    (1, 9, 1.0, 10, 0, 0, 4, True, {"gov": 1, "min_iter": 1, "deadline": 4000, "cb": 0}),
    (2, 20, 5.0, 8, 1, 1, 2, True, {"gov": 1, "min_iter": 1, "deadline": 2500, "cb": 0}),
    (1, 5, 1.0, 6, 0, 0, 5, True, {"gov": 1, "min_iter": 6, "deadline": -100, "cb": 2}),
    (2, 11, 0.5, 12, 0, 0, 3, False, {"gov": 1, "min_iter": 2, "deadline": 3500, "cb": 1}),
    (1, 4, 4.0, 6, 1, 0, 2, True, {"gov": 1, "min_iter": 1, "deadline": 6000, "cb": 1}),
    (2, 7, 0.5, 16, 0, 0, 1, True, {"gov": 1, "min_iter": 2, "deadline": FAR, "cb": 0}),
    (2, 15, 1.0, 6, 0, 1, 6, True, {"gov": 1, "min_iter": 3, "deadline": 1500, "cb": 0}),
    (1, 2, 2.0, 5, 1, 1, 2, True),
    (1, 13, 0.5, 9, 0, 0, 2, False, {"gov": 1, "min_iter": 4, "deadline": 2000, "cb": 0}),
]

SUITES = {
    # bg, zc, snr dB, limit, es_syn, es_crc, c, full rows, and governor or row fields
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
    # The same blocks with SOFT on every other one, for the netlist at 32 lanes
    "lanes32_soft": [],
    "timing": timing_suite(),
    # SOFT blocks of every set index, with fillers, N_ref limits and every
    # ungoverned stop, beside blocks without SOFT
    "soft": [
        (1, 384, 5.0, 8, 1, 0, 2, True, {"soft": 1}),
        (2, 2, 6.0, 8, 0, 1, 1, False, {"soft": 1}),
        (1, 320, 1.0, 2, 0, 0, 2, False, {"soft": 1, "ncb": 0.4}),
        (2, 56, 5.0, 6, 0, 1, 3, True, {"soft": 1}),
        (1, 36, 3.0, 5, 1, 1, 2, True),
        (2, 36, 5.0, 6, 1, 0, 2, False, {"soft": 1, "ncb": 0.7}),
        (1, 352, 5.0, 3, 1, 1, 1, True, {"soft": 1}),
        (2, 13, 1.5, 4, 0, 0, 2, True, {"soft": 1}),
        (1, 208, 6.0, 5, 0, 1, 2, True, {"soft": 1}),
        (2, 15, 0.5, 3, 1, 1, 1, False, {"soft": 1, "ncb": 0.2}),
        (1, 30, 6.0, 4, 1, 0, 2, True, {"soft": 1}),
        (2, 32, 4.0, 5, 1, 1, 2, True, {"soft": 1}),
        (1, 64, 4.0, 5, 0, 1, 2, True, {"soft": 1}),
        (2, 240, 2.0, 3, 1, 1, 2, True),
        (1, 7, 5.0, 6, 1, 1, 2, True, {"soft": 1}),
        (2, 9, 4.0, 4, 1, 0, 2, False, {"soft": 1}),
    ],
    # Back-to-back SOFT blocks of BG1 Zc = 384 that stop early, so that the
    # soft buffer sets the pace
    "soft_rate": [(1, 384, 10.0, 8, 1, 1, 2, True, {"soft": 1}) for _ in range(5)],
    # The governed blocks with SOFT, for cap and deadline stops
    "soft_gov": [block[:8] + ({**(block[8] if len(block) > 8 else {}), "soft": 1},) for block in GOV_BLOCKS],
    "gov": GOV_BLOCKS,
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


SUITES["lanes32_soft"] = [block + ({"soft": number % 2},) for number, block in enumerate(SUITES["lanes32"])]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--suite", default="engine", choices=sorted(SUITES))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    parser.add_argument("--schedule", default=None, help="test schedule variant, as r2")
    parser.add_argument("--info", default=None, help="JSON of each block's command and iteration outcomes")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    info = []
    with open(args.out, "w") as fh:
        for tag, (bg, zc, snr, limit, es_syn, es_crc, c, full, *extra) in enumerate(SUITES[args.suite]):
            cmd, values, out, hdr, errors, stats, iterations, t_dec, soft = make_block(
                rng, bg, zc, snr, limit, es_syn, es_crc, c, full, tag, args.schedule,
                extra[0] if extra else None)
            if snr >= 5.0 and full:
                assert errors == 0, f"block {tag} did not decode at {snr} dB"
            print(f"block {tag}: BG{bg} Zc {zc} K' {cmd['kp']} rows {cmd['rows']} "
                  f"iterations {hdr['iters']} stop {hdr['stop']} bit errors {errors} "
                  f"stale reads {stats['stale']} of {stats['reads']}")
            write_block(fh, cmd, values, out, hdr, iterations, t_dec, soft)
            info.append({"cmd": cmd, "bg": bg, "t_dec": t_dec, "iters": hdr["iters"], "stop": hdr["stop"],
                         "iterations": [[bool(syn), bool(crc)] for _, syn, crc in iterations]})
        fh.write("E\n")
    if args.info:
        with open(args.info, "w") as fh:
            json.dump(info, fh)


if __name__ == "__main__":
    main()
