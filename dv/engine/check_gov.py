#!/usr/bin/env python3
"""Check the governed blocks of an engine run against the reference, from the testbench's results."""
import argparse
import json
import os
import sys

sys.path.insert(0, os.path.dirname(__file__))
import engine_ref  # noqa: E402
from gen_vectors import DHDR  # noqa: E402


def field(word, name):
    low, width = DHDR[name]
    return (word >> low) & ((1 << width) - 1)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--info", required=True)
    parser.add_argument("--results", required=True)
    parser.add_argument("--engines", type=int, default=2)
    args = parser.parse_args()
    blocks = json.load(open(args.info))

    # TIME of any cycle, from the start value and the jumps
    marks = []
    results = {}
    accepts = {}
    eta_changes = []
    for line in open(args.results):
        tag, *rest = line.split()
        if tag in ("S", "J"):
            marks.append((int(rest[0]), int(rest[1], 16)))
        elif tag == "R":
            results[int(rest[0])] = (int(rest[1], 16), int(rest[2]), int(rest[3]), int(rest[4]))
        elif tag == "A":
            accepts[int(rest[1])] = int(rest[0])
        elif tag == "E":
            eta_changes.append((int(rest[0]), int(rest[1], 16)))
    marks.sort()

    def time_at(cycle):
        start, value = max(m for m in marks if m[0] <= cycle)
        return (value + cycle - start) & 0xFFFFFFFF

    errors = 0
    checked = 0
    spans = []
    reasons = set()
    mid_caps = 0
    wrapped = False
    for index, block in enumerate(blocks):
        cmd = block["cmd"]
        if index not in results:
            print(f"block {index}: no result")
            errors += 1
            continue
        hdr, send, first_beat, stamp_cycle = results[index]
        t = field(hdr, "t")
        got = {name: field(hdr, name) for name in ("iters", "stop", "cap", "duration", "capped")}
        # the stamp is TIME in a cycle between the send and the first beat
        if not send <= stamp_cycle <= first_beat or time_at(stamp_cycle) != t:
            print(f"block {index}: stamp {t:08x} is not TIME of a cycle from {send} to {first_beat}")
            errors += 1
            continue
        wrapped |= time_at(first_beat) < t
        if not cmd["gov"]:
            cap = cmd["iter_limit"]
            iters = field(hdr, "iters")
            spans.append((index, stamp_cycle, cap, iters, block["t_dec"], cmd["t_iter"]))
            continue
        checked += 1
        deadline = field(hdr, "deadline")
        t_iter = cmd["t_iter"]
        cap = engine_ref.governor_cap(t, deadline, cmd["c"], cmd["cb"], args.engines, t_iter,
                                      cmd["min_iter"], cmd["iter_limit"], 1)
        threshold = engine_ref.backstop_time(deadline, cmd["c"], cmd["cb"], args.engines, t_iter,
                                             cmd["min_iter"])
        iterations = [(None, syn, crc) for syn, crc in block["iterations"]]
        iters, stop = engine_ref.governed_stop(
            iterations, cmd["es_syn"], cmd["es_crc"], cap, 1, cmd["min_iter"], threshold,
            lambda i: time_at(stamp_cycle + block["t_dec"] + i * t_iter))
        want = {"iters": iters, "stop": stop, "cap": cap,
                "duration": min(block["t_dec"] + (iters - 1) * t_iter, 0xFFFF),
                "capped": int(cap < cmd["iter_limit"])}
        reasons.add(stop)
        spans.append((index, stamp_cycle, cap, iters, block["t_dec"], t_iter))
        if cmd["min_iter"] < cap < cmd["iter_limit"]:
            mid_caps += 1
        state = "ok"
        if got != want:
            state = f"expected {want}"
            errors += 1
        print(f"block {index}: t {t:08x} cap {got['cap']} (MIN_ITER {cmd['min_iter']}, ITER_LIMIT "
              f"{cmd['iter_limit']}) iterations {got['iters']} stop {got['stop']} duration "
              f"{got['duration']} {state}")

    # Start estimate, by the rule of the engine chapter: an accepted command
    # counts T_LOAD + ITER_LIMIT x T_ITER from the fourth cycle after its
    # acceptance until the fourth cycle after its load starts, and from then on
    # the block counts (cap - decisions) x T_ITER, with ITER_LIMIT for the cap
    # up to step 11 of its load, each change two cycles after its event.
    def expected_eta(cycle):
        total = 0
        for index, stamp_cycle, cap, iters, t_dec, t_iter in spans:
            cmd = blocks[index]["cmd"]
            limit = cmd["iter_limit"]
            if accepts[index] + 4 <= cycle < stamp_cycle + 4:
                total += engine_ref.T_LOAD + limit * t_iter
            elif cycle >= stamp_cycle + 4:
                last = stamp_cycle + t_dec + (iters - 1) * t_iter
                if cycle >= last + 2:
                    continue
                grant = limit if cycle < stamp_cycle + 13 else cap
                done = sum(1 for i in range(iters) if stamp_cycle + t_dec + i * t_iter + 2 <= cycle)
                total += (grant - done) * t_iter
        return min(total, (1 << 20) - 1)

    eta_errors = 0
    if len(spans) == len(blocks) and len(accepts) == len(blocks) and eta_changes:
        end = max(c for c, _ in eta_changes) + 10
        value = 0
        changes = dict(eta_changes)
        for cycle in range(end):
            value = changes.get(cycle, value)
            want = expected_eta(cycle)
            if value != want:
                if eta_errors < 5:
                    print(f"start estimate at cycle {cycle}: {value}, expected {want}")
                eta_errors += 1
        print(f"start estimate checked over {end} cycles, {eta_errors} cycles wrong")
    else:
        print("start estimate not checked: results incomplete")
        eta_errors = 1
    errors += eta_errors

    # the run must reach what it was written for
    for reason in range(4):
        if reason not in reasons:
            print(f"no governed block stopped with reason {reason}")
            errors += 1
    if mid_caps == 0:
        print("no cap fell between MIN_ITER and ITER_LIMIT")
        errors += 1
    if not any(m[0] > 0 for m in marks):
        print("TIME never jumped")
        errors += 1
    if not wrapped:
        print("TIME never wrapped during a block")
        errors += 1
    print(f"governed blocks checked: {checked}, errors: {errors}")
    if checked == 0 or errors:
        sys.exit(1)


if __name__ == "__main__":
    main()
