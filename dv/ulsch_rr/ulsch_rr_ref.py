#!/usr/bin/env python3
"""UL-SCH rate recovery reference and vector generator."""

import argparse
import os
import sys

import numpy as np

LIFTING_SIZES = sorted(
    a * (1 << j)
    for a, jmax in ((2, 7), (3, 7), (5, 6), (7, 5), (9, 5), (11, 5), (13, 4), (15, 4))
    for j in range(jmax + 1)
)

# Record layout of the UL-SCH job record
LJOB_FIELDS = (
    ("slot", 0, 4),
    ("qm", 4, 4),
    ("c", 8, 8),
    ("e0", 16, 21),
    ("e1", 37, 21),
    ("c_e0", 58, 8),
    ("erow0", 66, 18),
    ("erow1", 84, 18),
    ("k0nf", 102, 15),
    ("nf_len", 117, 15),
    ("nlines", 132, 10),
)
LJOB_W = 142
LINE_VALUES = 32
# Value sent in the lanes of the last line past NF_LEN
BLOCK_END = 0x80


def pack_record(job):
    word = 0
    for name, low, width in LJOB_FIELDS:
        value = job[name]
        assert 0 <= value < (1 << width), (name, value)
        word |= value << low
    return word


def segment(a_bits, bg):
    """Code block segmentation of 38.212, 5.2.2, for a TB of a_bits."""
    crc_len = 24 if a_bits > 3824 else 16
    b = a_bits + crc_len
    kcb = 8448 if bg == 1 else 3840
    if b <= kcb:
        c = 1
        b_prime = b
    else:
        c = -(-b // (kcb - 24))
        b_prime = b + 24 * c
    k_prime = b_prime // c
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
    zc = min(z for z in LIFTING_SIZES if kb * z >= k_prime)
    return c, k_prime, zc


def code_params(bg, zc, k_prime, rv, nref=0):
    """Circular buffer figures for one code block."""
    k = (22 if bg == 1 else 10) * zc
    n = (66 if bg == 1 else 50) * zc
    ncb = min(n, nref) if nref else n
    table = {1: (0, 17, 33, 56), 2: (0, 13, 25, 43)}[bg]
    k0 = (table[rv] * ncb // n) * zc
    f = k - k_prime
    filler_start = k_prime - 2 * zc
    filler_end = k - 2 * zc
    if k0 <= filler_start:
        k0nf = k0
    elif k0 < filler_end:
        k0nf = filler_start
    else:
        k0nf = k0 - f
    nf_len = ncb - f
    return {
        "bg": bg, "rv": rv, "zc": zc, "k": k, "k_prime": k_prime, "n": n, "ncb": ncb, "f": f,
        "k0": k0, "k0nf": k0nf, "nf_len": nf_len, "nlines": -(-nf_len // LINE_VALUES),
    }


def split_e(g, c, qm, nl=1):
    """Per-block E of 38.212, 5.4.2.1, as (E0, E1, number of E0 blocks)."""
    symbols = g // (nl * qm)
    c_e0 = c - symbols % c
    e0 = nl * qm * (symbols // c)
    e1 = nl * qm * (-(-symbols // c))
    return e0, e1, c_e0


def recover_block(llrs, qm, k0nf, nf_len):
    """Bit-exact accumulation into the non-filler buffer, in the unit's order."""
    e = len(llrs)
    erow = e // qm
    values = np.zeros(nf_len, dtype=np.int64)
    touched = np.zeros(nf_len, dtype=bool)
    for group in range(-(-erow // 16)):
        for row in range(qm):
            for j in range(16 * group, min(16 * group + 16, erow)):
                p = (k0nf + row * erow + j) % nf_len
                llr = max(-127, int(llrs[j * qm + row]))
                values[p] = min(127, max(-127, values[p] + llr))
                touched[p] = True
    return values, touched


def block_lines(values, touched, nlines):
    lines = []
    for line in range(nlines):
        word = 0
        hit = False
        for lane in range(LINE_VALUES):
            p = LINE_VALUES * line + lane
            if p < len(values):
                word |= (int(values[p]) & 0xFF) << (8 * lane)
                hit = hit or bool(touched[p])
            else:
                word |= BLOCK_END << (8 * lane)
        lines.append((line == nlines - 1, hit, word))
    return lines


def py3gpp_recover(llrs, params, qm):
    """Unsaturated recovery by py3gpp, with the filler positions taken out."""
    from py3gpp.nrRateRecoverLDPC import _rateRecover

    info = {"K": params["k"], "Zc": params["zc"], "F": params["f"], "N": params["n"]}
    out = _rateRecover(np.asarray(llrs, dtype=float), info, params["k0"], params["ncb"], qm)
    out = out[: params["ncb"]]
    keep = ~np.isinf(out)
    return out[keep]


def check_rate_match(params, qm, e, rng):
    """Rate-match a random code word with py3gpp and recover it with the model."""
    from py3gpp.nrRateMatchLDPC import nrRateMatchLDPC

    modulation = {1: "pi/2-BPSK", 2: "QPSK", 4: "16QAM", 6: "64QAM", 8: "256QAM"}[qm]
    n = params["n"]
    code = rng.integers(0, 2, n)
    filler_start = params["k_prime"] - 2 * params["zc"]
    code[filler_start : filler_start + params["f"]] = -1
    bits = nrRateMatchLDPC(code.reshape(n, 1), e, params["rv"], modulation, 1)
    llrs = 1 - 2 * np.asarray(bits, dtype=np.int64)
    values, _ = recover_block(llrs, qm, params["k0nf"], params["nf_len"])
    nonfiller = code[code != -1]
    counts = np.zeros(params["nf_len"], dtype=np.int64)
    for idx in range(e):
        counts[(params["k0nf"] + idx) % params["nf_len"]] += 1
    expect = counts * (1 - 2 * nonfiller)
    if not np.array_equal(values, expect):
        raise SystemExit(f"rate matching cross-check failed for {params} Qm={qm} E={e}")


def make_job(slot, params, qm, c, e0, e1, c_e0):
    assert e0 % qm == 0 and e1 % qm == 0 and e0 > 0 and e1 > 0
    return {
        "slot": slot, "qm": qm, "c": c, "e0": e0, "e1": e1, "c_e0": c_e0,
        "erow0": e0 // qm, "erow1": e1 // qm, "k0nf": params["k0nf"],
        "nf_len": params["nf_len"], "nlines": params["nlines"], "params": params,
    }


def build_cases(rng):
    """Job list: each entry is (job, llr amplitude)."""
    cases = []
    slot = 0

    def add(params, qm, g, c=1, amplitude=127):
        nonlocal slot
        e0, e1, c_e0 = split_e(g, c, qm)
        cases.append((make_job(slot % 16, params, qm, c, e0, e1, c_e0), amplitude))
        slot += 1

    # Filler of 376 bits, runs across the filler gap
    c, kp, zc = segment(8048, 1)
    assert (c, zc, 22 * zc - kp) == (1, 384, 376)
    add(code_params(1, zc, kp, 0), 2, 17000, amplitude=40)

    # Redundancy version 3 wrapping through the filler region, with repeats
    add(code_params(1, zc, kp, 3), 6, 30000)
    add(code_params(1, zc, kp, 3), 2, 26000, amplitude=3)

    # Smallest BG1 size that the case list names, Zc = 15
    c, kp, zc = segment(296, 1)
    assert zc == 15
    for rv, qm, g, amp in ((0, 2, 3000, 127), (1, 4, 2000, 20), (2, 8, 2400, 127),
                           (3, 1, 1900, 30), (3, 6, 972, 127)):
        add(code_params(1, zc, kp, rv), qm, g, amplitude=amp)

    # Three blocks with two lengths, retransmitted at other modulation orders
    c, kp, zc = segment(20496, 1)
    assert c == 3
    add(code_params(1, zc, kp, 2), 4, 36004, c=3, amplitude=50)
    add(code_params(1, zc, kp, 1), 8, 30000, c=3)
    add(code_params(1, zc, kp, 3), 1, 9001, c=3, amplitude=60)

    # Limited circular buffer
    c, kp, zc = segment(400, 2)
    assert zc == 52
    add(code_params(2, zc, kp, 2, nref=1800), 6, 2400, amplitude=127)
    add(code_params(2, zc, kp, 3, nref=1800), 4, 1200, amplitude=30)

    # Tiny blocks, several block ends inside one input group
    tiny = code_params(2, 2, 18, 1)
    add(tiny, 2, 2 * (4 * 3 + 1), c=4, amplitude=127)
    add(tiny, 1, 4 * 5 + 2, c=4, amplitude=127)
    add(tiny, 8, 8 * (3 * 2 + 2), c=3, amplitude=127)

    # Short random jobs with made-up block figures
    for _ in range(24):
        bg = int(rng.integers(1, 3))
        zc = int(rng.choice([z for z in LIFTING_SIZES if z <= 64]))
        kb = 22 if bg == 1 else 10
        kp = int(rng.integers(max(2 * zc + 1, kb * zc - zc + 1), kb * zc + 1))
        if (66 if bg == 1 else 50) * zc - (kb * zc - kp) < 16:
            continue
        params = code_params(bg, zc, kp, int(rng.integers(0, 4)))
        qm = int(rng.choice([1, 2, 4, 6, 8]))
        c = int(rng.integers(1, 5))
        g = qm * int(rng.integers(c, 3 * params["nf_len"] // qm + c + 3))
        add(params, qm, g, c=c, amplitude=int(rng.choice([5, 127])))

    # Full-rate block pair at BG1, Zc = 384, rate 1/3, last so that it can be timed
    params = code_params(1, 384, 8448, 0)
    add(params, 8, 2 * 25344, c=2, amplitude=127)
    return cases


def rate_cases(qm):
    """One job of five BG1, Zc = 384, rate 1/3 blocks at one modulation order.

    E is a little above NF_LEN, so every row wraps once, and E mod 16 is not 0,
    so input groups fall across the halves after the first block.
    """
    params = code_params(1, 384, 8448, 0)
    e = qm * -(-25428 // qm)
    job = make_job(0, params, qm, 5, e, e, 5)
    return [(job, 40)]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--rate-qm", type=int, choices=(1, 2, 4, 6, 8))
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.out, exist_ok=True)

    cases = rate_cases(args.rate_qm) if args.rate_qm else build_cases(rng)
    all_llrs = []
    all_lines = []
    records = []
    cross_checked = 0
    for job, amplitude in cases:
        params = job["params"]
        records.append(pack_record(job))
        for block in range(job["c"]):
            e = job["e0"] if block < job["c_e0"] else job["e1"]
            llrs = rng.integers(-amplitude, amplitude + 1, e)
            if amplitude == 127:
                llrs[rng.random(e) < 0.01] = -128
            all_llrs.extend(int(x) & 0xFF for x in llrs)
            values, touched = recover_block(llrs, job["qm"], job["k0nf"], job["nf_len"])
            all_lines.extend(block_lines(values, touched, job["nlines"]))
            n_buffer = job["nf_len"]
            if np.all(np.abs(values) < 127) and (e <= n_buffer or e % n_buffer):
                reference = py3gpp_recover(llrs, params, job["qm"])
                if not np.array_equal(reference.astype(np.int64), values):
                    raise SystemExit(f"py3gpp recovery differs for job {job['slot']}")
                cross_checked += 1

    # The public recovery call for the A = 8048 jobs, whose segmentation py3gpp derives itself
    public_checked = 0
    offset = 0
    for job, amplitude in cases:
        params = job["params"]
        e = job["e0"]
        if params["k_prime"] == 8072 and job["qm"] == 2 and job["c"] == 1:
            from py3gpp.nrRateRecoverLDPC import nrRateRecoverLDPC

            llrs = np.array([x - 256 if x > 127 else x for x in all_llrs[offset : offset + e]])
            out = nrRateRecoverLDPC(llrs.astype(float), 8048, 0.5, params["rv"], "QPSK", 1)[:, 0]
            values, _ = recover_block(llrs, 2, job["k0nf"], job["nf_len"])
            if not np.array_equal(out[~np.isinf(out)].astype(np.int64), values):
                raise SystemExit("py3gpp nrRateRecoverLDPC differs for A = 8048")
            public_checked += 1
        offset += job["c_e0"] * job["e0"] + (job["c"] - job["c_e0"]) * job["e1"]
    if public_checked != 2 and not args.rate_qm:
        raise SystemExit("expected two A = 8048 QPSK jobs for the public recovery check")

    # Rate matching by py3gpp against the model at full circular buffers
    for bg, a_bits, rv, qm, e in ((1, 296, 3, 4, 2000), (2, 400, 2, 6, 1800), (1, 8048, 3, 2, 30000)):
        c, kp, zc = segment(a_bits, bg)
        params = code_params(bg, zc, kp, rv)
        check_rate_match(params, qm, e, rng)

    with open(os.path.join(args.out, "jobs.hex"), "w") as handle:
        handle.write("".join(f"{r:036x}\n" for r in records))
    with open(os.path.join(args.out, "llr.hex"), "w") as handle:
        handle.write("".join(f"{x:02x}\n" for x in all_llrs))
    with open(os.path.join(args.out, "lines.hex"), "w") as handle:
        for last, hit, word in all_lines:
            handle.write(f"{(int(last) << 257) | (int(hit) << 256) | word:065x}\n")
    with open(os.path.join(args.out, "sizes.hex"), "w") as handle:
        handle.write(f"{len(records):08x}\n{len(all_llrs):08x}\n{len(all_lines):08x}\n")
    print(f"{len(records)} jobs, {len(all_llrs)} LLRs, {len(all_lines)} lines, "
          f"{cross_checked} blocks matched py3gpp, {public_checked} through nrRateRecoverLDPC")
    return 0


if __name__ == "__main__":
    sys.exit(main())
