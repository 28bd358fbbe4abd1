#!/usr/bin/env python3
"""Stimulus and expected outputs for the ingest framing and descrambling test."""
import argparse

from ingest_ref import VectorWriter, job_beats, new_rng, random_job, stray_beats


def build(lanes, seed):
    rng = new_rng(seed)
    out = VectorWriter(lanes)
    slot = 0

    def job(**flags):
        nonlocal slot
        slot += 1
        return random_job(rng, slot, lanes, **flags)

    # Phase one: leftover beats before the first job, then every framing case
    jobs, stream = [], stray_beats(rng, lanes, 3)

    def add(j, beats=None):
        jobs.append(j)
        stream.extend(beats if beats is not None else job_beats(j, lanes, rng))

    for qm in (1, 2, 4, 6, 8):
        add(job(per_re=(qm, rng.randint(1, 4))))

    # One-beat symbols back to back
    add(job(nsym=14, per_re=(2, 1), nre=lanes // 2))
    add(job(nsym=14, per_re=(6, 1), nre=2))
    add(job(nsym=14, per_re=(1, 1), nre=lanes))

    # Missing tlast followed by two jobs of equal length
    first = job(nsym=3, per_re=(2, 2), nre=10)
    beats = job_beats(first, lanes, rng)
    beats[-1]["last"] = False
    add(first, beats)
    twin = job(nsym=3, per_re=(2, 2), nre=10)
    add(twin)
    add(job(nsym=3, per_re=(2, 2), nre=10))

    # Early tlast, with the rest of the job still sent unmarked
    early = job(nsym=4, per_re=(4, 1), nre=12)
    beats = job_beats(early, lanes, rng)
    beats[2]["last"] = True
    add(early, beats)
    add(job())

    # Job-start mark inside a job
    cut = job(nsym=5, per_re=(2, 1), nre=20)
    add(cut, job_beats(cut, lanes, rng)[:3])
    add(job())

    # Symbol mark and keep that disagree with the plan
    bad = job(nsym=3, per_re=(4, 2), nre=6)
    beats = job_beats(bad, lanes, rng)
    beats[1]["sym"] = not beats[1]["sym"]
    beats[2]["keep"] ^= 0x3
    add(bad, beats)

    # Rejected jobs, closed by tlast and by the next mark
    add(job(drain=1))
    add(job())
    drained = job(drain=1)
    beats = job_beats(drained, lanes, rng)
    beats[-1]["last"] = False
    add(drained, beats)
    add(job(bypass=1))
    add(job(bypass=0), None)

    # Saturated inputs, descrambled and bypassed
    for bypass in (0, 1):
        j = job(bypass=bypass, nsym=2)
        add(j, job_beats(j, lanes, rng, llr_range=(-128, -127)))

    # Stream cut short by the reset in the middle of a job
    tail = job(nsym=14, per_re=(8, 2), nre=30)
    jobs.append(tail)
    stream.extend(job_beats(tail, lanes, rng)[:20])
    out.phase(jobs, stream)
    out.reset(3)

    # Phase two: leftover beats in the first cycle after reset, then jobs, the
    # last one cut short and two more queued when quiesce arrives
    jobs, stream = [], stray_beats(rng, lanes, 2)
    for _ in range(6):
        add(job())
    tail = job(nsym=14, per_re=(4, 2), nre=30)
    jobs.append(tail)
    stream.extend(job_beats(tail, lanes, rng)[:10])
    jobs.append(job(drain=1))
    jobs.append(job())
    stream.extend(stray_beats(rng, lanes, 4))
    out.phase(jobs, stream)
    out.quiesce(5)

    # Phase three: normal operation after quiesce
    jobs, stream = [], []
    for _ in range(4):
        add(job())
    out.phase(jobs, stream)
    return out


def build_rate(lanes, seed):
    """Back-to-back jobs at full rate, many of them with one-beat symbols."""
    rng = new_rng(seed)
    out = VectorWriter(lanes)
    jobs, stream = [], []
    for index in range(16):
        qm, nl = rng.choice([(2, 1), (4, 1), (2, 2), (6, 1), (8, 2), (4, 4)])
        per_re = qm * nl
        if index % 2 == 0:
            nre = max(1, rng.randint(1, lanes // per_re) if per_re <= lanes else 1)
        else:
            nre = None
        job = random_job(rng, index, lanes, nsym=14, per_re=(qm, nl), nre=nre, part1=0, ulsch=1)
        jobs.append(job)
        stream.extend(job_beats(job, lanes, rng))
    out.phase(jobs, stream)
    return out


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--lanes", type=int, default=16)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--stim", required=True)
    parser.add_argument("--exp", required=True)
    parser.add_argument("--rate", action="store_true", help="full-rate traffic without framing faults")
    args = parser.parse_args()
    maker = build_rate if args.rate else build
    maker(args.lanes, args.seed).write(args.stim, args.exp, "dv/ingest/gen_ingest.py")


if __name__ == "__main__":
    main()
