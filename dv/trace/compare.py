#!/usr/bin/env python3
"""Compare two port traces of tb_top, leaving out the data of COMP_DATA3 reads unless --exact."""

import sys

COMP_DATA3 = 0x04C


def read_trace(path, exact):
    try:
        with open(path) as text:
            lines = [line.split() for line in text if line.strip()]
    except OSError as exc:
        raise SystemExit(f"compare.py: cannot read {path}: {exc}")
    if not lines or lines[-1][1:] != ["end"]:
        raise SystemExit(f"compare.py: {path} does not close with an end line, so the run did not finish")
    for fields in lines:
        # Word 3 of a completion record now carries the ring index
        if not exact and fields[1] == "axil_r" and int(fields[2], 16) == COMP_DATA3:
            fields[3] = "-"
    return lines


def main():
    args = sys.argv[1:]
    exact = args[:1] == ["--exact"]
    if exact:
        args = args[1:]
    if len(args) != 2:
        raise SystemExit("usage: compare.py [--exact] CURRENT.trace RELEASE.trace")
    current = read_trace(args[0], exact)
    release = read_trace(args[1], exact)
    transfers = sum(1 for fields in current if fields[1] != "end")
    for index, (a, b) in enumerate(zip(current, release)):
        if a != b:
            print(f"traces differ at line {index + 1}:")
            print(f"  current: {' '.join(a)[:200]}")
            print(f"  release: {' '.join(b)[:200]}")
            return 1
    if len(current) != len(release):
        print(f"traces differ in length: {len(current)} lines against {len(release)}")
        return 1
    print(f"traces equal: {transfers} transfers up to cycle {current[-1][0]}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
