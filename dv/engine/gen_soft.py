#!/usr/bin/env python3
"""Soft buffer and packer cases: random APP images and the soft lines that the
interface chapter's HARQ image layout gives for them."""

import argparse

import numpy as np

LIFTING_SIZES = sorted({a << j for a in (2, 3, 5, 7, 9, 11, 13, 15) for j in range(8) if (a << j) <= 384})
GRAPHS = {1: (68, 22), 2: (52, 10)}


def soft_packet(app, bg, zc, kp, f, ncb):
    """Walk the circular buffer from k = 0, skip the fillers and saturate."""
    values = []
    for k in range(ncb):
        if kp - 2 * zc <= k < kp - 2 * zc + f:
            continue
        bit = k + 2 * zc
        values.append(max(-127, min(127, int(app[bit // zc][bit % zc]))))
    lines = []
    for start in range(0, len(values), 32):
        chunk = values[start:start + 32]
        lines.append(sum((v & 0xFF) << (8 * i) for i, v in enumerate(chunk)))
    return len(values), lines


def cases(rng, lanes):
    """Every lifting size of both graphs, then fillers at the extremes and N_ref limits."""
    picks = []
    for zc in [z for z in LIFTING_SIZES if z <= lanes]:
        for bg in (1, 2):
            picks.append((bg, zc, None, None))
    for bg, zc in ((1, 384), (2, 384), (1, 352), (2, 36), (1, 32), (2, 2)):
        if zc <= lanes:
            picks.append((bg, zc, 0, None))
            picks.append((bg, zc, None, "nref"))
            picks.append((bg, zc, "max", "nref"))
    out = []
    for bg, zc, f_pick, ncb_pick in picks:
        ncol, kb = GRAPHS[bg]
        k = kb * zc
        fmax = max(0, min(k - 2 * zc - 1, 3 * zc + 40))
        f = int(rng.integers(0, fmax + 1)) if f_pick is None else (0 if f_pick == 0 else fmax)
        kp = k - f
        n = (ncol - 2) * zc
        ncb = n if ncb_pick is None and rng.random() < 0.5 else int(rng.integers(k, n + 1))
        app = rng.integers(-511, 512, size=(68, lanes))
        app[:, zc:] = 0
        if rng.random() < 0.3:
            app = rng.integers(-140, 141, size=(68, lanes))
            app[:, zc:] = 0
        nf_len, lines = soft_packet(app, bg, zc, kp, f, ncb)
        out.append((bg, zc, kp, f, nf_len, app, lines))
    return out


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--lanes", type=int, default=384)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    all_cases = cases(rng, args.lanes)
    with open(args.out, "w") as fh:
        for number, (bg, zc, kp, f, nf_len, app, lines) in enumerate(all_cases):
            tag = (number * 7919) & 0xFFFF
            cb = number % 5
            c = cb + 1 + (number % 2)
            fh.write(f"C {bg - 1} {zc} {kp} {f} {nf_len} {number & 15} {cb} {c} {tag} {len(lines)}\n")
            for column in range(68):
                word = 0
                for lane in range(args.lanes):
                    word |= (int(app[column][lane]) & 0x3FF) << (10 * lane)
                fh.write(f"A {word:x}\n")
            for line in lines:
                fh.write(f"S {line:064x}\n")
        fh.write("E\n")
    print(f"{len(all_cases)} cases, {sum(len(c[6]) for c in all_cases)} lines")


if __name__ == "__main__":
    main()
