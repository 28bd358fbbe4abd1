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
from model.pudmodel import harq4  # noqa: E402
from model.pudmodel.nrcore import K0_FACTOR  # noqa: E402

TARGET_BLER = 0.1
LOSS_LIMIT_DB = 0.2
HARQ_LOSS_LIMIT_DB = 0.25

DEFAULT_POINTS = {
    1: [round(-0.9 + 0.05 * i, 2) for i in range(6)],
    2: [round(-1.25 + 0.25 * i, 2) for i in range(8)],
}

HARQ_POINTS = {
    1: [round(-1.0 + 0.1 * i, 2) for i in range(6)],
    2: [round(-1.2 + 0.2 * i, 2) for i in range(9)],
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
    point, es_n0_db, stream, count, options = task
    bg, zc, kp = options["bg"], options["zc"], options["kp"]
    k = ldpc.SYSTEMATIC_COLUMNS[bg] * zc
    f = k - kp
    ncb = (ldpc.SYSTEMATIC_COLUMNS[bg] + ldpc.GRAPH_ROWS[bg] - 2) * zc
    e = options["e"]
    rng = np.random.default_rng([options["seed"], *stream])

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
    fixed_wrong = np.any(fixed.bits != truth, axis=1)
    float_wrong = np.any(floating.bits != truth, axis=1)

    # Outcome counts indexed by 2 x fixed error + float error, kept in pairs
    # because both decoders see the same noise
    pairs = np.bincount(2 * fixed_wrong + float_wrong, minlength=4)
    fresh_errors = 0
    if options["split"]:
        fresh = ldpc.decode_fixed(
            fixed_in, bg, zc, kp, f, ncb, rows, options["iters"], options["offset"],
            0, 0, ldpc.CRC_24A, stale=False,
        )
        fresh_errors = int(np.sum(np.any(fresh.bits != truth, axis=1)))
    return point, pairs, fresh_errors, fixed.stale_reads


def nonfiller_start(bg, zc, kp, k, rv):
    k0 = K0_FACTOR[bg][rv] * zc
    fs = kp - 2 * zc
    return k0 - min(max(k0 - fs, 0), k - kp)


def run_harq_chunk(task):
    """Two transmissions (rv 0, rv 2) combined through 8-bit and 4-bit storage."""
    point, es_n0_db, stream, count, options = task
    bg, zc, kp = options["bg"], options["zc"], options["kp"]
    k = ldpc.SYSTEMATIC_COLUMNS[bg] * zc
    f = k - kp
    ncb = (ldpc.SYSTEMATIC_COLUMNS[bg] + ldpc.GRAPH_ROWS[bg] - 2) * zc
    nf_len = ncb - f
    e = options["e"]
    scale = options["scale"]
    rng = np.random.default_rng([options["seed"], *stream])

    info = np.zeros((count, k), np.uint8)
    info[:, :kp] = rng.integers(0, 2, (count, kp))
    buffer = circular_buffer(encode(info, bg, zc).astype(np.int64), zc, kp, k, ncb)
    n0 = 10.0 ** (-es_n0_db / 10.0)

    # Each transmission on its own noise, recovered into the non-filler buffer
    recovered = []
    for rv in (0, 2):
        positions = (nonfiller_start(bg, zc, kp, k, rv) + np.arange(e)) % nf_len
        received = (1.0 - 2.0 * buffer[:, positions]) / np.sqrt(2.0)
        received = received + rng.normal(0.0, np.sqrt(n0 / 2.0), received.shape)
        llr = np.clip(np.rint(2.0 * np.sqrt(2.0) * received / n0 * scale), -127, 127)
        values = np.zeros((count, nf_len), np.int64)
        for column_start in range(0, e, nf_len):
            span = min(nf_len, e - column_start)
            moved = positions[column_start:column_start + span]
            values[:, moved] = np.clip(values[:, moved] + llr[:, column_start:column_start + span],
                                       -127, 127)
        recovered.append(values)
    first, second = recovered

    def decode(stored):
        total = np.clip(stored + second, -127, 127).astype(np.int8)
        out = ldpc.decode_fixed(total, bg, zc, kp, f, ncb, options["rows"], options["iters"],
                                options["offset"], 0, 0, ldpc.CRC_24A)
        return np.any(out.bits != info[:, :kp], axis=1)

    wide_wrong = decode(first)
    pairs = {}
    for name, levels in options["tables"]:
        narrow_wrong = decode(harq4.expand(harq4.compress(first, levels), levels))
        pairs[name] = np.bincount(2 * narrow_wrong + wide_wrong, minlength=4)
    return point, pairs


# Statistics


def wilson(errors, blocks, z=1.959964):
    """95% Wilson score interval of a BLER."""
    errors = np.asarray(errors, float)
    blocks = np.asarray(blocks, float)
    p = errors / blocks
    denominator = 1.0 + z * z / blocks
    centre = (p + z * z / (2.0 * blocks)) / denominator
    half = z * np.sqrt(p * (1.0 - p) / blocks + z * z / (4.0 * blocks * blocks)) / denominator
    return np.maximum(centre - half, 0.0), np.minimum(centre + half, 1.0)


def snr_at_target(points, bler, target=TARGET_BLER):
    """SNR where BLER first falls below target, linear in log10(BLER), or None."""
    crossing = crossings(points, np.asarray(bler, float)[None, :], target)[0]
    return None if np.isnan(crossing) else float(crossing)


def crossings(points, bler, target=TARGET_BLER):
    """Crossing of every row of bler (curves over points), NaN where none.

    A curve crosses in the first interval that starts at or above the target
    and ends below it. An interval that ends at zero BLER crosses at its end
    only when it starts exactly at the target.
    """
    points = np.asarray(points, float)
    if len(points) < 2:
        return np.full(len(bler), np.nan)
    high = bler[:, :-1]
    low = bler[:, 1:]
    bracket = (high >= target) & (low < target)
    first = np.argmax(bracket, axis=1)
    found = bracket[np.arange(len(bler)), first]
    high = high[np.arange(len(bler)), first]
    low = low[np.arange(len(bler)), first]
    x0 = points[first]
    x1 = points[first + 1]
    with np.errstate(divide="ignore", invalid="ignore"):
        y0 = np.log10(high)
        y1 = np.log10(low)
        result = x0 + (np.log10(target) - y0) * (x1 - x0) / (y1 - y0)
    result = np.where(low == 0, np.where(high == target, x1, np.nan), result)
    return np.where(found, result, np.nan)


def loss_interval(points, pairs, replicates, seed):
    """Paired bootstrap of the loss at 10% BLER.

    Each point's blocks are drawn again with replacement, keeping each
    block's fixed and float outcome together, and the loss is found again
    from the redrawn curves. Returns the 2.5% and 97.5% quantiles and the
    number of replicates in which a curve did not cross, which count as an
    unbounded loss.
    """
    rng = np.random.default_rng([seed, 0xB007])
    blocks = pairs.sum(axis=1)
    fixed = np.empty((replicates, len(points)))
    floating = np.empty((replicates, len(points)))
    for i, n in enumerate(blocks):
        draw = rng.multinomial(n, pairs[i] / n, size=replicates)
        fixed[:, i] = (draw[:, 2] + draw[:, 3]) / n
        floating[:, i] = (draw[:, 1] + draw[:, 3]) / n
    loss = crossings(points, fixed) - crossings(points, floating)
    undecided = int(np.sum(np.isnan(loss)))
    loss = np.where(np.isnan(loss), np.inf, loss)
    low, high = np.quantile(loss, [0.025, 0.975])
    return low, high, undecided


# Runs


def run_points(pool, points, blocks, chunk, options, stream, totals, fresh, stale):
    tasks = []
    for snr in points:
        for index, start in enumerate(range(0, blocks, chunk)):
            tasks.append((snr, snr, (stream, int(round(snr * 1000)) + 100000, index),
                          min(chunk, blocks - start), options))
    for snr, pairs, fresh_errors, stale_reads in pool.imap_unordered(run_chunk, tasks):
        totals[snr] = totals.get(snr, np.zeros(4, np.int64)) + pairs
        fresh[snr] = fresh.get(snr, 0) + fresh_errors
        stale.add(stale_reads)


def refine_points(points, fixed_bler, float_bler, step):
    """Grid of step dB that covers both crossings and one step either side."""
    low = snr_at_target(points, float_bler)
    high = snr_at_target(points, fixed_bler)
    if low is None or high is None:
        return []
    low, high = min(low, high), max(low, high)
    first = np.floor(low / step) - 1
    last = np.ceil(high / step) + 1
    grid = {round(step * i, 3) for i in range(int(first), int(last) + 1)}
    # coarse points inside the span are run again, so that no point between
    # two refined ones has only the first pass's blocks
    grid |= {p for p in points if step * first <= p <= step * last}
    return sorted(grid)


def run_harq_points(pool, points, blocks, chunk, options, stream, totals):
    tasks = []
    for snr in points:
        for index, start in enumerate(range(0, blocks, chunk)):
            tasks.append((snr, snr, (stream, int(round(snr * 1000)) + 100000, index),
                          min(chunk, blocks - start), options))
    for snr, pairs in pool.imap_unordered(run_harq_chunk, tasks):
        entry = totals.setdefault(snr, {})
        for name, counts in pairs.items():
            entry[name] = entry.get(name, np.zeros(4, np.int64)) + counts


def harq_tables(names):
    if not names:
        return [("chosen", tuple(harq4.LEVELS))]
    unknown = [n for n in names if n not in harq4.CANDIDATES]
    if unknown:
        raise SystemExit(f"unknown table {unknown[0]}, known: {', '.join(harq4.CANDIDATES)}")
    return [(n, harq4.CANDIDATES[n]) for n in names]


def main_harq(args):
    """Loss of 4-bit against 8-bit HARQ storage after combining rv 0 and rv 2."""
    kp = args.kp or single_block_kp(args.bg, args.zc)
    e = 3 * kp // 2
    e += e % 2
    tables = harq_tables(args.tables)
    points = args.points or HARQ_POINTS[args.bg]
    refine = args.refine if args.refine is not None else 1000
    step = args.step or {1: 0.05, 2: 0.1}[args.bg]
    rows = args.rows or ldpc.GRAPH_ROWS[args.bg]
    options = dict(bg=args.bg, zc=args.zc, kp=kp, e=e, rows=rows, iters=args.iters,
                   offset=args.offset, scale=args.scale, seed=args.seed, tables=tables)

    print(f"HARQ BG{args.bg} Zc={args.zc} K'={kp} E={e} per transmission, rv 0 then rv 2, QPSK "
          f"rows={rows} iterations={args.iters} offset={args.offset} scale={args.scale} "
          f"blocks={args.blocks} refine={refine} seed={args.seed}")
    for name, levels in tables:
        print(f"table {name}: {' '.join(str(v) for v in levels)}")
    started = time.time()
    ldpc.engine_timeline(args.bg, args.zc, rows, args.iters, True)
    totals = {}
    with multiprocessing.Pool(args.jobs) as pool:
        run_harq_points(pool, points, args.blocks, args.chunk, options, 0, totals)
        print(f"first pass: {len(points)} points in {time.time() - started:.0f} s", flush=True)
        if refine:
            grid = sorted(totals)
            spans = []
            for name, _ in tables:
                pairs = np.array([totals[snr][name] for snr in grid])
                narrow = (pairs[:, 2] + pairs[:, 3]) / pairs.sum(axis=1)
                wide = (pairs[:, 1] + pairs[:, 3]) / pairs.sum(axis=1)
                spans.extend(refine_points(grid, narrow, wide, step))
            print(f"refining {len(set(spans))} points", flush=True)
            run_harq_points(pool, sorted(set(spans)), refine, args.chunk, options, 1, totals)

    grid = sorted(totals)
    names = [name for name, _ in tables]
    pairs = {name: np.array([totals[snr][name] for snr in grid]) for name in names}
    blocks = pairs[names[0]].sum(axis=1)
    wide_errors = pairs[names[0]][:, 1] + pairs[names[0]][:, 3]
    wide_low, wide_high = wilson(wide_errors, blocks)
    print("BLER of the combined decode with 95% Wilson intervals")
    print(f"{'Es/N0 dB':>9} {'blocks':>7} {'8-bit':>26}" + "".join(f" {n:>26}" for n in names))
    for i, snr in enumerate(grid):
        line = (f"{snr:9.3f} {blocks[i]:7d} {wide_errors[i] / blocks[i]:8.4f} "
                f"[{wide_low[i]:.4f}, {wide_high[i]:.4f}]")
        for name in names:
            errors = pairs[name][i, 2] + pairs[name][i, 3]
            low, high = wilson(errors, blocks[i])
            line += f" {errors / blocks[i]:8.4f} [{float(low):.4f}, {float(high):.4f}]"
        print(line)
    print(f"elapsed: {time.time() - started:.0f} s")

    wide_snr = snr_at_target(grid, wide_errors / blocks)
    if wide_snr is None:
        print("FAIL: the points do not bracket 10% BLER for 8-bit storage")
        return 1
    print(f"Es/N0 at 10% BLER: 8-bit {wide_snr:.3f} dB")
    met = True
    for name in names:
        narrow_errors = pairs[name][:, 2] + pairs[name][:, 3]
        narrow_snr = snr_at_target(grid, narrow_errors / blocks)
        if narrow_snr is None:
            print(f"FAIL {name}: the points do not bracket 10% BLER for 4-bit storage")
            met = False
            continue
        low, high, undecided = loss_interval(grid, pairs[name], args.replicates, args.seed)
        ok = high < HARQ_LOSS_LIMIT_DB
        met = met and ok
        print(f"{'PASS' if ok else 'FAIL'} {name}: 4-bit {narrow_snr:.3f} dB, loss "
              f"{narrow_snr - wide_snr:.3f} dB, 95% interval [{low:.3f}, {high:.3f}] dB by a "
              f"paired bootstrap of {args.replicates} replicates, {undecided} without a crossing")
    print(f"{'PASS' if met else 'FAIL'}: the loss interval must lie below {HARQ_LOSS_LIMIT_DB} dB")
    return 0 if met else 1


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--bg", type=int, choices=(1, 2), required=True)
    parser.add_argument("--zc", type=int, required=True)
    parser.add_argument("--kp", type=int, help="K', default the largest single-block K'")
    parser.add_argument("--blocks", type=int, default=1000, help="blocks per point of the first pass")
    parser.add_argument("--refine", type=int, help="blocks per point near the crossings, "
                        "default 8000 at BG2 and 1000 at BG1, 0 for none")
    parser.add_argument("--step", type=float, help="dB between refined points, "
                        "default 0.05 at BG1 and 0.1 at BG2")
    parser.add_argument("--iters", type=int, default=8)
    parser.add_argument("--offset", type=int, default=2, help="offset in message units")
    parser.add_argument("--scale", type=float, default=4.0,
                        help="fixed-point LLR units per natural LLR")
    parser.add_argument("--points", type=float, nargs="+", help="Es/N0 points in dB")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--chunk", type=int, default=125)
    parser.add_argument("--replicates", type=int, default=4000, help="bootstrap replicates")
    parser.add_argument("--split", action="store_true",
                        help="also run the fixed-point decoder with fresh reads")
    parser.add_argument("--rows", type=int, help="active rows, default those the transmission reaches")
    parser.add_argument("--harq", action="store_true",
                        help="loss of 4-bit against 8-bit HARQ storage after two transmissions")
    parser.add_argument("--tables", nargs="+",
                        help="with --harq, candidate level sets instead of the chosen one")
    args = parser.parse_args(argv)
    if args.harq:
        return main_harq(args)

    kp = args.kp or single_block_kp(args.bg, args.zc)
    e = 3 * kp + (3 * kp) % 2
    points = args.points or DEFAULT_POINTS[args.bg]
    refine = args.refine if args.refine is not None else {1: 1000, 2: 8000}[args.bg]
    step = args.step or {1: 0.05, 2: 0.1}[args.bg]
    rows = args.rows or reached_rows(args.bg, args.zc, kp, e)
    options = dict(bg=args.bg, zc=args.zc, kp=kp, e=e, rows=rows, iters=args.iters,
                   offset=args.offset, scale=args.scale, seed=args.seed, split=args.split)

    print(f"BG{args.bg} Zc={args.zc} K'={kp} E={e} QPSK rows={rows} "
          f"iterations={args.iters} offset={args.offset} scale={args.scale} "
          f"blocks={args.blocks} refine={refine} seed={args.seed}")
    started = time.time()
    # Build the schedule once so that the workers inherit it
    ldpc.engine_timeline(args.bg, args.zc, rows, args.iters, True)
    totals = {}
    fresh = {}
    stale = set()
    with multiprocessing.Pool(args.jobs) as pool:
        run_points(pool, points, args.blocks, args.chunk, options, 0, totals, fresh, stale)
        if refine:
            grid = sorted(totals)
            pairs = np.array([totals[snr] for snr in grid])
            fixed_bler = (pairs[:, 2] + pairs[:, 3]) / pairs.sum(axis=1)
            float_bler = (pairs[:, 1] + pairs[:, 3]) / pairs.sum(axis=1)
            extra = refine_points(grid, fixed_bler, float_bler, step)
            run_points(pool, extra, refine, args.chunk, options, 1, totals, fresh, stale)

    grid = sorted(totals)
    pairs = np.array([totals[snr] for snr in grid])
    blocks = pairs.sum(axis=1)
    fixed_errors = pairs[:, 2] + pairs[:, 3]
    float_errors = pairs[:, 1] + pairs[:, 3]
    fresh_errors = np.array([fresh[snr] for snr in grid])
    fixed_low, fixed_high = wilson(fixed_errors, blocks)
    float_low, float_high = wilson(float_errors, blocks)

    print("BLER with 95% Wilson intervals")
    header = f"{'Es/N0 dB':>9} {'blocks':>7} {'fixed BLER':>26} {'float BLER':>26}"
    print(header + (f" {'fresh BLER':>11}" if args.split else ""))
    for i, snr in enumerate(grid):
        line = (f"{snr:9.3f} {blocks[i]:7d} "
                f"{fixed_errors[i] / blocks[i]:8.4f} [{fixed_low[i]:.4f}, {fixed_high[i]:.4f}] "
                f"{float_errors[i] / blocks[i]:8.4f} [{float_low[i]:.4f}, {float_high[i]:.4f}]")
        print(line + (f" {fresh_errors[i] / blocks[i]:11.4f}" if args.split else ""))

    print(f"stale reads per iteration: {sorted(stale)}")
    print(f"elapsed: {time.time() - started:.0f} s")
    fixed_snr = snr_at_target(grid, fixed_errors / blocks)
    float_snr = snr_at_target(grid, float_errors / blocks)
    if fixed_snr is None or float_snr is None:
        print("FAIL: the points do not bracket 10% BLER for both decoders")
        return 1
    loss = fixed_snr - float_snr
    low, high, undecided = loss_interval(grid, pairs, args.replicates, args.seed)
    print(f"Es/N0 at 10% BLER: fixed {fixed_snr:.3f} dB, float {float_snr:.3f} dB")
    if args.split:
        fresh_snr = snr_at_target(grid, fresh_errors / blocks)
        if fresh_snr is not None:
            print(f"fixed point with fresh reads: {fresh_snr:.3f} dB "
                  f"(quantization {fresh_snr - float_snr:.3f} dB, stale reads "
                  f"{fixed_snr - fresh_snr:.3f} dB)")
    print(f"loss {loss:.3f} dB, 95% interval [{low:.3f}, {high:.3f}] dB by a paired bootstrap "
          f"of {args.replicates} replicates, {undecided} without a crossing")
    met = high < LOSS_LIMIT_DB
    verdict = "PASS" if met else "FAIL"
    print(f"{verdict}: the loss interval must lie below {LOSS_LIMIT_DB} dB")
    return 0 if met else 1


if __name__ == "__main__":
    sys.exit(main())
