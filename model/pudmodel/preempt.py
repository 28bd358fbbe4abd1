"""URGENT jobs: service without preemption, TB stream IDs and the latency terms."""

import math

from . import governor, harq4, nrcore

SLOTS = 16
FREE = 0xF
COMP0_PREEMPTED = 27
COMP0_NO_PREEMPT = 28
PARK_SLOT_BYTES = 25600
PARK_BLOCKS = 16
URGENT_BEAT = 3

# An earlier job counts as certainly in flight at the end of an URGENT job's
# parameter calculation only when the LLR beats up to its own last beat
# outnumber this bound on the cycles from ENABLE to that end. It allows every
# descriptor up to the URGENT one 512 cycles (64 beats at 1 in 8 cycles) and
# 2,048 cycles of latency and calculation, about twice the slowest the
# testbench's memories give.
IN_FLIGHT_BASE = 2048
IN_FLIGHT_PER_JOB = 512

NO = 0
MAYBE = 1
CERTAIN = 2


def process_base(desc):
    return (desc.harq_base + desc.process * desc.proc_stride) % (1 << 40)


def has_blocks(job):
    setup = job.result.setup
    return not setup.errors and setup.ulsch is not None and not job.desc.part1


def last_beats(stream, count):
    """Beats of the stream up to and including each job's last beat."""
    ends = [0] * count
    job = -1
    for index, beat in enumerate(stream):
        if beat[0] & 2:
            job += 1
        if 0 <= job < count:
            ends[job] = index + 1
    for j in range(1, count):
        ends[j] = max(ends[j], ends[j - 1])
    return ends


def post_beat(session, beat, lanes):
    """LLR beats of a staged post at one build's lanes. A beat count given as
    @N is the first beat of job N in that build's stream."""
    if not isinstance(beat, str):
        return beat
    job = int(beat[1:], 0)
    starts = [index for index, b in enumerate(session.streams[lanes]) if b[0] & 2]
    if not 0 <= job < len(starts):
        raise ValueError(f"a post at the first beat of job {job}, but the stream has {len(starts)} jobs")
    return starts[job]


def _flight(session, u, j, ends):
    """How surely job j is in flight when job u ends its calculation."""
    s = session.settings
    if s.post_after_records and j < s.post_after_records <= u:
        return NO
    staged = bool(s.post_after_records and s.post_after_records <= u)
    staged = staged or any(job <= u for job, _ in s.post_at_beat or [])
    if any(job <= u and record == j for job, record in s.post_after_record or []):
        return NO
    staged = staged or any(job <= u for job, _ in s.post_after_record or [])
    if staged or u >= SLOTS:
        return MAYBE
    return CERTAIN if ends[j] >= IN_FLIGHT_BASE + IN_FLIGHT_PER_JOB * (u + 1) else MAYBE


def no_preempt(session, u, ends):
    """Whether URGENT job u meets a rule: 0, 1 or FREE where the run does not
    decide it. Only jobs with code blocks are ever in flight for the rules."""
    jobs = session.jobs
    park_blocks = session.settings.park_blocks
    base = process_base(jobs[u].desc)
    first = session.settings.post_after_records
    found = NO
    harq4_certain = 0
    harq4_maybe = 0
    ahead = range(max(0, u - SLOTS + 1), u)
    for j in ahead:
        flight = _flight(session, u, j, ends) if has_blocks(jobs[j]) else NO
        if flight == NO:
            continue
        if process_base(jobs[j].desc) == base:
            found = max(found, flight)
        if jobs[j].desc.harq4:
            c = jobs[j].result.setup.ulsch.c
            harq4_maybe += c
            harq4_certain += c if flight == CERTAIN else 0

        # The front end marks job j when it met a job in flight on its own
        # base at its own calculation, which may be a job already done by u
        for y in range(max(0, j - SLOTS + 1), j):
            if not has_blocks(jobs[y]) or process_base(jobs[y].desc) != process_base(jobs[j].desc):
                continue
            if first and y < first <= j:
                continue
            pair = flight
            if y not in ahead or _flight(session, u, y, ends) != CERTAIN:
                pair = min(pair, MAYBE)
            found = max(found, pair)
    if harq4_certain > park_blocks:
        found = CERTAIN
    elif harq4_maybe > park_blocks:
        found = max(found, MAYBE)
    return {NO: 0, MAYBE: FREE, CERTAIN: 1}[found]


def apply(session):
    """Whether each job is served as URGENT, its TID and NO_PREEMPT, each 0, 1
    or FREE. URGENT reads as 0 when its descriptor beat (beat 3) failed, as
    every header field does. A job without code blocks (UCI-only, a part-1
    pass or a rejected job) is always served as URGENT when it has the flag
    and never gets NO_PREEMPT."""
    ends = last_beats(session.streams[16], len(session.jobs))
    lost = {e.job for e in session.settings.axi_errors or [] if e.kind == "desc" and e.index == URGENT_BEAT}
    for index, job in enumerate(session.jobs):
        job.urgent_seen = job.desc.urgent and index not in lost
        job.served, job.tid, job.no_preempt = 0, 0, 0
        if not job.urgent_seen:
            continue
        if not has_blocks(job):
            job.served = 1
            continue
        rule = no_preempt(session, index, ends)
        job.served = {0: 1, 1: 0, FREE: FREE}[rule]
        job.no_preempt = rule
        job.tid = job.served


def set_record(session):
    for job in session.jobs:
        if job.urgent_seen and job.no_preempt == 1:
            job.result.record[0] |= 1 << COMP0_NO_PREEMPT


def any_urgent(session):
    return any(job.desc.urgent for job in session.jobs)


def park_base(session):
    """A park ring above every HARQ region of the run, on a 1 MiB boundary."""
    top = 0
    for job in session.jobs:
        setup = job.result.setup
        if setup.ulsch is None:
            continue
        stride = harq4.CB_STRIDE if job.desc.harq4 else nrcore.HARQ_CB_STRIDE
        top = max(top, process_base(job.desc) + setup.ulsch.c * stride)
    return (top >> 20) + 2 << 20


def timing(job):
    """T_in of the job's input at 16 and 8 lanes and T_blk at its iteration limit."""
    p = job.result.setup.ulsch
    if not has_blocks(job):
        return 0, 0, 0
    t_in = {}
    for lanes in (16, 8):
        t_in[lanes] = sum(max(math.ceil(e / lanes), p.nlines) for e in p.e)
    t_blk = max(governor.T_LOAD + job.desc.iter_limit * governor.iteration_timing(p.bg, rows)[0]
                for rows in p.rows)
    return t_in[16], t_in[8], t_blk
