#!/usr/bin/env python3
"""CRC and desegmentation reference and vector generator."""

import argparse
import os
import sys

import numpy as np

LIFTING_SIZES = sorted(
    a * (1 << j)
    for a, jmax in ((2, 7), (3, 7), (5, 6), (7, 5), (9, 5), (11, 5), (13, 4), (15, 4))
    for j in range(jmax + 1)
)

GENERATORS = {
    "24A": (24, (24, 23, 18, 17, 14, 11, 10, 7, 6, 5, 4, 3, 1, 0)),
    "24B": (24, (24, 23, 6, 5, 1, 0)),
    "16": (16, (16, 12, 5, 0)),
}
CRC_SEL = {"24A": 1, "16": 2}
STOP_LIMIT, STOP_SYNDROME, STOP_CRC, STOP_DEADLINE = 0, 1, 2, 3

# Decoded block header fields
DHDR_FIELDS = (
    ("slot", 0, 4), ("cb", 4, 8), ("c", 12, 8), ("kp", 20, 14), ("crc_sel", 34, 2),
    ("a", 36, 21), ("tag", 57, 16), ("iters", 73, 6), ("stop", 79, 2),
    ("cap", 81, 6), ("t", 87, 32), ("duration", 119, 16), ("capped", 135, 1),
    ("gov", 136, 1), ("cbs", 137, 1), ("deadline", 138, 32),
)

# Deadlines at the ends and the middle of the signed range of TIME
EDGE_DEADLINES = (0, 1, 2, 0x7FFFFFFF, 0x80000000, 0xFFFFFFFE, 0xFFFFFFFF)


def crc_bits(bits, name):
    """Parity bits p_0 .. p_(L-1) of 38.212, 5.1, for a bit sequence."""
    length, powers = GENERATORS[name]
    poly = sum(1 << p for p in powers if p < length)
    state = 0
    for bit in bits:
        feedback = ((state >> (length - 1)) & 1) ^ int(bit)
        state = ((state << 1) & ((1 << length) - 1)) ^ (poly if feedback else 0)
    return [(state >> (length - 1 - i)) & 1 for i in range(length)]


def segment(a_bits, bg):
    crc_name = "24A" if a_bits > 3824 else "16"
    b = a_bits + GENERATORS[crc_name][0]
    kcb = 8448 if bg == 1 else 3840
    c = 1 if b <= kcb else -(-b // (kcb - 24))
    b_prime = b if c == 1 else b + 24 * c
    return crc_name, c, b_prime // c


def valid_size(a_bits, bg):
    """Next size at or above a_bits whose blocks split evenly, as the TBS tables give."""
    while True:
        crc_name, c, _ = segment(a_bits, bg)
        b = a_bits + GENERATORS[crc_name][0]
        if c == 1 or (b + 24 * c) % c == 0:
            return a_bits
        a_bits += 1


def pack_header(fields):
    word = 0
    for name, low, width in DHDR_FIELDS:
        assert 0 <= fields[name] < (1 << width), name
        word |= fields[name] << low
    return word


def block_word(crc_ok, stop, iters, cap, duration, t):
    """Per-block status word of the interface chapter."""
    return int(crc_ok) | stop << 1 | iters << 3 | cap << 9 | duration << 16 | t << 32


def make_job(rng, a_bits, bg, tag, slot, error, gov=False, cbs=False, low_first=False):
    """Block headers, decoded beats per block, and the expected packet of one job.

    With low_first, block 0 gets the smallest cap and is capped, so that a
    summary that loses the blocks before a split is seen.
    """
    crc_name, c, kp = segment(a_bits, bg)
    assert c == 1 or (a_bits + 24 + 24 * c) == c * kp
    tb = rng.integers(0, 2, a_bits).tolist()
    b = tb + crc_bits(tb, crc_name)
    blocks = []
    if c == 1:
        assert len(b) == kp
        blocks.append(list(b))
    else:
        data_len = kp - 24
        assert data_len * c == len(b)
        for r in range(c):
            part = b[r * data_len : (r + 1) * data_len]
            blocks.append(part + crc_bits(part, "24B"))

    # Bit errors after encoding
    if error == "data":
        r = int(rng.integers(0, c))
        blocks[r][int(rng.integers(0, kp))] ^= 1
    elif error == "parity" and c > 1:
        r = int(rng.integers(0, c))
        blocks[r][kp - 1 - int(rng.integers(0, 24))] ^= 1
    elif error == "many":
        for r in range(c):
            if rng.random() < 0.6:
                blocks[r][int(rng.integers(0, kp))] ^= 1

    # Governor fields. Only a governed block can stop on the deadline or be capped.
    headers = []
    iters = []
    stops = []
    extra = []
    deadline = 0
    if gov:
        deadline = (int(rng.choice(EDGE_DEADLINES)) if rng.random() < 0.4
                    else int(rng.integers(0, 1 << 32)))
    for r in range(c):
        iters.append(int(rng.integers(1, 64)))
        stops.append(int(rng.integers(0, 4 if gov else 3)))
        fields = {"cap": 0, "t": 0, "duration": 0, "capped": 0}
        if gov or cbs:
            fields = {
                "cap": int(rng.integers(1, 64)), "t": int(rng.integers(0, 1 << 32)),
                "duration": int(rng.integers(0, 1 << 16)),
                "capped": int(gov and rng.random() < 0.5),
            }
        extra.append(fields)
    if low_first and c > 1:
        low = min(range(c), key=lambda r: extra[r]["cap"])
        extra[0]["cap"], extra[low]["cap"] = extra[low]["cap"], extra[0]["cap"]
        extra[0]["capped"] = 1
    for r, fields in enumerate(extra):
        headers.append(pack_header({
            "slot": slot, "cb": r, "c": c, "kp": kp, "crc_sel": CRC_SEL[crc_name],
            "a": a_bits, "tag": tag, "iters": iters[r], "stop": stops[r],
            "gov": int(gov), "cbs": int(cbs), "deadline": deadline, **fields,
        }))

    # Expected status from the standard's checks on the received blocks
    if c == 1:
        received = blocks[0]
        failed_blocks = 0
    else:
        received = []
        failed_blocks = 0
        block_ok = []
        for block in blocks:
            block_ok.append(crc_bits(block[: kp - 24], "24B") == block[kp - 24 :])
            failed_blocks += not block_ok[-1]
            received += block[: kp - 24]
    length = GENERATORS[crc_name][0]
    crc_ok = crc_bits(received[:a_bits], crc_name) == received[a_bits : a_bits + length]
    if c == 1:
        failed_blocks = 0 if crc_ok else 1
        block_ok = [crc_ok]
    status = (
        int(crc_ok)
        | min(failed_blocks, 255) << 8
        | c << 16
        | max(iters) << 24
        | min(sum(s in (STOP_SYNDROME, STOP_CRC) for s in stops), 255) << 32
        | min(sum(iters), 65535) << 40
        | min(sum(s == STOP_DEADLINE for s in stops), 255) << 56
    )

    # Governor summary without LATE, which the testbench judges from its own TIME
    summary = {
        "gov": int(gov), "deadline": deadline,
        "min_cap": min(f["cap"] for f in extra) if gov else 0,
        "capped": sum(f["capped"] for f in extra),
    }

    # TB packet: bytes MSB first, eight to a beat
    payload = received[:a_bits]
    nbytes = -(-a_bits // 8)
    data = bytearray(nbytes)
    for index, bit in enumerate(payload):
        data[index // 8] |= bit << (7 - index % 8)
    packet = []
    for beat in range(-(-nbytes // 8)):
        chunk = data[8 * beat : 8 * beat + 8]
        keep = (1 << len(chunk)) - 1
        packet.append((0, tag, keep, int.from_bytes(bytes(chunk), "little")))
    if cbs:
        for r in range(c):
            packet.append((0, tag, 0xFF, block_word(block_ok[r], stops[r], iters[r], extra[r]["cap"],
                                                    extra[r]["duration"], extra[r]["t"])))
    packet.append((1, (1 << 16) | tag, 0xFF, status))

    # Decoded beats with junk past K', one list per block
    beats = []
    for r in range(c):
        nbeats = -(-kp // 64)
        block_beats = []
        for beat in range(nbeats):
            word = int(rng.integers(0, 1 << 62)) << 2
            for i in range(64):
                k = 64 * beat + i
                if k < kp:
                    word = (word & ~(1 << i)) | (blocks[r][k] << i)
            block_beats.append((int(beat == nbeats - 1), word))
        beats.append(block_beats)
    return headers, beats, packet, status, summary


def set_slot(header, slot):
    return (header & ~0xF) | slot


def retire_order(rng, jobs):
    """Blocks of the jobs without URGENT and of the URGENT jobs, merged in a retire order.

    Each TID keeps its jobs in ring order and each job its blocks in order,
    as the scheduler retires them, so at most one job of each TID is open at
    any point. Mostly whole URGENT jobs split a job without URGENT at a block
    boundary; sometimes a block of that job falls between two blocks of an
    URGENT job, which swaps the two open contexts.
    """
    queues = {0: [], 1: []}
    for index, job in enumerate(jobs):
        queues[job["tid"]] += [(index, r) for r in range(job["c"])]
    order = []
    while queues[0] or queues[1]:
        if not queues[1]:
            tid = 0
        elif not queues[0]:
            tid = 1
        else:
            tid = 1 if rng.random() < 0.3 else 0
        if tid == 1 and rng.random() < 0.85:
            # A whole URGENT job, or its remaining blocks
            index = queues[1][0][0]
            while queues[1] and queues[1][0][0] == index:
                order.append(queues[1].pop(0))
        else:
            order.append(queues[tid].pop(0))
    return order


def cross_check(rng):
    """Our CRCs against py3gpp on random sequences."""
    from py3gpp.nrCRCEncode import nrCRCEncode

    for name in ("24A", "24B", "16"):
        for length in (1, 40, 333):
            bits = rng.integers(0, 2, length)
            theirs = nrCRCEncode(bits.copy(), name).ravel()[length:].tolist()
            if theirs != crc_bits(bits.tolist(), name):
                raise SystemExit(f"CRC{name} differs from py3gpp")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=7)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.out, exist_ok=True)
    cross_check(rng)

    # Sizes at the CRC and segmentation boundaries, then random ones
    plan = [(24, 1, None), (100, 2, None), (3824, 1, None), (3825, 2, "data"),
            (3816, 2, None), (3817, 2, None), (8424, 1, None), (8425, 1, None),
            (8456, 1, "parity"), (20496, 1, "many"), (40, 2, "data"), (3840, 2, None),
            (100000, 1, None), (60000, 2, "many")]
    for _ in range(40):
        a_bits = int(rng.integers(8, 30000))
        if rng.random() < 0.7:
            a_bits = max(8, a_bits - a_bits % 8)
        plan.append((a_bits, int(rng.integers(1, 3)),
                     rng.choice([None, None, "data", "parity", "many"])))
    plan = [(a_bits, bg, error, False, False) for a_bits, bg, error in plan]

    # Governed and CBS jobs from their own generator, so the jobs above stay as they were
    extra_rng = np.random.default_rng(args.seed + 1000)
    for gov, cbs in ((True, True), (False, True), (True, False)) * 8:
        a_bits = int(extra_rng.integers(8, 30000))
        plan.append((max(8, a_bits - a_bits % 8), int(extra_rng.integers(1, 3)),
                     extra_rng.choice([None, "data", "parity", "many"]), gov, cbs))
    plan += [(24, 1, None, True, True), (100, 2, "data", True, True), (3825, 2, "many", False, True),
             (60000, 1, "parity", True, True), (100000, 1, None, True, True)]

    headers_all = []
    beats_all = []
    jobs = []
    oks = 0
    for index, (a_bits, bg, error, gov, cbs) in enumerate(plan):
        a_bits = valid_size(a_bits, bg)
        headers, beats, packet, status, summary = make_job(
            rng if not (gov or cbs) else extra_rng, a_bits, bg, 0x1000 + index, index % 16, error,
            gov, cbs)
        oks += status & 1
        jobs.append({"tid": 0, "c": len(headers), "slot": index % 16, "packet": packet,
                     "summary": summary})
        for header, block_beats in zip(headers, beats):
            headers_all.append(header)
            beats_all += block_beats

    # Preemption: URGENT jobs (TID 1) between the blocks of jobs without URGENT
    # (TID 0), from a generator of their own so that the jobs above stay as
    # they were. Jobs of both kinds have one or many blocks, CBS, GOV or both,
    # and the URGENT ones include one-beat blocks (A = 24 gives K' = 40).
    urgent_rng = np.random.default_rng(args.seed + 2000)
    preempt_plan = []
    for round_index in range(16):
        a_bits = int(urgent_rng.integers(3900, 60000))
        preempt_plan.append((max(8, a_bits - a_bits % 8), int(urgent_rng.integers(1, 3)),
                             urgent_rng.choice([None, "data", "parity", "many"]),
                             round_index % 3 == 1, round_index % 2 == 1, 0))
        for _ in range(int(urgent_rng.integers(1, 4))):
            kind = int(urgent_rng.integers(0, 4))
            a_bits = (24 if kind == 0 else int(urgent_rng.integers(8, 3800)) if kind == 1
                      else int(urgent_rng.integers(3900, 26000)))
            preempt_plan.append((max(8, a_bits - a_bits % 8), int(urgent_rng.integers(1, 3)),
                                 urgent_rng.choice([None, None, "data", "many"]),
                                 bool(urgent_rng.random() < 0.4), bool(urgent_rng.random() < 0.4), 1))
    preempt_plan.append((24, 2, None, False, True, 0))
    preempt_jobs = []
    for offset, (a_bits, bg, error, gov, cbs, tid) in enumerate(preempt_plan):
        index = len(plan) + offset
        a_bits = valid_size(a_bits, bg)
        headers, beats, packet, status, summary = make_job(
            urgent_rng, a_bits, bg, 0x1000 + index, 0, error, gov, cbs, low_first=tid == 0)
        oks += status & 1
        preempt_jobs.append({"tid": tid, "c": len(headers), "slot": 0, "packet": packet,
                             "summary": summary, "headers": headers, "beats": beats})

    # Slots in rotation as jobs start, never the slot of the other open job
    order = retire_order(urgent_rng, preempt_jobs)

    # Always one job without URGENT and an URGENT job whose blocks alternate,
    # so each swap after the first exchanges two open contexts
    for offset, (a_bits, bg, gov, cbs, tid) in enumerate(((20000, 1, True, True, 0),
                                                          (5000, 2, False, True, 1))):
        index = len(plan) + len(preempt_plan) + offset
        a_bits = valid_size(a_bits, bg)
        headers, beats, packet, status, summary = make_job(
            urgent_rng, a_bits, bg, 0x1000 + index, 0, None, gov, cbs, low_first=tid == 0)
        oks += status & 1
        preempt_jobs.append({"tid": tid, "c": len(headers), "slot": 0, "packet": packet,
                             "summary": summary, "headers": headers, "beats": beats})
    long_job, urgent_job = len(preempt_jobs) - 2, len(preempt_jobs) - 1
    assert preempt_jobs[long_job]["c"] == 3 and preempt_jobs[urgent_job]["c"] == 2
    order += [(long_job, 0), (urgent_job, 0), (long_job, 1), (urgent_job, 1), (long_job, 2)]
    next_slot = len(plan) % 16
    open_slot = {0: None, 1: None}
    preempt_blocks = 0
    for index, r in order:
        job = preempt_jobs[index]
        other = open_slot[1 - job["tid"]]
        if r == 0:
            if next_slot == other:
                next_slot = (next_slot + 1) % 16
            job["slot"] = next_slot
            next_slot = (next_slot + 1) % 16
            open_slot[job["tid"]] = job["slot"]
        if r == job["c"] - 1:
            open_slot[job["tid"]] = None
        headers_all.append(job["tid"] << 170 | set_slot(job["headers"][r], job["slot"]))
        beats_all += job["beats"][r]
        preempt_blocks += 1
    jobs += preempt_jobs

    # Blocks in retire order with the TID above the header, and the packets in ring order
    packets = [(job["tid"], *beat) for job in jobs for beat in job["packet"]]
    with open(os.path.join(args.out, "headers.hex"), "w") as handle:
        handle.write("".join(f"{h:043x}\n" for h in headers_all))
    with open(os.path.join(args.out, "beats.hex"), "w") as handle:
        handle.write("".join(f"{(last << 64) | word:017x}\n" for last, word in beats_all))
    with open(os.path.join(args.out, "packets.hex"), "w") as handle:
        for tid, last, user, keep, data in packets:
            handle.write(f"{(tid << 91) | (last << 90) | (user << 72) | (keep << 64) | data:023x}\n")
    # Per job: GOV, DEADLINE, MIN_CAP and CAPPED
    with open(os.path.join(args.out, "govs.hex"), "w") as handle:
        for job in jobs:
            summary = job["summary"]
            word = (summary["gov"] << 46 | summary["deadline"] << 14 | summary["min_cap"] << 8
                    | summary["capped"])
            handle.write(f"{word:012x}\n")
    # Per job: TID, C and slot
    with open(os.path.join(args.out, "jobs.hex"), "w") as handle:
        handle.write("".join(f"{job['tid'] << 12 | job['c'] << 4 | job['slot']:04x}\n" for job in jobs))
    with open(os.path.join(args.out, "sizes.hex"), "w") as handle:
        handle.write(f"{len(jobs):08x}\n{len(headers_all):08x}\n{len(beats_all):08x}\n"
                     f"{len(packets):08x}\n{len(plan):08x}\n"
                     f"{len(headers_all) - preempt_blocks:08x}\n")
    urgent = sum(job["tid"] for job in preempt_jobs)
    print(f"{len(jobs)} jobs ({oks} passing, {urgent} URGENT), {len(headers_all)} blocks, "
          f"{len(beats_all)} beats, {len(packets)} output beats")
    return 0


if __name__ == "__main__":
    sys.exit(main())
