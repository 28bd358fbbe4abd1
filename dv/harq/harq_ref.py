#!/usr/bin/env python3
"""Reference model and scenario writer for the HARQ buffer manager tests."""
import argparse
import os
import random

LINE_LLRS = 32
LINE_BYTES = 32
CB_STRIDE = 25600
VALUE_MAX = 127
# New value that the rate recovery sends past the block end
BLOCK_END = -128


def sat(value):
    return max(-VALUE_MAX, min(VALUE_MAX, value))


def pack(values):
    word = 0
    for i, v in enumerate(values):
        word |= (v & 0xFF) << (8 * i)
    return word


def unpack(word):
    out = []
    for i in range(LINE_LLRS):
        byte = (word >> (8 * i)) & 0xFF
        out.append(byte - 256 if byte & 0x80 else byte)
    return out


class Scenario:
    def __init__(self, rng):
        self.rng = rng
        self.blocks = []
        self.lengths = []
        self.lines = []
        self.mem = {}
        self.mem_init = {}
        self.read_errors = set()
        self.write_errors = set()

    def random_line(self, full_range=True):
        lim = VALUE_MAX if full_range else 40
        return [self.rng.randint(-lim, lim) for _ in range(LINE_LLRS)]

    def fill_region(self, addr, nlines):
        for line in range(nlines):
            a = addr + LINE_BYTES * line
            if a not in self.mem_init:
                self.mem_init[a] = pack(self.random_line())

    def add_block(self, addr, nlines, combine, slot, touch_prob=0.7, last=1, length=None,
                  last_touched=None):
        """Add a block of `length` values (all of its lines when None)."""
        length = LINE_LLRS * nlines if length is None else length
        assert LINE_LLRS * (nlines - 1) < length <= LINE_LLRS * nlines
        self.blocks.append((addr, nlines, combine, slot, last))
        self.lengths.append(length)
        for line in range(nlines):
            if line == nlines - 1 and last_touched is not None:
                touched = int(last_touched or not combine)
            else:
                touched = 1 if (not combine or self.rng.random() < touch_prob) else 0
            values = self.random_line() if touched else [0] * LINE_LLRS
            for lane in range(LINE_LLRS):
                if LINE_LLRS * line + lane >= length:
                    values[lane] = BLOCK_END
            self.lines.append((touched, pack(values)))
        self.fill_region(addr, nlines)

    def run(self):
        """Apply the blocks in ring order; returns expected outputs."""
        mem = dict(self.mem_init)
        ld = []
        reports = []
        error_beats = 0
        job_failed = False
        cursor = 0
        for (addr, nlines, combine, slot, last), length in zip(self.blocks, self.lengths):
            failed = False
            for burst in range(0, nlines, 16):
                burst_lines = range(burst, min(burst + 16, nlines))
                written = False
                for line in burst_lines:
                    a = addr + LINE_BYTES * line
                    touched, new_word = self.lines[cursor + line]
                    new = unpack(new_word)
                    if combine:
                        if a in self.read_errors:
                            old = [0] * LINE_LLRS
                            failed = True
                            error_beats += 1
                        else:
                            old = unpack(mem.get(a, 0))
                    else:
                        old = [0] * LINE_LLRS
                    # values past the block end are written as 0
                    out = [0 if LINE_LLRS * line + i >= length else sat(o + n)
                           for i, (o, n) in enumerate(zip(old, new))]
                    ld.append((1 if line == nlines - 1 else 0, pack(out)))
                    if touched or not combine:
                        mem[a] = pack(out)
                        written = True
                if written and any(addr + LINE_BYTES * l in self.write_errors
                                   for l in burst_lines):
                    failed = True
                    error_beats += 1
            # one report per job, when its last block retires
            job_failed = job_failed or failed
            if last:
                reports.append((slot, int(job_failed)))
                job_failed = False
            cursor += nlines
        return ld, mem, reports, error_beats


def region(ue, process, block):
    return 0x10_0000_0000 + ue * 0x40_0000 + process * 0x4_0000 + block * CB_STRIDE


def build(test, rng):
    sc = Scenario(rng)
    pre = None
    if test == "r1":
        # new then combine, combine then combine, C = 1 and C = 3 on one process
        for job, (combine, c) in enumerate([(0, 1), (1, 1), (1, 1), (0, 3), (1, 3), (1, 3),
                                            (1, 1), (0, 1)]):
            for r in range(c):
                sc.add_block(region(0, 3, r), rng.choice([17, 40, 33]) if r else 40,
                             combine, job % 16, last=int(r == c - 1))
        # the same pattern with block 0 only and full lines, new after combine
        for job, combine in enumerate([1, 0, 1, 1]):
            sc.add_block(region(1, 5, 0), 24, combine, (job + 8) % 16, touch_prob=0.3)
    elif test in ("random", "stray", "error", "backpressure"):
        nblocks = 40
        for job in range(nblocks):
            ue = rng.randint(0, 1)
            process = rng.randint(0, 2)
            c = rng.randint(1, 3)
            combine = rng.random() < 0.7
            for r in range(c):
                sc.add_block(region(ue, process, r), rng.randint(1, 70), int(combine),
                             job % 16, last=int(r == c - 1))
        if test == "error":
            addrs = sorted(sc.mem_init)
            for a in rng.sample(addrs, 12):
                sc.read_errors.add(a)
            for a in rng.sample(addrs, 8):
                sc.write_errors.add(a)
    elif test in ("reset", "reset_mem", "quiesce", "quiesce_read"):
        pre = Scenario(rng)
        for job in range(6):
            pre.add_block(region(2, job % 3, 0), rng.randint(20, 60), 1, job)
        for job in range(12):
            sc.add_block(region(0, rng.randint(0, 1), 0), rng.randint(1, 50),
                         int(rng.random() < 0.7), job)
    elif test == "quiesce_write":
        # new transmissions only, so the first write-back waits on its lines alone
        pre = Scenario(rng)
        for job in range(4):
            pre.add_block(region(2, job % 3, 0), rng.randint(20, 60), 0, job)
        for job in range(12):
            sc.add_block(region(0, rng.randint(0, 1), 0), rng.randint(1, 50),
                         int(rng.random() < 0.7), job)
    elif test == "write_wait":
        # one-line blocks spaced out, so each write command finds the writer empty
        for job in range(24):
            sc.add_block(region(job % 2, job % 3, 0), 1 if job % 4 else 17,
                         int(job >= 6 and rng.random() < 0.5), job % 16)
    elif test == "tail":
        # Blocks that end inside their last line, on regions whose lines hold
        # old values everywhere, as if a longer block had been there
        for job in range(6):
            nlines = rng.randint(17, 40)
            addr = region(job % 2, 0, 0)
            for combine, touched in ((0, 1), (1, 1), (1, 0), (1, 1)):
                length = LINE_LLRS * (nlines - 1) + rng.randint(1, LINE_LLRS - 1)
                sc.add_block(addr, nlines, combine, (4 * job + combine) % 16,
                             length=length, last_touched=touched)
        for job in range(24):
            nlines = rng.randint(1, 40)
            length = LINE_LLRS * (nlines - 1) + rng.randint(1, LINE_LLRS)
            sc.add_block(region(rng.randint(0, 1), rng.randint(0, 2), 0), nlines,
                         int(rng.random() < 0.7), job % 16, length=length)
    elif test == "perf":
        sc.add_block(region(0, 0, 0), 792, 1, 1, touch_prob=0.5)
    else:
        raise SystemExit(f"unknown test {test}")
    return sc, pre


def write_scenario(sc, prefix):
    ld, mem, reports, error_beats = sc.run()
    with open(prefix + "blocks.txt", "w") as f:
        for addr, nlines, combine, slot, last in sc.blocks:
            f.write(f"{addr:x} {nlines:x} {combine:x} {slot:x} {last:x}\n")
    with open(prefix + "cbl.txt", "w") as f:
        for touched, word in sc.lines:
            f.write(f"{touched:x} {word:064x}\n")
    with open(prefix + "mem_init.txt", "w") as f:
        for a in sorted(sc.mem_init):
            f.write(f"{a:x} {sc.mem_init[a]:064x}\n")
    with open(prefix + "ld_exp.txt", "w") as f:
        for last, word in ld:
            f.write(f"{last:x} {word:064x}\n")
    with open(prefix + "mem_exp.txt", "w") as f:
        for a in sorted(mem):
            f.write(f"{a:x} {mem[a]:064x}\n")
    with open(prefix + "done_exp.txt", "w") as f:
        for slot, failed in reports:
            f.write(f"{slot:x} {failed:x}\n")
    with open(prefix + "axi_err_exp.txt", "w") as f:
        f.write(f"{error_beats:x}\n")
    with open(prefix + "rderr.txt", "w") as f:
        for a in sorted(sc.read_errors):
            f.write(f"{a:x}\n")
    with open(prefix + "wrerr.txt", "w") as f:
        for a in sorted(sc.write_errors):
            f.write(f"{a:x}\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--test", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = random.Random(f"{args.test}-{args.seed}")
    sc, pre = build(args.test, rng)
    os.makedirs(args.out, exist_ok=True)
    write_scenario(sc, os.path.join(args.out, ""))
    if pre is not None:
        write_scenario(pre, os.path.join(args.out, "pre_"))


if __name__ == "__main__":
    main()
