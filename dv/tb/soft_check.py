#!/usr/bin/env python3
"""Check a top-level run's soft packets: replay the blocks whose iterations
the run decided, and compare the signs of syndrome-stopped blocks with
py3gpp's LDPC encoding of the decoded block."""

import argparse
import json
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.join(HERE, "..", "..")
sys.path.insert(0, os.path.join(ROOT, "model"))
sys.path.insert(0, ROOT)

import ldpc_decoder as ldpc  # noqa: E402
from pudmodel import coding, soft  # noqa: E402

STOP_SYNDROME = 1


class Failures:
    def __init__(self):
        self.count = 0

    def __call__(self, text):
        self.count += 1
        if self.count <= 40:
            print(f"FAIL {text}")


def last_run(path, kind):
    """Lines of one kind after the last reset line of a testbench log."""
    if not os.path.exists(path):
        raise SystemExit(f"soft_check: no log {path}, so nothing can be checked")
    lines = [line.split() for line in open(path) if line.strip()]
    resets = [i for i, f in enumerate(lines) if f[0] == "reset"]
    if not resets:
        raise SystemExit(f"soft_check: {path} has no reset line")
    if lines[-1][0] != "end":
        raise SystemExit(f"soft_check: {path} has no end line, so the run did not finish")
    return [f for f in lines[resets[-1]:] if f[0] == kind]


def soft_packets(path):
    packets = []
    current = []
    for f in last_run(path, "soft"):
        user, last, data = int(f[2], 16), int(f[3]), int(f[4], 16)
        current.append((user, data))
        if last:
            packets.append(current)
            current = []
    if current:
        raise SystemExit("soft_check: the log ends inside a soft packet")
    return packets


def block_words(path):
    """ITERS and STOP of every block by (tag, block), from the per-block
    status words of the TB packets in a governor log."""
    words = {}
    packet = []
    for f in last_run(path, "tb"):
        user, last, data = int(f[3], 16), int(f[4], 2), int(f[6], 16)
        packet.append(data)
        if last:
            tag = user & 0xFFFF
            words[tag] = packet[:-1]
            packet = []
    return words


def packet_values(beats, count):
    raw = b"".join(data.to_bytes(32, "little") for _, data in beats)
    values = np.frombuffer(raw, dtype=np.int8).astype(np.int64)
    return values[:count], values[count:]


def codeword(bits, p):
    """Non-filler circular buffer of the block's code word from py3gpp.
    nrLDPCEncode picks the wrong set index for BG2 below Zc = 72, so there
    we call py3gpp's encoder core with the right one."""
    from py3gpp import nrLDPCEncode

    block = np.concatenate([np.asarray(bits, dtype=np.int64), np.full(p.f, -1)])
    if p.bg == 1 or p.zc > 64:
        word = np.asarray(nrLDPCEncode(block[:, None], p.bg)[:, 0])
    else:
        word = coding.ldpc_encode(np.where(block < 0, coding.FILLER, block), p.bg, p.zc)
        word = np.where(word == coding.FILLER, -1, word)
    word = word[:p.ncb]
    return word[word >= 0]


def main(argv=None):
    ap = argparse.ArgumentParser(description=__doc__)
    ap.add_argument("--vec", required=True, help="vector folder that model/pusch.py wrote")
    ap.add_argument("--log", required=True, help="the testbench's +soft_log file")
    ap.add_argument("--gov-log", help="the testbench's +gov_log file, for blocks the run decides")
    ap.add_argument("--expect-syndrome", type=int, default=1, metavar="N",
                    help="fail with fewer syndrome-stopped blocks checked against py3gpp")
    ap.add_argument("--expect-stops", default="", metavar="LIST",
                    help="stop reasons (limit, syndrome, crc, deadline) that some soft block must have")
    args = ap.parse_args(argv)
    fail = Failures()

    with open(os.path.join(args.vec, "soft.json")) as f:
        blocks = json.load(f)["blocks"]
    packets = soft_packets(args.log)
    if len(packets) != len(blocks):
        fail(f"{len(packets)} soft packets in the run's log, {len(blocks)} expected")
    words = block_words(args.gov_log) if args.gov_log else {}

    checked = exempt = exempt_differ = replayed = 0
    stops = set()
    for block, beats in zip(blocks, packets):
        where = f"tag {block['tag']:#06x} block {block['cb']}"
        expected_user = soft.user(block["tag"], block["cb"], block["cb"] == block["c"] - 1)
        users = {user for user, _ in beats}
        if users != {expected_user}:
            fail(f"{where}: packet carries tuser {', '.join(f'{u:07x}' for u in sorted(users))}, "
                 f"expected {expected_user:07x}")
            continue
        p = argparse.Namespace(**{k: block[k] for k in ("bg", "zc", "kp", "f", "ncb")})
        count = p.ncb - p.f
        values, pad = packet_values(beats, count)
        if len(beats) != -(-count // soft.LINE_VALUES) or np.any(pad):
            fail(f"{where}: {len(beats)} beats or values past Ncb - F that are not 0")
            continue
        bits = np.unpackbits(np.frombuffer(bytes.fromhex(block["bits"]), dtype=np.uint8))[:p.kp]
        changed = set(block["changed"])
        stop = block["stop"]

        if not block["known"]:
            carried = words.get(block["tag"])
            if carried is None or len(carried) < block["c"]:
                fail(f"{where}: the run decided the block's iterations, but no status word reports them")
                continue
            word = carried[len(carried) - block["c"] + block["cb"]]
            iterations, stop = word >> 3 & 0x3F, word >> 1 & 0x3
            inputs = np.frombuffer(bytes.fromhex(block["input"]), dtype=np.int8)
            p.rows = {block["cb"]: block["rows"]}
            expected, moved = soft.block_values(inputs, p, block["cb"], iterations, block["iter_limit"],
                                                block["offset"])
            if not np.array_equal(expected, values):
                differ = int(np.count_nonzero(expected != values))
                fail(f"{where}: {differ} soft values differ from the model at the {iterations} iterations "
                     "that its status word reports")
            out = ldpc.decode_fixed(inputs, p.bg, p.zc, p.kp, p.f, p.ncb, block["rows"], iterations,
                                    block["offset"], False, False, block["crc_sel"], c=block["c"])
            bits = np.asarray(out.bits, dtype=np.uint8)
            changed = set(int(i) for i in moved)
            replayed += 1
        stops.add(stop)

        if stop != STOP_SYNDROME:
            continue
        word = codeword(bits, p)
        wrong = (values != 0) & ((values < 0) != (word == 1))
        listed = np.zeros(count, bool)
        listed[list(changed)] = True
        bad = np.nonzero(wrong & ~listed)[0]
        if bad.size:
            fail(f"{where}: {bad.size} non-zero soft signs differ from py3gpp's code word outside the "
                 f"model's list, first at non-filler index {bad[0]}")
        checked += 1
        exempt += int(listed.sum())
        exempt_differ += int(np.count_nonzero(wrong & listed))

    if checked < args.expect_syndrome:
        fail(f"{checked} syndrome-stopped blocks checked against py3gpp, expected at least {args.expect_syndrome}")
    names = {"limit": 0, "syndrome": 1, "crc": 2, "deadline": 3}
    for name in filter(None, args.expect_stops.split(",")):
        if names[name] not in stops:
            fail(f"no soft block stopped on {name}")
    print(f"soft_check: {len(packets)} packets, {replayed} replayed at the iterations the run reported, "
          f"{checked} syndrome-stopped blocks against py3gpp's code words, {exempt} positions exempt "
          f"as changed after the syndrome window, {exempt_differ} of them differing from the code word")
    if fail.count:
        print(f"soft_check: FAIL, {fail.count} failures")
        return 1
    print("soft_check: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
