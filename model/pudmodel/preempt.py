"""URGENT jobs: service without preemption, TB stream IDs and the latency terms."""

import math

from . import governor, harq4, nrcore

SLOTS = 16
FREE = 0xF
COMP0_PREEMPTED = 27
COMP0_NO_PREEMPT = 28
PARK_SLOT_BYTES = 25600
PARK_BLOCKS = 16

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


def _flight(session, u, j, ends):
    """How surely job j is in flight when job u ends its calculation."""
    s = session.settings
    if s.post_after_records and j < s.post_after_records <= u:
        return NO
    staged = bool(s.post_after_records and s.post_after_records <= u)
    staged = staged or bool(s.post_at_beat and s.post_at_beat[0] <= u)
    if staged or u >= SLOTS:
        return MAYBE
    return CERTAIN if ends[j] >= IN_FLIGHT_BASE + IN_FLIGHT_PER_JOB * (u + 1) else MAYBE


def _weight(job):
    """A job without code blocks may or may not take part in the comparison."""
    return CERTAIN if has_blocks(job) else MAYBE


def no_preempt(session, u, ends):
    """NO_PREEMPT of URGENT job u: 0, 1 or FREE where the run does not decide it."""
    jobs = session.jobs
    if not has_blocks(jobs[u]):
        return FREE
    park_blocks = session.settings.park_blocks
    base = process_base(jobs[u].desc)
    found = NO
    ahead = range(max(0, u - SLOTS + 1), u)
    for j in ahead:
        flight = _flight(session, u, j, ends)
        if flight == NO:
            continue
        weight = min(flight, _weight(jobs[j]))
        if process_base(jobs[j].desc) == base:
            found = max(found, weight)
        if park_blocks == 0 and jobs[j].desc.harq4:
            found = max(found, weight)

        # The front end marks job j when it met a job in flight on its own
        # base at its own calculation, which may be a job already done by u
        first = session.settings.post_after_records
        for y in range(max(0, j - SLOTS + 1), j):
            if process_base(jobs[y].desc) != process_base(jobs[j].desc) or (first and y < first <= j):
                continue
            pair = min(weight, _weight(jobs[y]))
            if y not in ahead or _flight(session, u, y, ends) != CERTAIN:
                pair = min(pair, MAYBE)
            found = max(found, pair)
    return {NO: 0, MAYBE: FREE, CERTAIN: 1}[found]


def apply(session):
    """Expected TID and NO_PREEMPT of every job, and NO_PREEMPT in the records."""
    ends = last_beats(session.streams[16], len(session.jobs))
    for index, job in enumerate(session.jobs):
        if not job.desc.urgent:
            job.tid, job.no_preempt = 0, 0
            continue
        job.no_preempt = no_preempt(session, index, ends)
        job.tid = {0: 1, 1: 0, FREE: FREE}[job.no_preempt]


def set_record(session):
    for job in session.jobs:
        if job.desc.urgent and job.no_preempt == 1:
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
