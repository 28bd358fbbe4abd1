#!/usr/bin/env python3
"""Fixed-point against floating-point BLER of the layered decoder, QPSK over AWGN."""

import argparse
import multiprocessing
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from model import ldpc_decoder as ldpc  # noqa: E402

TARGET_BLER = 0.1
LOSS_LIMIT_DB = 0.2

DEFAULT_POINTS = {
    1: [round(-1.0 + 0.05 * i, 2) for i in range(9)],
    2: [round(-1.25 + 0.25 * i, 2) for i in range(8)],
}


# Code parameters


def lifting_sizes():
    return sorted(z for sizes in ldpc.LIFTING_SETS for z in sizes)


def single_block_kp(bg, zc):
    """Largest K' that 38.212, 5.2.2 and 5.3.2 map onto zc with one code block."""
    limit = 8448 if bg == 1 else 3840
    for b in range(limit, 0, -1):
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
        lifting = min(z for z in lifting_sizes() if kb * z >= b)
        if lifting == zc:
            return b
    raise ValueError(f"no single-block K' for BG{bg} Zc={zc}")


def reached_rows(bg, zc, kp, e):
    """Rows whose parity columns an rv 0 transmission of e bits reaches, at least 4."""
    k = ldpc.SYSTEMATIC_COLUMNS[bg] * zc
    ncb = (ldpc.SYSTEMATIC_COLUMNS[bg] + ldpc.GRAPH_ROWS[bg] - 2) * zc
    last = min(e + (k - kp), ncb) - 1
    column = (last + 2 * zc) // zc
    return min(ldpc.GRAPH_ROWS[bg], max(4, column - ldpc.SYSTEMATIC_COLUMNS[bg] + 1))


# Encoder


def _py3gpp_set_is_right(bg, zc):
    # nrLDPCEncode picks its lifting set from the code block length and gets
    # it wrong for BG2 at most sizes up to 64, so we pass the right set there.
    return bg == 1 or zc > 64


def encode(blocks, bg, zc):
    """LDPC code words (B, N + 2 zc) of message rows (B, K), fillers as 0."""
    from py3gpp import nrLDPCEncode
    from py3gpp.nrLDPCEncode import _encode, _gen_submat, _load_basegraph

    blocks = np.atleast_2d(blocks)
    if _py3gpp_set_is_right(bg, zc):
        coded = nrLDPCEncode(blocks.T.astype(np.int64), bg).T.astype(np.uint8)
        prefix = blocks[:, : 2 * zc].astype(np.uint8)
        return np.concatenate([prefix, coded], axis=1)
    graph = _load_basegraph(ldpc.lifting_set(zc), bg)
    parts = _gen_submat(graph, ldpc.SYSTEMATIC_COLUMNS[bg], zc, bg)
    return np.stack([_encode(row.astype(np.float64), *parts) for row in blocks])


def circular_buffer(codewords, zc, kp, k, ncb):
    """Non-filler circular buffer (B, ncb - F) of full code words."""
    buffer = codewords[:, 2 * zc : 2 * zc + ncb]
    return np.concatenate(
        [buffer[:, : kp - 2 * zc], buffer[:, k - 2 * zc :]], axis=1
    )


# One chunk of blocks at one point


def run_chunk(task):
    point, es_n0_db, chunk, count, options = task
    bg, zc, kp = options["bg"], options["zc"], options["kp"]
    k = ldpc.SYSTEMATIC_COLUMNS[bg] * zc
    f = k - kp
    ncb = (ldpc.SYSTEMATIC_COLUMNS[bg] + ldpc.GRAPH_ROWS[bg] - 2) * zc
    e = options["e"]
    rng = np.random.default_rng([options["seed"], point, chunk])

    info = np.zeros((count, k), np.uint8)
    info[:, :kp] = rng.integers(0, 2, (count, kp))
    buffer = circular_buffer(encode(info, bg, zc).astype(np.int64), zc, kp, k, ncb)
    nf_len = ncb - f
    selected = np.arange(e) % nf_len
    bits = buffer[:, selected]

    # QPSK on AWGN, LLR positive for bit 0
    n0 = 10.0 ** (-es_n0_db / 10.0)
    received = (1.0 - 2.0 * bits) / np.sqrt(2.0)
    received = received + rng.normal(0.0, np.sqrt(n0 / 2.0), received.shape)
    llr = 2.0 * np.sqrt(2.0) * received / n0

    # Rate recovery into the non-filler buffer
    scale = options["scale"]
    quantized = np.clip(np.rint(llr * scale), -127, 127).astype(np.int64)
    fixed_in = np.zeros((count, nf_len), np.int64)
    float_in = np.zeros((count, nf_len))
    for column_start in range(0, e, nf_len):
        span = min(nf_len, e - column_start)
        fixed_in[:, :span] += quantized[:, column_start : column_start + span]
        float_in[:, :span] += llr[:, column_start : column_start + span]
    fixed_in = np.clip(fixed_in, -127, 127).astype(np.int8)

    rows = options["rows"]
    fixed = ldpc.decode_fixed(
        fixed_in, bg, zc, kp, f, ncb, rows, options["iters"], options["offset"],
        0, 0, ldpc.CRC_24A,
    )
    floating = ldpc.decode_float(
        float_in, bg, zc, kp, f, ncb, rows, options["iters"],
        options["offset"] / scale,
    )
    truth = info[:, :kp]
    fixed_errors = int(np.sum(np.any(fixed.bits != truth, axis=1)))
    float_errors = int(np.sum(np.any(floating.bits != truth, axis=1)))
    fresh_errors = 0
    if options["split"]:
        fresh = ldpc.decode_fixed(
            fixed_in, bg, zc, kp, f, ncb, rows, options["iters"], options["offset"],
            0, 0, ldpc.CRC_24A, stale=False,
        )
        fresh_errors = int(np.sum(np.any(fresh.bits != truth, axis=1)))
    return point, count, fixed_errors, float_errors, fresh_errors, fixed.stale_reads


def snr_at_target(points, bler, target=TARGET_BLER):
    """SNR where BLER crosses target, linear in log10(BLER), or None."""
    for i in range(len(points) - 1):
        high, low = bler[i], bler[i + 1]
        if high >= target > low:
            if low == 0:
                return points[i + 1] if high == target else None
            x0, x1 = points[i], points[i + 1]
            y0, y1 = np.log10(high), np.log10(low)
            return x0 + (np.log10(target) - y0) * (x1 - x0) / (y1 - y0)
    return None


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--bg", type=int, choices=(1, 2), required=True)
    parser.add_argument("--zc", type=int, required=True)
    parser.add_argument("--kp", type=int, help="K', default the largest single-block K'")
    parser.add_argument("--blocks", type=int, default=1000)
    parser.add_argument("--iters", type=int, default=8)
    parser.add_argument("--offset", type=int, default=2, help="offset in message units")
    parser.add_argument("--scale", type=float, default=4.0,
                        help="fixed-point LLR units per natural LLR")
    parser.add_argument("--points", type=float, nargs="+", help="Es/N0 points in dB")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--chunk", type=int, default=125)
    parser.add_argument("--split", action="store_true",
                        help="also run the fixed-point decoder with fresh reads")
    parser.add_argument("--rows", type=int, help="active rows, default those the transmission reaches")
    args = parser.parse_args(argv)

    kp = args.kp or single_block_kp(args.bg, args.zc)
    e = 3 * kp + (3 * kp) % 2
    points = args.points or DEFAULT_POINTS[args.bg]
    rows = args.rows or reached_rows(args.bg, args.zc, kp, e)
    options = dict(bg=args.bg, zc=args.zc, kp=kp, e=e, rows=rows, iters=args.iters,
                   offset=args.offset, scale=args.scale, seed=args.seed, split=args.split)

    tasks = []
    for index, snr in enumerate(points):
        for chunk, start in enumerate(range(0, args.blocks, args.chunk)):
            tasks.append((index, snr, chunk, min(args.chunk, args.blocks - start), options))

    print(f"BG{args.bg} Zc={args.zc} K'={kp} E={e} QPSK rows={rows} "
          f"iterations={args.iters} offset={args.offset} scale={args.scale} "
          f"blocks={args.blocks} seed={args.seed}")
    started = time.time()
    # Build the schedule once so that the workers inherit it
    ldpc.engine_timeline(args.bg, args.zc, rows, args.iters, True)
    totals = np.zeros((len(points), 4), np.int64)
    stale = None
    with multiprocessing.Pool(args.jobs) as pool:
        for point, count, *errors, stale_reads in pool.imap_unordered(run_chunk, tasks):
            totals[point] += (count, *errors)
            stale = stale_reads

    fixed_bler = totals[:, 1] / totals[:, 0]
    float_bler = totals[:, 2] / totals[:, 0]
    fresh_bler = totals[:, 3] / totals[:, 0]
    header = f"{'Es/N0 dB':>9} {'blocks':>7} {'fixed BLER':>11} {'float BLER':>11}"
    print(header + (f" {'fresh BLER':>11}" if args.split else ""))
    for i, snr in enumerate(points):
        line = f"{snr:9.2f} {totals[i, 0]:7d} {fixed_bler[i]:11.4f} {float_bler[i]:11.4f}"
        print(line + (f" {fresh_bler[i]:11.4f}" if args.split else ""))

    fixed_snr = snr_at_target(points, fixed_bler)
    float_snr = snr_at_target(points, float_bler)
    print(f"stale reads per iteration: {stale}")
    print(f"elapsed: {time.time() - started:.0f} s")
    if fixed_snr is None or float_snr is None:
        print("FAIL: the points do not bracket 10% BLER for both decoders")
        return 1
    loss = fixed_snr - float_snr
    print(f"Es/N0 at 10% BLER: fixed {fixed_snr:.3f} dB, float {float_snr:.3f} dB")
    fresh_snr = snr_at_target(points, fresh_bler) if args.split else None
    if fresh_snr is not None:
        print(f"fixed point with fresh reads: {fresh_snr:.3f} dB "
              f"(quantization {fresh_snr - float_snr:.3f} dB, stale reads "
              f"{fixed_snr - fresh_snr:.3f} dB)")
    verdict = "PASS" if loss <= LOSS_LIMIT_DB else "FAIL"
    print(f"{verdict}: fixed-point loss {loss:.3f} dB (limit {LOSS_LIMIT_DB} dB)")
    return 0 if loss <= LOSS_LIMIT_DB else 1


if __name__ == "__main__":
    sys.exit(main())
