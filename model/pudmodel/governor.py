"""Slot-deadline governor: caps, the backstop, stop reasons and per-block status."""

from dataclasses import dataclass, field

import numpy as np

from . import nrcore

T_LOAD = 160
T_TAIL = 200
# T_TAIL of each build, by its engine count. Two blocks that decide together
# on the large build both have to leave on the TB stream before the status beat.
T_TAILS = {1: 200, 2: 320}


def t_tail(engines):
    return T_TAILS[engines]
ENGINES = {"large": 2, "small": 1}
LLR_LANES = {"large": 16, "small": 8}

STOP_LIMIT = 0
STOP_SYNDROME = 1
STOP_CRC = 2
STOP_DEADLINE = 3
EARLY_REASONS = (STOP_SYNDROME, STOP_CRC)

# Engine schedule terms of the iteration timing table
COLUMNS = {1: 68, 2: 52}
KB = {1: 22, 2: 10}

FAR = 1 << 30
MASK32 = 0xFFFFFFFF


def _decoder():
    try:
        from model import ldpc_decoder
    except ImportError:
        import ldpc_decoder
    return ldpc_decoder


def _schedule():
    try:
        from model import ldpc_schedule
    except ImportError:
        import ldpc_schedule
    return ldpc_schedule


_timing = {}


def iteration_timing(bg, rows):
    """(T_ITER, T_DEC) of a job from the engine's layer schedule."""
    key = (bg, rows)
    if key not in _timing:
        schedule = _schedule()
        _, writes, length = schedule.timeline(schedule.schedule(bg), rows, iterations=2)
        last_write = max(cycle for (cycle, iteration, *_) in writes if iteration == 0)
        _timing[key] = (length, COLUMNS[bg] + 7 + last_write + KB[bg] + 8)
    return _timing[key]


def signed32(value):
    value &= MASK32
    return value - (1 << 32) if value >> 31 else value


def after(x, y):
    """x is after y by the signed 32-bit difference."""
    return signed32(x - y) > 0


def blocks_left(c, r, engines):
    return (c - r + engines - 1) // engines


def grant_cap(deadline, t, n, t_iter, min_iter, iter_limit, tail=T_TAIL):
    numerator = signed32(deadline - t - tail - n * T_LOAD)
    if numerator < 0:
        return min_iter
    return min(max(numerator // (n * t_iter), min_iter), iter_limit)


def backstop_threshold(deadline, n, min_iter, t_iter, tail=T_TAIL):
    return (deadline - tail - (n - 1) * (T_LOAD + min_iter * t_iter)) & MASK32


def decision_cycles(t_dec, t_iter, count):
    """Cycles from `t` to the decision that ends iteration `count` (from 1)."""
    return t_dec + (count - 1) * t_iter


@dataclass
class Governed:
    """What the governor gives one block: its cap and, per decision, whether
    the backstop holds."""
    cap: int
    min_iter: int = 1
    threshold: int = 0
    governed: bool = False

    def backstop(self, count, time):
        return self.governed and count >= self.min_iter and signed32(time - self.threshold) >= 0


def plain(iter_limit):
    return Governed(cap=iter_limit)


def for_block(desc, c, r, t, t_iter, engines):
    if not desc.gov:
        return plain(desc.iter_limit)
    n = blocks_left(c, r, engines)
    return Governed(
        cap=grant_cap(desc.deadline, t, n, t_iter, desc.min_iter, desc.iter_limit, t_tail(engines)),
        min_iter=desc.min_iter,
        threshold=backstop_threshold(desc.deadline, n, desc.min_iter, t_iter, t_tail(engines)),
        governed=True,
    )


def trace_block(values, p, r, iter_limit, offset):
    """Every iteration's decision of one block up to `iter_limit`."""
    trace = []
    _decoder().decode_fixed(
        np.asarray(values, dtype=np.int8), p.bg, p.zc, p.kp, p.f, p.ncb, p.rows[r],
        iter_limit, offset, False, False, p.crc_sel, c=p.c, trace=trace,
    )
    return [(d.bits[0].astype(np.uint8), bool(d.clean[0]), bool(d.crc_ok[0])) for d in trace]


def stop_decision(trace, es_syn, es_crc, rule, time_at=None):
    """(iterations, stop reason) by the decision order of the specification:
    syndrome, CRC, the cap, the backstop. `time_at(count)` gives TIME at the
    decision of iteration `count`, needed only for a governed block."""
    for count in range(1, rule.cap + 1):
        _, clean, crc_ok = trace[count - 1]
        if es_syn and clean:
            return count, STOP_SYNDROME
        if es_crc and crc_ok:
            return count, STOP_CRC
        if count == rule.cap:
            return count, STOP_LIMIT
        if rule.governed and count >= rule.min_iter and rule.backstop(count, time_at(count)):
            return count, STOP_DEADLINE
    raise ValueError("a cap of 0")


@dataclass
class BlockStatus:
    crc_ok: bool
    stop: int
    iterations: int
    cap: int
    duration: int
    t: int

    def word(self):
        return (
            int(self.crc_ok)
            | (self.stop & 3) << 1
            | (self.iterations & 0x3F) << 3
            | (self.cap & 0x3F) << 9
            | (self.duration & 0xFFFF) << 16
            | (self.t & MASK32) << 32
        )


def unpack_status(word):
    return BlockStatus(
        crc_ok=bool(word & 1), stop=word >> 1 & 3, iterations=word >> 3 & 0x3F,
        cap=word >> 9 & 0x3F, duration=word >> 16 & 0xFFFF, t=word >> 32 & MASK32,
    )


# Compare masks of a per-block status word: the whole word, or everything
# but `t` when the start time is not known ahead
WORD_ALL = (1 << 64) - 1
WORD_NO_T = MASK32


@dataclass
class BlockOutcome:
    bits: np.ndarray
    iterations: int
    stop: int
    cap: int
    crc_ok: bool = False
    t: int = 0
    duration: int = 0


def block_crc_ok(bits, p, tb_crc_ok):
    if p.c == 1:
        return tb_crc_ok
    return nrcore.crc_check(bits, "24B")


def governed_blocks(traces, desc, p, engines, starts):
    """Outcome of every block of a job whose block `r` starts at TIME
    `starts[r]` and sees TIME advance by one a cycle from there."""
    outcomes = []
    for r, trace in enumerate(traces):
        t_iter, t_dec = iteration_timing(p.bg, p.rows[r])
        t = starts[r]
        rule = for_block(desc, p.c, r, t, t_iter, engines)
        count, stop = stop_decision(trace, desc.es_syn, desc.es_crc, rule,
                                    lambda k: (t + decision_cycles(t_dec, t_iter, k)) & MASK32)
        outcomes.append(BlockOutcome(trace[count - 1][0], count, stop, rule.cap, t=t & MASK32,
                                     duration=decision_cycles(t_dec, t_iter, count)))
    return outcomes


def predicted_blocks(traces, desc, p, mode):
    """Outcomes that do not depend on when blocks start: an ungoverned job,
    a deadline far ahead (every cap ITER_LIMIT, no backstop) or one already
    past (every cap MIN_ITER, which the backstop cannot undercut)."""
    cap = desc.iter_limit
    if desc.gov and mode == "past":
        cap = desc.min_iter
    rule = plain(cap)
    outcomes = []
    for r, trace in enumerate(traces):
        t_iter, t_dec = iteration_timing(p.bg, p.rows[r])
        count, stop = stop_decision(trace, desc.es_syn, desc.es_crc, rule)
        outcomes.append(BlockOutcome(trace[count - 1][0], count, stop, cap,
                                     duration=decision_cycles(t_dec, t_iter, count)))
    return outcomes


@dataclass
class JobSummary:
    capped: int = 0
    min_cap: int = 0
    dl_stops: int = 0
    late: bool = False
    words: list = field(default_factory=list)


def summarize(desc, outcomes, late=False):
    s = JobSummary(late=bool(desc.gov and late))
    if desc.gov:
        s.capped = sum(1 for o in outcomes if o.cap < desc.iter_limit)
        s.min_cap = min((o.cap for o in outcomes), default=0)
    s.dl_stops = sum(1 for o in outcomes if o.stop == STOP_DEADLINE)
    s.words = [BlockStatus(o.crc_ok, o.stop, o.iterations, o.cap, o.duration, o.t).word() for o in outcomes]
    return s


def record_word3(base, summary):
    """Completion record word 3 with the governor's fields added to the ring index."""
    return (
        (base & 0xFFFF)
        | min(summary.capped, 255) << 16
        | (summary.min_cap & 0x3F) << 24
        | int(summary.late) << 30
    )


def train_deadlines(jobs, engines, lanes, load, time_base=0, lead=400):
    """Absolute deadlines of a train whose decoding, at the iterations that
    the jobs would run without the governor, needs `load` times the time
    before them. `jobs` holds (C, engine cycles of each block, LLR beats)."""
    busy = [0] * engines
    for c, cycles, _ in jobs:
        for r in range(c):
            e = busy.index(min(busy))
            busy[e] += cycles[r]
    need = max(busy)
    period = need / (load * len(jobs))
    start = lead + jobs[0][2]
    return [(time_base + int(start + (j + 1) * period)) & MASK32 for j in range(len(jobs))], period


# Jobs of a run

DEADLINE_MODES = ("far", "past", "mid", "train", "half")

# Deadlines half the TIME range behind a block's start (--deadline half).
# With m = DEADLINE - t - 2^31 below T_TAIL + T_LOAD the cap's 32-bit
# numerator wraps to a large positive value, and for m above T_TAIL the
# backstop compare wraps too: TIME is not before the threshold at a decision
# d cycles after t while d < m - T_TAIL. The testbench adds its TIME at
# posting to DEADLINE (deadline_at_post in job.txt, one job in the ring at a
# time), so m - T_TAIL runs from HALF_FIRST in steps of HALF_STEP, less the
# delay from posting to the load.
HALF = 1 << 31
HALF_FIRST = 320
HALF_STEP = 16


@dataclass
class JobGovernor:
    """The governor's view of one job with GOV or CBS: whether its outputs
    are known ahead, and what the vectors hold for it."""
    mode: str
    predicted: bool
    outcomes: list = field(default_factory=list)
    summary: JobSummary = None
    frame: int = 0


def job_frame(index, time_base, time_write):
    """TIME offset of the frame a job's deadline is written in."""
    if time_write is not None and index > time_write[0]:
        return time_write[1]
    return time_base


def _block_cycles(p, r, iterations):
    t_iter, t_dec = iteration_timing(p.bg, p.rows[r])
    return T_LOAD + decision_cycles(t_dec, t_iter, iterations)


def apply(session, modes, build="large", time_base=0, time_write=None, load=1.5, gap_percent=20,
          rel=None):
    """Deadlines, decoding and expected outputs of the jobs with GOV or CBS.
    `modes[j]` is the deadline mode of job j. Jobs with neither flag keep
    what the release decoder gave them."""
    from . import receiver, vectors

    engines = ENGINES[build]
    lanes = LLR_LANES[build]
    traces = {}
    for index, job in enumerate(session.jobs):
        d = job.desc
        res = job.result
        if not (d.gov or d.cbs) or res.setup.errors or not res.setup.has_ulsch:
            continue
        p = res.setup.ulsch
        traces[index] = [trace_block(v, p, r, d.iter_limit, d.offset) for r, v in enumerate(res.engine_inputs)]

    # Deadlines that depend on the run: each job's LLR beats at this build's
    # width, with the testbench's mean gap, and the block cycles at the
    # iterations the job would run without the governor
    arrival = 0.0
    ready = 0.0
    origin = 0.0
    train = []
    estimates = []
    for index, job in enumerate(session.jobs):
        beats = len(vectors.llr_beats(job.desc, job.llrs, lanes))
        if time_write is not None and index == time_write[0] + 1:
            # The LLR source waits for the record of the job before the write
            arrival = max(arrival, ready + t_tail(engines))
            origin = arrival
        arrival += beats * 100.0 / (100 - gap_percent)
        res = job.result
        cycles = []
        c = 0
        if index in traces:
            p = res.setup.ulsch
            c = p.c
            free = predicted_blocks(traces[index], job.desc, p, "far")
            cycles = [_block_cycles(p, r, o.iterations) for r, o in enumerate(free)]
        elif res.setup.ulsch is not None and not res.setup.errors and res.decoded:
            p = res.setup.ulsch
            c = p.c
            cycles = [_block_cycles(p, r, b.iterations) for r, b in enumerate(res.decoded)]
        start = max(ready, arrival + 300)
        if c:
            ready = start + blocks_left(c, 0, engines) * sum(cycles) / c
        estimates.append((start - origin, c, cycles))
        train.append((c, cycles, beats))

    train_times = None
    chosen = [j for j, m in enumerate(modes) if m == "train"]
    if chosen:
        def engine_cycles(j, iterations):
            p = session.jobs[j].result.setup.ulsch
            if p is None or session.jobs[j].result.setup.errors:
                return 0, []
            return p.c, [_block_cycles(p, r, iterations(session.jobs[j].desc)) for r in range(p.c)]

        at_limit = [engine_cycles(j, lambda d: d.iter_limit) + (train[j][2],) for j in chosen]
        at_floor = [engine_cycles(j, lambda d: max(d.min_iter, 1)) + (train[j][2],) for j in chosen]
        lead = 400 + train[chosen[0]][2] * gap_percent / (100 - gap_percent)
        times, period = train_deadlines(at_limit, engines, lanes, load, lead=lead)
        _, floor_period = train_deadlines(at_floor, engines, lanes, 1.0)
        floor_load = floor_period / period
        ingest = max(t[2] for t in at_limit) * 100.0 / (100 - gap_percent) / period
        session.notes.append(
            f"train of {len(chosen)} jobs for the {build} build: a deadline every {period:.0f} cycles, decoding "
            f"needs {load:.2f} times that at ITER_LIMIT and {floor_load:.2f} at MIN_ITER, and the longest "
            f"job's LLR beats {ingest:.2f}")
        if floor_load >= 0.7 or ingest >= 0.8:
            raise ValueError(f"the train needs {floor_load:.2f} of its time at MIN_ITER and {ingest:.2f} for "
                             "its LLR beats, so the governor could not keep up")
        train_times = iter(times)

    half_jobs = 0
    for index, job in enumerate(session.jobs):
        d = job.desc
        res = job.result
        mode = modes[index]
        frame = job_frame(index, time_base, time_write)
        start, c, cycles = estimates[index]
        if d.gov and mode in ("mid", "train", "half") and not d.cbs:
            raise ValueError(f"job {index}: a deadline that the vectors cannot foresee needs CBS, "
                             "so that the post-check can replay the blocks")
        if d.gov or d.cbs:
            if mode == "far":
                d.deadline = (frame + FAR) & MASK32
            elif mode == "past":
                d.deadline = (frame - FAR) & MASK32
            elif mode == "train":
                d.deadline = (frame + next(train_times)) & MASK32
            elif mode == "mid":
                # Caps near the middle of MIN_ITER to ITER_LIMIT, if the
                # blocks start soon after their LLRs arrive
                n = blocks_left(c, 0, engines) if c else 1
                t_iter = iteration_timing(res.setup.ulsch.bg, res.setup.ulsch.rows[0])[0] if c else 100
                middle = (d.min_iter + d.iter_limit + 1) // 2
                offset = rel if rel is not None else t_tail(engines) + n * (T_LOAD + middle * t_iter)
                d.deadline = (frame + int(start) + offset) & MASK32
            elif mode == "half":
                d.deadline = (HALF + t_tail(engines) + HALF_FIRST + HALF_STEP * half_jobs) & MASK32
                half_jobs += 1
            else:
                raise ValueError(f"unknown deadline mode {mode}")
        if not (d.gov or d.cbs) or res.setup.errors:
            continue
        predicted = not d.gov or mode in ("far", "past")
        gov = JobGovernor(mode=mode if d.gov else "off", predicted=predicted, frame=frame)
        res.gov = gov
        if index not in traces:
            gov.summary = summarize(d, [])
            res.record[3] = record_word3(res.record[3], gov.summary)
            continue
        p = res.setup.ulsch
        gov.outcomes = predicted_blocks(traces[index], d, p, mode if predicted else "far")
        res.decoded = [receiver.BlockResult(o.bits, o.iterations, o.stop) for o in gov.outcomes]
        res.tb_bits, tb_crc_ok, res.status = receiver.desegment(res.decoded, p)
        for o in gov.outcomes:
            o.crc_ok = block_crc_ok(o.bits, p, tb_crc_ok)
        res.record = receiver.completion_record(d, res.flags, True, res.status) [:3] + [res.record[3]]
        gov.summary = summarize(d, gov.outcomes, late=d.gov and mode == "past")
        res.record[3] = record_word3(res.record[3], gov.summary)
    return traces


# Vector files of the governor

STATUS_KNOWN = 0xFF << 16 | 1 << 1
RECORD_KNOWN = (0xFFFFFFFF & ~(1 << 24), 0xFF, 0, 0xFFFF)
FILES = ("tb_mask.txt", "comp_mask.txt", "stats_free.txt", "governor.json", "governor.npz")
FREE_COUNTERS = ("crc_fail", "iters", "early_stop", "late", "capped", "dl_stop")


def tb_masks(job):
    """Compare mask of every TB beat of a job, in the order of tb.txt."""
    gov = getattr(job.result, "gov", None)
    beats = -(-job.desc.a // 64)
    cbs = job.result.setup.ulsch.c if job.desc.cbs else 0
    if gov is None:
        return [WORD_ALL] * (beats + 1)
    if gov.predicted:
        return [WORD_ALL] * beats + [WORD_NO_T] * cbs + [WORD_ALL]
    return [0] * beats + [0] * cbs + [STATUS_KNOWN]


def record_mask(job):
    gov = getattr(job.result, "gov", None)
    if gov is None or gov.predicted:
        return (MASK32,) * 4
    return RECORD_KNOWN


def write_files(folder, session, build, time_base, time_write, traces):
    """tb_mask.txt, comp_mask.txt and stats_free.txt for the testbench, and
    governor.json with governor.npz for the post-check."""
    import json
    import os

    with open(os.path.join(folder, "tb_mask.txt"), "w") as out:
        for job in session.jobs:
            if job.result.tb_bits is not None:
                for mask in tb_masks(job):
                    out.write(f"{mask:016x}\n")
    with open(os.path.join(folder, "comp_mask.txt"), "w") as out:
        for job in session.jobs:
            out.write(" ".join(f"{m:08x}" for m in record_mask(job)) + "\n")
    replay = any(getattr(job.result, "gov", None) is not None and not job.result.gov.predicted
                 for job in session.jobs)
    with open(os.path.join(folder, "stats_free.txt"), "w") as out:
        if replay:
            out.write("\n".join(FREE_COUNTERS) + "\n")

    arrays = {}
    jobs = []
    for index, job in enumerate(session.jobs):
        d = job.desc
        res = job.result
        gov = getattr(res, "gov", None)
        entry = {"tag": d.tag, "gov": bool(d.gov), "cbs": bool(d.cbs), "deadline": d.deadline,
                 "min_iter": d.min_iter, "iter_limit": d.iter_limit, "offset": d.offset,
                 "es_syn": bool(d.es_syn), "es_crc": bool(d.es_crc), "a": d.a,
                 "tb": res.tb_bits is not None, "record": list(res.record),
                 "mode": gov.mode if gov else "off", "deadline_mode": job.deadline_mode, "predicted": gov.predicted if gov else True}
        p = res.setup.ulsch
        if p is not None and not res.setup.errors:
            entry.update(bg=p.bg, zc=p.zc, kp=p.kp, f=p.f, ncb=p.ncb, c=p.c, rows=list(p.rows),
                         crc_sel=p.crc_sel, tb_crc=nrcore.tb_crc_name(p.a))
            for r, values in enumerate(res.engine_inputs):
                arrays[f"job{index}_block{r}"] = np.asarray(values, dtype=np.int8)
        if res.tb_bits is not None:
            arrays[f"job{index}_tb"] = np.asarray(res.tb_bits, dtype=np.uint8)
            entry["status"] = res.status
        jobs.append(entry)
    stats = dict(session.statistics()) if session.decoded else {}
    with open(os.path.join(folder, "governor.json"), "w") as out:
        json.dump({"build": build, "engines": ENGINES[build], "time_base": time_base,
                   "time_write": list(time_write) if time_write else None, "jobs": jobs,
                   "stats": stats}, out, indent=1)
    np.savez_compressed(os.path.join(folder, "governor.npz"), **arrays)
