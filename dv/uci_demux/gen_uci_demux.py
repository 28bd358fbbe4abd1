#!/usr/bin/env python3
"""Stimulus and expected outputs for the UCI demultiplexer routing test."""
import argparse
import copy
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "ingest"))
from ingest_ref import VectorWriter, job_beats, new_rng, random_job  # noqa: E402


def plain_symbol(nre, **counts):
    sym = dict(nre=nre, rsv_cnt=0, rsv_d=1, ack_cnt=0, ack_d=1, csi1_cnt=0, csi1_d=1,
               csi2_cnt=0, csi2_d=1)
    sym.update(counts)
    return sym


def build(lanes, seed):
    rng = new_rng(seed)
    out = VectorWriter(lanes)
    jobs, stream = [], []
    slot = 0

    def add(job, beats=None):
        nonlocal slot
        slot += 1
        job["slot"] = slot % 16
        jobs.append(job)
        stream.extend(beats if beats is not None else job_beats(job, lanes, rng))

    # Random plans with every class, every Qm and NL
    for _ in range(24):
        add(random_job(rng, 0, lanes, part1=0, ulsch=1))
    for _ in range(6):
        add(random_job(rng, 0, lanes, small=True, part1=0, ulsch=1))

    # Reserved REs spaced 3 and a 1-bit HARQ-ACK every second one of them
    job = random_job(rng, 0, lanes, nsym=1, per_re=(2, 1), small=True, part1=0, ulsch=1)
    job["symbols"] = [plain_symbol(120, rsv_cnt=40, rsv_d=3, ack_cnt=20, ack_d=2)]
    add(job)
    job = copy.deepcopy(job)
    job["symbols"] = [plain_symbol(120, rsv_cnt=40, rsv_d=3, ack_cnt=20, ack_d=2,
                                   csi1_cnt=10, csi1_d=7, csi2_cnt=30, csi2_d=2)]
    add(job)

    # 2-bit HARQ-ACK on the first symbol of the second hop, puncturing UL-SCH
    job = random_job(rng, 0, lanes, nsym=4, per_re=(4, 2), small=True, part1=0, ulsch=1)
    job["symbols"] = [
        plain_symbol(24, rsv_cnt=6, rsv_d=4, csi1_cnt=5, csi1_d=3),
        plain_symbol(24, csi2_cnt=8, csi2_d=2),
        dict(plain_symbol(24, rsv_cnt=6, rsv_d=4, ack_cnt=3, ack_d=2), hop=1),
        plain_symbol(24, rsv_cnt=6, rsv_d=4, ack_cnt=6, ack_d=1, csi2_cnt=4, csi2_d=5),
    ]
    add(job)

    # UCI-only jobs
    for _ in range(3):
        add(random_job(rng, 0, lanes, part1=0, ulsch=0))

    # Part-1 pass, then the full job on the same LLRs
    for small in (False, True):
        full = random_job(rng, 0, lanes, small=small, part1=0, ulsch=1)
        beats = job_beats(full, lanes, rng)
        first = copy.deepcopy(full)
        first["part1"] = 1
        add(first, copy.deepcopy(beats))
        add(full, beats)

    # Pi/2-BPSK at half rate, and one-beat symbols
    add(random_job(rng, 0, lanes, per_re=(1, 1), part1=0, ulsch=1))
    add(random_job(rng, 0, lanes, nsym=14, per_re=(2, 1), nre=lanes // 2, part1=0, ulsch=1))

    out.phase(jobs, stream)
    return out


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--lanes", type=int, default=16)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--stim", required=True)
    parser.add_argument("--exp", required=True)
    args = parser.parse_args()
    build(args.lanes, args.seed).write(args.stim, args.exp, "dv/uci_demux/gen_uci_demux.py")


if __name__ == "__main__":
    main()
