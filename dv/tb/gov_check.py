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

STOP_NAMES = ("limit", "syndrome", "crc", "deadline")


class Failures:
    def __init__(self):
        self.count = 0

    def __call__(self, text):
        self.count += 1
        if self.count <= 40:
            print(f"FAIL {text}")


def read_log(path):
    """The lines after the last reset, as lists of fields."""
    if not os.path.exists(path):
        raise SystemExit(f"gov_check: no log {path}, so nothing can be checked")
    lines = [line.split() for line in open(path) if line.strip()]
    resets = [i for i, f in enumerate(lines) if f[0] == "reset"]
    if not resets:
        raise SystemExit("gov_check: the log has no reset line")
    if not lines or lines[-1][0] != "end":
        raise SystemExit("gov_check: the log has no end line, so the run did not finish")
    return lines[resets[-1]:]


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


def packets(lines):
    out = []
    current = []
    for f in lines:
        if f[0] != "tb":
            continue
        beat = dict(cycle=int(f[1]), time=int(f[2], 16), user=int(f[3], 16), last=int(f[4], 2),
                    keep=int(f[5], 16), data=int(f[6], 16))
        current.append(beat)
        if beat["last"]:
            out.append(current)
            current = []
    return out, current


def replay_block(values, job, p, r, word, t_cycle, clock, engines, fail, where):
    """Check one block's status word against the model and return its outcome."""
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

    def time_at(count):
        if t_cycle is None:
            return (s.t + governor.decision_cycles(t_dec, t_iter, count)) & MASK32
        return clock.time(t_cycle + governor.decision_cycles(t_dec, t_iter, count))

    expect_iters, expect_stop = None, None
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
            expect_iters, expect_stop = count, reason
            break
    if expect_iters != s.iterations or expect_stop != s.stop:
        got = f"{s.iterations} iterations, stop {STOP_NAMES[s.stop]}"
        if expect_iters is None:
            fail(f"{where}: {got}, but no rule holds at that decision by the model")
        else:
            fail(f"{where}: {got}, the model stops after {expect_iters} on {STOP_NAMES[expect_stop]}")
    bits = trace[s.iterations - 1][0]
    return governor.BlockOutcome(bits, s.iterations, s.stop, s.cap, t=s.t, duration=s.duration), s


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
    ap.add_argument("--report", help="append the summary line to this file")
    args = ap.parse_args(argv)

    meta = json.load(open(os.path.join(args.vec, "governor.json")))
    arrays = np.load(os.path.join(args.vec, "governor.npz"))
    lines = read_log(args.log)
    clock = Clock(lines)
    engines = meta["engines"]
    fail = Failures()

    llr_first = {int(f[1]): int(f[2]) for f in lines if f[0] == "llr"}
    records = [[int(x, 16) for x in f[1:5]] for f in lines if f[0] == "rec"]
    counters = {f[1]: int(f[2]) for f in lines if f[0] == "stat"}
    tb_packets, open_packet = packets(lines)
    if open_packet:
        fail(f"a TB packet of {len(open_packet)} beats never closed")

    jobs = meta["jobs"]
    with_tb = [i for i, j in enumerate(jobs) if j["tb"]]
    if len(tb_packets) != len(with_tb):
        fail(f"{len(tb_packets)} TB packets, the model has {len(with_tb)}")
    if len(records) != len(jobs):
        fail(f"{len(records)} records, the model has {len(jobs)}")

    block_cycles = {}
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
        if job["tb"] and index in with_tb and with_tb.index(index) < len(tb_packets):
            packet = tb_packets[with_tb.index(index)]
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
                    # The block's first bit leaves in this beat, which cannot
                    # go before the block is decided
                    first_bit = r * (p.kp - 24 if p.c > 1 else p.kp)
                    carrier = packet[min(first_bit // 64, data_beats - 1)]["cycle"] if data_beats else first_tb
                    cycles = clock.cycles_of(s.t, first_llr, carrier)
                    if not cycles:
                        fail(f"{bw}: t {s.t:#010x} is not the testbench's TIME of any cycle from the first "
                             f"LLR beat (cycle {first_llr}, TIME {clock.time(first_llr):#010x}) to the TB "
                             f"beat with the block's first bit (cycle {carrier}, TIME {clock.time(carrier):#010x})")
                    elif cycles[0] + s.duration >= carrier:
                        fail(f"{bw}: decided at cycle {cycles[0] + s.duration} by t and DURATION, but its "
                             f"first bit left at cycle {carrier}")
                    got = replay_block(arrays[f"job{index}_block{r}"], job, p, r, word,
                                       cycles[0] if cycles else None, clock, engines, fail, bw)
                    if got is None:
                        outcomes = None
                        break
                    outcome, s = got
                    if cycles:
                        block_cycles[(index, r)] = (cycles[0], cycles[0] + s.duration)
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
        if index < len(records) and records[index] != expect_record:
            fail(f"{where}: record {' '.join(f'{w:08x}' for w in records[index])}, expected "
                 f"{' '.join(f'{w:08x}' for w in expect_record)}")

    if not args.no_stats:
        if not counters:
            fail("the log holds no statistics counters")
        for name in ("crc_fail", "iters", "early_stop", "late", "capped", "dl_stop"):
            if counters.get(name) != totals[name]:
                fail(f"counter {name} reads {counters.get(name)}, the replay gives {totals[name]}")

    governed_late = totals["late"]
    smallest = min(slacks) if slacks else None
    summary = (f"{len(jobs)} jobs, {caps_seen} block status words, {governed_late} governed jobs late, "
               f"{missed} of {len(slacks)} deadlines missed, smallest slack "
               f"{smallest if smallest is not None else '-'} cycles, {middle} caps between MIN_ITER and "
               f"ITER_LIMIT, {deadline_stops} deadline stops; stops by reason "
               + ", ".join(f"{name} {count}" for name, count in zip(STOP_NAMES, reasons)))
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
