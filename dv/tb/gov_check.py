#!/usr/bin/env python3
"""Replay a top-level run's governed blocks with the model and check every
per-block status word, TB packet, record and governor counter."""

import argparse
import json
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.join(HERE, "..", "..")
sys.path.insert(0, os.path.join(ROOT, "model"))
sys.path.insert(0, ROOT)

from pudmodel import governor, receiver, vectors  # noqa: E402
from pudmodel.governor import MASK32, signed32  # noqa: E402
from pudmodel.preempt import COMP0_NO_PREEMPT, COMP0_PREEMPTED  # noqa: E402

STOP_NAMES = ("limit", "syndrome", "crc", "deadline")


class Failures:
    def __init__(self):
        self.count = 0

    def __call__(self, text):
        self.count += 1
        if self.count <= 40:
            print(f"FAIL {text}")


def read_log(path):
    """The lines after the last reset, and those from the reset before it,
    as lists of fields."""
    if not os.path.exists(path):
        raise SystemExit(f"gov_check: no log {path}, so nothing can be checked")
    lines = [line.split() for line in open(path) if line.strip()]
    resets = [i for i, f in enumerate(lines) if f[0] == "reset"]
    if not resets:
        raise SystemExit("gov_check: the log has no reset line")
    if not lines or lines[-1][0] != "end":
        raise SystemExit("gov_check: the log has no end line, so the run did not finish")
    before = lines[resets[-2]:resets[-1]] if len(resets) > 1 else []
    return lines[resets[-1]:], before


class Clock:
    """The testbench's TIME of every cycle, from the reset and each write."""

    def __init__(self, lines):
        self.anchors = [(int(f[1]), 0) for f in lines if f[0] == "reset"][:1]
        self.anchors += [(int(f[1]), int(f[2], 16)) for f in lines if f[0] == "time"]
        self.anchors.sort()

    def time(self, cycle):
        base, value = self.anchors[0]
        for c, v in self.anchors:
            if c <= cycle:
                base, value = c, v
        return (value + cycle - base) & MASK32

    def cycles_of(self, t, low, high):
        """Cycles in [low, high] in which TIME equals t."""
        found = []
        for i, (c, v) in enumerate(self.anchors):
            end = self.anchors[i + 1][0] - 1 if i + 1 < len(self.anchors) else high
            cycle = c + ((t - v) & MASK32)
            if max(c, low) <= cycle <= min(end, high):
                found.append(cycle)
        return found


def in_ring_order(records, jobs):
    """Records of a run with URGENT jobs, which come in completion order, put
    back in ring order by their TAG, each to the oldest job of that TAG not
    yet matched. When a job finds no record they stay as they came, and the
    count check fails the run."""
    placed = [None] * len(jobs)
    extra = []
    for record in records:
        match = next((i for i, job in enumerate(jobs) if placed[i] is None and job["tag"] == record[0] & 0xFFFF),
                     None)
        if match is None:
            extra.append(record)
        else:
            placed[match] = record
    if None in placed:
        return records
    return placed + extra


def packets_of(lines):
    """TB packets in the order they closed, each put together from the beats
    of its TAG, since the packets of URGENT jobs interleave with others, and
    the beats of packets that never closed."""
    out = []
    current = {}
    for f in lines:
        if f[0] != "tb":
            continue
        beat = dict(cycle=int(f[1]), time=int(f[2], 16), user=int(f[3], 16), last=int(f[4], 2),
                    keep=int(f[5], 16), data=int(f[6], 16))
        packet = current.setdefault(beat["user"] & 0xFFFF, [])
        packet.append(beat)
        if beat["last"]:
            out.append(packet)
            del current[beat["user"] & 0xFFFF]
    return out, [beat for packet in current.values() for beat in packet]


def expected_stop(trace, job, rule, s, time_at):
    """(iterations, stop) by the decision rules, up to the reported count."""
    for count in range(1, s.iterations + 1):
        _, clean, crc_ok = trace[count - 1]
        reason = None
        if job["es_syn"] and clean:
            reason = governor.STOP_SYNDROME
        elif job["es_crc"] and crc_ok:
            reason = governor.STOP_CRC
        elif count == rule.cap:
            reason = governor.STOP_LIMIT
        elif rule.governed and count >= rule.min_iter and rule.backstop(count, time_at(count)):
            reason = governor.STOP_DEADLINE
        if reason is not None:
            return count, reason
    return None, None


def block_carrier(packet, job, r, data_beats):
    """Cycle of the TB beat that carries the first bit of block r, which
    cannot leave before the block is decided."""
    if not data_beats:
        return packet[0]["cycle"]
    first_bit = r * (job["kp"] - 24 if job["c"] > 1 else job["kp"])
    return packet[min(first_bit // 64, data_beats - 1)]["cycle"]


def replay_block(values, job, p, r, word, t_cycles, clock, engines, fail, where):
    """Check one block's status word against the model and return its
    outcome, and whether a backstop fed with `t` instead of TIME would have
    stopped it otherwise. `t_cycles` holds every cycle that can have been
    the load's first, or None when none was found."""
    s = governor.unpack_status(word)
    t_iter, t_dec = governor.iteration_timing(p.bg, p.rows[r])
    d = argparse.Namespace(gov=job["gov"], deadline=job["deadline"], min_iter=job["min_iter"],
                           iter_limit=job["iter_limit"])
    rule = governor.for_block(d, p.c, r, s.t, t_iter, engines)
    if s.cap != rule.cap:
        fail(f"{where}: CAP {s.cap}, the formula gives {rule.cap} from t {s.t:#010x}")
    if not 1 <= s.iterations <= min(s.cap, job["iter_limit"]):
        fail(f"{where}: ITERS {s.iterations} outside 1 to the cap {s.cap}")
        return None
    if s.duration != governor.decision_cycles(t_dec, t_iter, s.iterations) & 0xFFFF:
        fail(f"{where}: DURATION {s.duration}, expected T_DEC {t_dec} + {s.iterations - 1} x T_ITER {t_iter}")

    trace = governor.trace_block(values, p, r, s.iterations, job["offset"])

    def at_cycle(t_cycle):
        if t_cycle is None:
            return lambda count: (s.t + governor.decision_cycles(t_dec, t_iter, count)) & MASK32
        return lambda count: clock.time(t_cycle + governor.decision_cycles(t_dec, t_iter, count))

    # A TIME write backwards can give t to two cycles of the window. Each
    # must give the same stop, or the run cannot be judged.
    expected = {c: expected_stop(trace, job, rule, s, at_cycle(c)) for c in t_cycles or [None]}
    if len(set(expected.values())) > 1:
        fail(f"{where}: t {s.t:#010x} is TIME in cycles " + ", ".join(str(c) for c in expected)
             + ", which give different stops, so the block cannot be judged")
    expect_iters, expect_stop = next(iter(expected.values()))
    if expect_iters != s.iterations or expect_stop != s.stop:
        got = f"{s.iterations} iterations, stop {STOP_NAMES[s.stop]}"
        if expect_iters is None:
            fail(f"{where}: {got}, but no rule holds at that decision by the model")
        else:
            fail(f"{where}: {got}, the model stops after {expect_iters} on {STOP_NAMES[expect_stop]}")
    stamp_fed = expected_stop(trace, job, rule, s, lambda count: s.t)
    sensitive = stamp_fed != (expect_iters, expect_stop)
    bits = trace[s.iterations - 1][0]
    return governor.BlockOutcome(bits, s.iterations, s.stop, s.cap, t=s.t, duration=s.duration), s, sensitive


def most_decoding(intervals):
    """The most half-open [start, end) intervals that hold one cycle."""
    events = sorted([(a, 1) for a, _ in intervals] + [(b, -1) for _, b in intervals])
    most = held = 0
    for _, step in events:
        held += step
        most = max(most, held)
    return most


def settle_stamps(windows, engines, fail, limit=4096):
    """Narrow the cycles that each block's t can name by the engines' rule
    that a load starts only after the engine's previous decision, so that no
    more than ENGINES blocks lie between t and their decision at once.
    `windows` maps a block to (cycles, DURATION); returns the cycles left."""
    fixed = [(cycles[0], cycles[0] + duration) for cycles, duration in windows.values() if len(cycles) == 1]
    open_blocks = [(key, cycles, duration) for key, (cycles, duration) in windows.items() if len(cycles) > 1]
    left = {key: cycles for key, (cycles, _) in windows.items()}
    if not open_blocks:
        if most_decoding(fixed) > engines:
            fail(f"more than {engines} blocks lie between their t and their decision at once")
        return left
    combinations = 1
    for _, cycles, _ in open_blocks:
        combinations *= len(cycles)
    if combinations > limit:
        fail(f"{len(open_blocks)} blocks have t in more than one cycle, too many choices ({combinations}) to settle")
        return left
    kept = {key: set() for key, _, _ in open_blocks}
    choices = [[]]
    for key, cycles, duration in open_blocks:
        choices = [chosen + [(key, c, duration)] for chosen in choices for c in cycles]
    for chosen in choices:
        if most_decoding(fixed + [(c, c + duration) for _, c, duration in chosen]) <= engines:
            for key, c, _ in chosen:
                kept[key].add(c)
    if not any(kept.values()):
        fail("no choice of load cycles keeps the blocks within the engines' count")
        return left
    for key, cycles in kept.items():
        left[key] = sorted(cycles)
    return left


def engine_checker_count(path):
    """Blocks that every bound engine governor checker reports."""
    if not os.path.exists(path):
        raise SystemExit(f"gov_check: no simulator log {path}")
    counts = [int(line.split()[2]) for line in open(path) if line.startswith("engine governor: ")
              and line.rstrip().endswith("blocks checked")]
    if not counts:
        raise SystemExit(f"gov_check: {path} holds no closing count of the engine governor checker")
    return sum(counts)


ABORT_FLAG = 1 << 20


def check_quiesced(lines, jobs, arrays, engines, fail):
    """The run before the reset that follows a quiesce. A record without
    ABORT must be exactly the replay's. A record with ABORT must carry LATE
    by the TIME of its TB packet's closing beat, and its CAPPED and MIN_CAP
    are those of the replay when the packet ended with its status words, 0
    when no data beat was sent, and otherwise within their ranges, because
    a packet cut short carries no status word. Returns the records and
    blocks checked."""
    clock = Clock(lines)
    start = int(lines[0][1])
    records = [[int(x, 16) for x in f[1:5]] for f in lines if f[0] == "rec"]
    packets = {}
    for packet in packets_of(lines)[0]:
        packets[packet[-1]["user"] & 0xFFFF] = packet
    blocks = 0
    cases = dict(whole=0, cut=0, none=0)
    if not records:
        fail("the quiesced run left no record in the log")
    for index, record in enumerate(records):
        if index >= len(jobs):
            fail(f"quiesced run: record {index} beyond the {len(jobs)} jobs")
            break
        job = jobs[index]
        where = f"quiesced run, job {index} tag {job['tag']:#06x}"
        aborted = bool(record[0] & ABORT_FLAG)
        packet = packets.get(job["tag"])
        late = False
        expect3 = None
        if aborted:
            cut = packet is not None and packet[-1]["user"] >> 17 & 1
            cases["none" if packet is None else "cut" if cut else "whole"] += 1
        if packet is not None:
            closing = packet[-1]
            late = job["gov"] and signed32(closing["time"] - job["deadline"]) > 0
            data_beats = -(-job["a"] // 64)
            whole = not closing["user"] >> 17 & 1 and job["cbs"] and len(packet) == data_beats + job["c"] + 1
            if whole:
                p = argparse.Namespace(bg=job["bg"], zc=job["zc"], kp=job["kp"], f=job["f"], ncb=job["ncb"],
                                       c=job["c"], rows=job["rows"], crc_sel=job["crc_sel"], a=job["a"])
                outcomes = []
                for r in range(job["c"]):
                    word = packet[data_beats + r]["data"]
                    s = governor.unpack_status(word)
                    carrier = block_carrier(packet, job, r, data_beats)
                    cycles = [c for c in clock.cycles_of(s.t, start, carrier) if c + s.duration < carrier]
                    if not cycles:
                        fail(f"{where} block {r}: t {s.t:#010x} fits no cycle from the reset to the block's "
                             f"first TB beat")
                    got = replay_block(arrays[f"job{index}_block{r}"], job, p, r, word, cycles or None, clock,
                                       engines, fail, f"{where} block {r}")
                    if got is None:
                        break
                    outcomes.append(got[0])
                    blocks += 1
                else:
                    decoded = [receiver.BlockResult(o.bits, o.iterations, o.stop) for o in outcomes]
                    tb_bits, tb_crc_ok, status = receiver.desegment(decoded, p)
                    if closing["data"] != status:
                        fail(f"{where}: TB status {closing['data']:016x}, the replay gives {status:016x}")
                    expect = vectors.tb_beats(job["tag"], tb_bits, status)
                    if any(packet[k]["data"] != expect[k][3] for k in range(data_beats)):
                        fail(f"{where}: the TB data differ from the replay")
                    summary = governor.summarize(argparse.Namespace(gov=job["gov"], iter_limit=job["iter_limit"]),
                                                 outcomes, late)
                    expect3 = governor.record_word3(record[3], summary)
                    if not aborted:
                        expect = list(job["record"])
                        expect[0] = (expect[0] & ~(1 << 24)) | (status & 1) << 24
                        expect[1:3] = receiver.completion_record(
                            argparse.Namespace(tag=job["tag"], part1=False), 0, True, status)[1:3]
                        expect[3] = expect3
                        expect[3] = (expect[3] & ~0xFFFF) | (record[3] & 0xFFFF)
                        if record != expect:
                            fail(f"{where}: record {' '.join(f'{w:08x}' for w in record)}, the replay gives "
                                 f"{' '.join(f'{w:08x}' for w in expect)}")
                        continue
            elif not aborted:
                fail(f"{where}: a record without ABORT whose TB packet was cut or carries no status words")
        elif not aborted and job["tb"]:
            fail(f"{where}: a record without ABORT but no TB packet")
        capped, min_cap = record[3] >> 16 & 0xFF, record[3] >> 24 & 0x3F
        if bool(record[3] >> 30 & 1) != late:
            fail(f"{where}: LATE {record[3] >> 30 & 1}, but the closing beat of its TB packet says {int(late)}")
        if expect3 is not None:
            if record[3] != expect3:
                fail(f"{where}: word 3 {record[3]:08x}, the replay gives {expect3:08x}")
        elif not job["gov"] or packet is None or len(packet) == 1:
            if capped or min_cap:
                fail(f"{where}: CAPPED {capped} and MIN_CAP {min_cap} without governed blocks on the TB stream")
        elif min_cap == 0 and capped or min_cap and not job["min_iter"] <= min_cap <= job["iter_limit"] \
                or capped > job.get("c", 0):
            fail(f"{where}: CAPPED {capped} and MIN_CAP {min_cap} out of range")
    aborted = sum(1 for r in records if r[0] & ABORT_FLAG)
    print(f"quiesced run: {len(records)} records, {aborted} with ABORT ({cases['whole']} after a whole TB packet, "
          f"{cases['cut']} after a cut one, {cases['none']} without one), {blocks} blocks replayed")
    return len(records), blocks


def record_timing(lines, jobs, with_tb, status_cycles, popped, records, clock, fail, expect_after):
    if len(with_tb) != 1 or len(jobs) != 1:
        fail("--record-timing needs a run of one job with a TB")
        return
    index = with_tb[0]
    if index not in status_cycles or not popped:
        fail("--record-timing: no status beat or no popped record in the log")
        return
    deadline = jobs[index]["deadline"]
    status = status_cycles[index]
    responses = [int(f[1]) for f in lines if f[0] == "hb"]
    rises = [int(f[1]) for f in lines if f[0] == "irq"]
    if not responses:
        fail("--record-timing: the job has no HARQ write response")
        return
    upper = min([popped[0]] + rises[:1])
    lower = max(status, responses[-1])
    print(f"record of job {index}: status beat at cycle {status} (TIME {clock.time(status):#010x}), last HARQ "
          f"write response at {responses[-1]} (TIME {clock.time(responses[-1]):#010x}), entered the FIFO "
          f"between cycles {lower} and {upper} (TIME {clock.time(lower):#010x} to {clock.time(upper):#010x}), "
          f"DEADLINE {deadline:#010x}: the record completes "
          f"{signed32(clock.time(lower) - deadline)} to {signed32(clock.time(upper) - deadline)} cycles after it")
    if upper < lower:
        fail(f"the record was visible at cycle {upper}, before its status beat and its last HARQ write "
             f"response (cycle {lower})")
    if expect_after:
        if signed32(clock.time(status) - deadline) > 0:
            fail("the status beat left after DEADLINE, so the record's margin shows nothing")
        if signed32(clock.time(lower) - deadline) <= 0:
            fail(f"the record may have entered the FIFO by DEADLINE (cycle {lower} is not after it)")
        if records and records[0][3] >> 30 & 1:
            fail("the record carries LATE, though the status beat left by DEADLINE")


def main(argv=None):
    ap = argparse.ArgumentParser(description=__doc__)
    ap.add_argument("--vec", required=True, help="vector folder that model/pusch.py wrote")
    ap.add_argument("--log", required=True, help="the testbench's +gov_log file")
    ap.add_argument("--no-stats", action="store_true", help="the run ends with counters that include aborted jobs")
    ap.add_argument("--expect-on-time", action="store_true",
                    help="every TB status beat must be transferred by its job's DEADLINE")
    ap.add_argument("--expect-missed", action="store_true",
                    help="at least one TB status beat must be transferred after its job's DEADLINE")
    ap.add_argument("--expect-middle", type=int, default=0, metavar="N",
                    help="at least N governed blocks get a cap strictly between MIN_ITER and ITER_LIMIT")
    ap.add_argument("--expect-deadline-stops", type=int, default=0, metavar="N",
                    help="at least N blocks stop on the backstop")
    ap.add_argument("--expect-stops", default="", metavar="LIST",
                    help="comma-separated stop reasons (limit, syndrome, crc, deadline) that at least one "
                    "block must report")
    ap.add_argument("--max-slack", type=int, default=None, metavar="CYCLES",
                    help="the smallest slack of a governed job must be below this")
    ap.add_argument("--expect-free-engine", type=int, default=None, metavar="JOB",
                    help="the first block of JOB must start before the previous job's last block decides, "
                    "because another engine is free by then")
    ap.add_argument("--expect-repeated-stamps", type=int, default=0, metavar="N",
                    help="at least N blocks have t in two cycles of their window, after a TIME write backwards")
    ap.add_argument("--expect-stamp-sensitive", type=int, default=0, metavar="N",
                    help="at least N governed blocks would stop otherwise with a backstop fed with t instead "
                    "of TIME")
    ap.add_argument("--record-timing", action="store_true",
                    help="bound the cycle in which the record of a one-job run entered the FIFO by its TB status "
                    "beat, its HARQ write responses and irq, and print it against DEADLINE")
    ap.add_argument("--expect-record-after-deadline", action="store_true",
                    help="with --record-timing: the record must enter the FIFO after DEADLINE while the status "
                    "beat leaves by it")
    ap.add_argument("--sim-log", help="the simulator's log, whose engine governor checker counts must be above 0 "
                    "when governed blocks ran")
    ap.add_argument("--quiesced", action="store_true",
                    help="also check the records and TB packets of the run that a quiesce ended before the last "
                    "reset")
    ap.add_argument("--report", help="append the summary line to this file")
    args = ap.parse_args(argv)

    meta = json.load(open(os.path.join(args.vec, "governor.json")))
    arrays = np.load(os.path.join(args.vec, "governor.npz"))
    lines, before = read_log(args.log)
    clock = Clock(lines)
    engines = meta["engines"]
    fail = Failures()

    llr_first = {int(f[1]): int(f[2]) for f in lines if f[0] == "llr"}
    records = [[int(x, 16) for x in f[1:5]] for f in lines if f[0] == "rec"]
    popped = [int(f[5]) for f in lines if f[0] == "rec" and len(f) > 5]
    posted = {int(f[1]): int(f[3], 16) for f in lines if f[0] == "post"}
    urgent_run = os.path.exists(os.path.join(args.vec, "preempt.txt"))
    if urgent_run:
        records = in_ring_order(records, meta["jobs"])
    counters = {f[1]: int(f[2]) for f in lines if f[0] == "stat"}
    tb_packets, open_packet = packets_of(lines)
    if open_packet:
        fail(f"a TB packet of {len(open_packet)} beats never closed")

    jobs = meta["jobs"]
    for index, deadline in posted.items():
        if index < len(jobs):
            jobs[index]["deadline"] = deadline
    with_tb = [i for i, j in enumerate(jobs) if j["tb"]]
    if len(tb_packets) != len(with_tb):
        fail(f"{len(tb_packets)} TB packets, the model has {len(with_tb)}")
    tb_of_tag = {packet[-1]["user"] & 0xFFFF: packet for packet in tb_packets}
    for index in with_tb:
        if jobs[index]["tag"] not in tb_of_tag:
            fail(f"job {index} tag {jobs[index]['tag']:#06x}: no TB packet")
    if len(records) != len(jobs):
        fail(f"{len(records)} records, the model has {len(jobs)}")

    # Cycles whose TIME is each block's t, from the job's first LLR beat to
    # the beat with the block's first bit and decided before that beat
    windows = {}
    repeated = 0
    for index, job in enumerate(jobs):
        if not (job["tb"] and job["cbs"]) or index not in llr_first or job["tag"] not in tb_of_tag:
            continue
        packet = tb_of_tag[job["tag"]]
        data_beats = -(-job["a"] // 64)
        if len(packet) != data_beats + job["c"] + 1:
            continue
        for r in range(job["c"]):
            s = governor.unpack_status(packet[data_beats + r]["data"])
            carrier = block_carrier(packet, job, r, data_beats)
            cycles = clock.cycles_of(s.t, llr_first[index], carrier)
            repeated += len(cycles) > 1
            fitting = [c for c in cycles if c + s.duration < carrier]
            if fitting:
                windows[(index, r)] = (fitting, s.duration)
    settled = settle_stamps(windows, engines, fail)

    block_cycles = {}
    status_cycles = {}
    open_stamps = 0
    governed_words = 0
    governed_by_record = 0
    governed_records = 0
    stamp_sensitive = 0
    totals = dict(crc_fail=0, iters=0, early_stop=0, late=0, capped=0, dl_stop=0, blocks=0)
    slacks = []
    missed = 0
    middle = 0
    deadline_stops = 0
    caps_seen = 0
    reasons = [0] * 4
    for index, job in enumerate(jobs):
        expect_record = list(job["record"])
        tag = job["tag"]
        where = f"job {index} tag {tag:#06x}"
        if job["tb"] and tag in tb_of_tag:
            packet = tb_of_tag[tag]
            p = argparse.Namespace(bg=job["bg"], zc=job["zc"], kp=job["kp"], f=job["f"], ncb=job["ncb"],
                                   c=job["c"], rows=job["rows"], crc_sel=job["crc_sel"], a=job["a"])
            data_beats = -(-job["a"] // 64)
            words = job["c"] if job["cbs"] else 0
            if len(packet) != data_beats + words + 1:
                fail(f"{where}: TB packet of {len(packet)} beats, expected {data_beats + words + 1}")
                continue
            for beat in packet:
                if beat["user"] & 0xFFFF != tag:
                    fail(f"{where}: TB beat with tag {beat['user'] & 0xFFFF:#06x}")
            status_beat = packet[-1]
            first_tb = packet[0]["cycle"]
            if index not in llr_first:
                fail(f"{where}: no first LLR beat in the log")
                continue
            first_llr = llr_first[index]

            # Blocks, replayed at the iterations they report
            outcomes = []
            statuses = []
            if job["cbs"]:
                for r in range(job["c"]):
                    word = packet[data_beats + r]["data"]
                    bw = f"{where} block {r}"
                    s = governor.unpack_status(word)
                    carrier = block_carrier(packet, job, r, data_beats)
                    cycles = clock.cycles_of(s.t, first_llr, carrier)
                    fitting = settled.get((index, r), [])
                    if not cycles:
                        fail(f"{bw}: t {s.t:#010x} is not the testbench's TIME of any cycle from the first "
                             f"LLR beat (cycle {first_llr}, TIME {clock.time(first_llr):#010x}) to the TB "
                             f"beat with the block's first bit (cycle {carrier}, TIME {clock.time(carrier):#010x})")
                    elif not fitting:
                        fail(f"{bw}: decided at cycle {cycles[-1] + s.duration} by t and DURATION, but its "
                             f"first bit left at cycle {carrier}")
                    got = replay_block(arrays[f"job{index}_block{r}"], job, p, r, word,
                                       fitting or None, clock, engines, fail, bw)
                    if got is None:
                        outcomes = None
                        break
                    outcome, s, sensitive = got
                    if fitting:
                        block_cycles[(index, r)] = (fitting[0], fitting[0] + s.duration)
                    open_stamps += len(fitting) > 1
                    if job["gov"]:
                        governed_words += 1
                        stamp_sensitive += sensitive
                    if job["gov"] and job["min_iter"] < s.cap < job["iter_limit"]:
                        middle += 1
                    outcomes.append(outcome)
                    statuses.append(s)
                    reasons[s.stop] += 1
                    caps_seen += 1
            else:
                if not job["predicted"]:
                    fail(f"{where}: a governed job without CBS cannot be replayed")
                    continue
            if outcomes is None:
                continue

            if outcomes:
                decoded = [receiver.BlockResult(o.bits, o.iterations, o.stop) for o in outcomes]
                tb_bits, tb_crc_ok, status = receiver.desegment(decoded, p)
                for r, (o, s) in enumerate(zip(outcomes, statuses)):
                    o.crc_ok = governor.block_crc_ok(o.bits, p, tb_crc_ok)
                    if s.crc_ok != o.crc_ok:
                        fail(f"{where} block {r}: CRC_OK {int(s.crc_ok)}, the model gives {int(o.crc_ok)}")
                expect = vectors.tb_beats(tag, tb_bits, status)
                for k in range(data_beats):
                    if packet[k]["data"] != expect[k][3] or packet[k]["keep"] != expect[k][2]:
                        fail(f"{where}: TB beat {k} is {packet[k]['data']:016x}, the replay gives {expect[k][3]:016x}")
                        break
                if status_beat["data"] != status:
                    fail(f"{where}: TB status {status_beat['data']:016x}, the replay gives {status:016x}")
                deadline_stops += sum(1 for o in outcomes if o.stop == governor.STOP_DEADLINE)
            else:
                status = job["status"]
                outcomes = None
                if job["gov"]:
                    governed_by_record += job["c"]
            status_cycles[index] = status_beat["cycle"]

            # Deadline and LATE at the transfer of the status beat
            slack = signed32(job["deadline"] - status_beat["time"])
            late = job["gov"] and slack < 0
            if job["gov"] or job["deadline_mode"] == "train":
                slacks.append(slack)
                missed += slack < 0
            expect_record[0] = (expect_record[0] & ~(1 << 24)) | (status & 1) << 24
            expect_record[1:3] = receiver.completion_record(
                argparse.Namespace(tag=tag, part1=False), 0, True, status)[1:3]
            if outcomes is not None:
                summary = governor.summarize(argparse.Namespace(gov=job["gov"], iter_limit=job["iter_limit"]),
                                             outcomes, late)
                expect_record[3] = governor.record_word3(expect_record[3], summary)
            else:
                expect_record[3] = (expect_record[3] & ~(1 << 30)) | int(late) << 30
            totals["crc_fail"] += not status & 1
            totals["iters"] += status >> 40 & 0xFFFF
            totals["early_stop"] += status >> 32 & 0xFF
            totals["dl_stop"] += status >> 56 & 0xFF
            totals["late"] += int(late)
            totals["capped"] += expect_record[3] >> 16 & 0xFF
        else:
            totals["capped"] += expect_record[3] >> 16 & 0xFF if job["gov"] else 0
        # The testbench checks the ring index against the slot it posted
        # the job in, which the model does not know with +ring_slots
        if index < len(records):
            expect_record[3] = (expect_record[3] & ~0xFFFF) | (records[index][3] & 0xFFFF)
        if index < len(records) and job["gov"]:
            governed_records += 1
        if urgent_run and index < len(records):
            # PREEMPTED and NO_PREEMPT depend on timing, and the testbench
            # checks them by rule
            preemption = 1 << COMP0_PREEMPTED | 1 << COMP0_NO_PREEMPT
            expect_record[0] = (expect_record[0] & ~preemption) | (records[index][0] & preemption)
        if index < len(records) and records[index] != expect_record:
            fail(f"{where}: record {' '.join(f'{w:08x}' for w in records[index])}, expected "
                 f"{' '.join(f'{w:08x}' for w in expect_record)}")

    if not args.no_stats:
        if not counters:
            fail("the log holds no statistics counters")
        for name in ("crc_fail", "iters", "early_stop", "late", "capped", "dl_stop"):
            if counters.get(name) != totals[name]:
                fail(f"counter {name} reads {counters.get(name)}, the replay gives {totals[name]}")

    if args.quiesced:
        if not before:
            fail("--quiesced, but the log holds no run before the last reset")
        else:
            check_quiesced(before, jobs, arrays, engines, fail)

    # Every run with governed jobs must have checked some
    if any(j["gov"] and j["tb"] for j in jobs) and governed_words + governed_by_record == 0:
        fail("no block of a governed job was checked")
    if any(j["gov"] and j["tb"] and j["cbs"] for j in jobs) and governed_words == 0:
        fail("no status word of a governed block was checked")
    if any(j["cbs"] and j["tb"] for j in jobs) and caps_seen == 0:
        fail("no per-block status word was checked")
    if any(j["gov"] for j in jobs) and governed_records == 0:
        fail("no record of a governed job was checked")
    engine_checked = None
    if args.sim_log:
        engine_checked = engine_checker_count(args.sim_log)
        if any(j["tb"] for j in jobs) and engine_checked == 0:
            fail("the engine governor checkers saw no block")

    # When the record of a one-job run entered the FIFO: not before its status
    # beat and its last HARQ write response, and not after the first rise of
    # irq or its pop
    if args.record_timing:
        record_timing(lines, jobs, with_tb, status_cycles, popped, records, clock, fail,
                      args.expect_record_after_deadline)

    governed_late = totals["late"]
    smallest = min(slacks) if slacks else None
    summary = (f"{len(jobs)} jobs, {caps_seen} block status words, {governed_late} governed jobs late, "
               f"{missed} of {len(slacks)} deadlines missed, smallest slack "
               f"{smallest if smallest is not None else '-'} cycles, {middle} caps between MIN_ITER and "
               f"ITER_LIMIT, {deadline_stops} deadline stops; stops by reason "
               + ", ".join(f"{name} {count}" for name, count in zip(STOP_NAMES, reasons))
               + f"; {governed_words + governed_by_record} governed blocks checked ({governed_words} by status "
               f"word, {governed_by_record} by record) and {governed_records} governed records"
               + (f", {engine_checked} blocks by the engine checkers" if engine_checked is not None else "")
               + f"; {repeated} time stamps in two cycles of their window, {open_stamps} left open; "
               f"{stamp_sensitive} blocks that a backstop fed with t would stop otherwise")
    print(summary)
    if args.report:
        with open(args.report, "a") as out:
            out.write(summary + "\n")

    if args.expect_on_time and (missed or not slacks):
        fail(f"{missed} of {len(slacks)} jobs missed their deadline")
    if args.expect_missed and not missed:
        fail("no job missed its deadline")
    if middle < args.expect_middle:
        fail(f"{middle} caps between MIN_ITER and ITER_LIMIT, expected at least {args.expect_middle}")
    if deadline_stops < args.expect_deadline_stops:
        fail(f"{deadline_stops} deadline stops, expected at least {args.expect_deadline_stops}")
    if args.expect_free_engine is not None:
        job = args.expect_free_engine
        first = block_cycles.get((job, 0))
        before = [v for k, v in block_cycles.items() if k[0] == job - 1]
        if first is None or not before:
            fail(f"--expect-free-engine needs the status words of jobs {job - 1} and {job}")
        else:
            busy_until = max(end for _, end in before)
            print(f"job {job} block 0 starts at cycle {first[0]}, job {job - 1} decides its last block at {busy_until}")
            if first[0] >= busy_until:
                fail(f"job {job} block 0 waited for the busy engine until cycle {first[0]}, "
                     f"past cycle {busy_until}, with another engine free")
    if repeated < args.expect_repeated_stamps:
        fail(f"{repeated} time stamps in two cycles of their window, expected at least {args.expect_repeated_stamps}")
    if stamp_sensitive < args.expect_stamp_sensitive:
        fail(f"{stamp_sensitive} blocks that a backstop fed with t would stop otherwise, expected at least "
             f"{args.expect_stamp_sensitive}")
    for name in filter(None, args.expect_stops.split(",")):
        if name not in STOP_NAMES:
            fail(f"unknown stop reason {name}")
        elif not reasons[STOP_NAMES.index(name)]:
            fail(f"no block stopped on {name}")
    if args.max_slack is not None and (smallest is None or smallest >= args.max_slack):
        fail(f"smallest slack {smallest}, expected below {args.max_slack}")
    if fail.count:
        print(f"gov_check: {fail.count} failures")
        return 1
    print("gov_check: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
