#!/usr/bin/env python3
"""Draw one-line RTL faults for a unit and append them to mutants.tsv."""
import argparse
import re
import subprocess
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).with_name("mutants.tsv")
HEADER = "id\tunit\tkind\tfile\tline\told\tnew\ttest\n"

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!])>(?!=)", ">="),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<![+])\+(?![+:])", "-"),
    (r"(?<![-])-(?![-:>])", "+"),
    (r"!(?!=)", ""),
    (r"~", ""),
    (r"(?<![&])&(?![&])", "|"),
    (r"(?<![|])\|(?![|])", "&"),
    (r"\^", "|"),
]

CONTROL = re.compile(r"\b(if|case)\b|valid|ready|state|count|ptr|last|done|busy|stall|_en\b")
SKIP = re.compile(r"^\s*(//|`|module\b|endmodule|input\b|output\b|parameter\b|localparam\b|wire\s+\[.*\]\s+\w+;|reg\b|integer\b|genvar\b|for\b|end\b|begin\b|else\s*$|\)|\(|assert|$)")


def outside_brackets(text):
    """Blank out part selects and comments so that only logic operators are mutated."""
    masked = re.sub(r"//.*", lambda m: " " * len(m.group()), text)
    depth = 0
    chars = []
    for char in masked:
        if char == "[":
            depth += 1
        chars.append(" " if depth else char)
        if char == "]" and depth:
            depth -= 1
    return "".join(chars)


def changed_lines(files, since):
    """Line numbers of each file that are new or changed since a revision."""
    changed = {}
    for path in files:
        diff = subprocess.run(["git", "diff", "-U0", since, "--", str(path)], cwd=ROOT,
                              capture_output=True, text=True, check=True).stdout
        numbers = set()
        for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
            start, length = int(match.group(1)), int(match.group(2) or 1)
            numbers.update(range(start, start + length))
        changed[path] = numbers
    return changed


def candidates(files, kind, only=None):
    found = []
    for path in files:
        for number, text in enumerate(path.read_text().splitlines(), 1):
            if only is not None and number not in only[path]:
                continue
            if SKIP.match(text):
                continue
            is_control = bool(CONTROL.search(text))
            if (kind == "control") != is_control:
                continue
            if any(re.search(pattern, outside_brackets(text)) for pattern, _ in OPERATORS):
                found.append(f"{path.relative_to(ROOT)}:{number}")
    return found


def shuffle(lines, seed):
    source = f"<(yes {seed})"
    result = subprocess.run(
        ["bash", "-c", f"shuf --random-source={source}"],
        input="\n".join(lines) + "\n", capture_output=True, text=True, check=True)
    return result.stdout.split()


def mutate(text):
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, outside_brackets(text))
        if match:
            return text[:match.start()] + replacement + text[match.end():]
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--unit", required=True, help="folder under rtl/")
    parser.add_argument("--test", required=True, help="make test name that must catch them")
    parser.add_argument("--control", type=int, default=2)
    parser.add_argument("--data", type=int, default=2)
    parser.add_argument("--seed", default="obihiro")
    parser.add_argument("--since", help="draw only lines new or changed since this git revision")
    args = parser.parse_args()

    files = sorted((ROOT / "rtl" / args.unit).glob("*.v"))
    only = changed_lines(files, args.since) if args.since else None
    if not TABLE.exists():
        TABLE.write_text(HEADER)
    rows = TABLE.read_text().splitlines()[1:]
    taken = {(row.split("\t")[3], row.split("\t")[4]) for row in rows}
    next_id = max((int(row.split("\t")[0][1:]) for row in rows), default=0) + 1
    added = []
    for kind, wanted in (("control", args.control), ("data", args.data)):
        for place in shuffle(candidates(files, kind, only), args.seed):
            if wanted == 0:
                break
            name, number = place.rsplit(":", 1)
            if (name, number) in taken:
                continue
            old = (ROOT / name).read_text().splitlines()[int(number) - 1]
            new = mutate(old)
            if new is None or new.strip() == old.strip():
                continue
            added.append(f"M{next_id:02d}\t{args.unit}\t{kind}\t{name}\t{number}\t"
                         f"{old.strip()}\t{new.strip()}\t{args.test}")
            taken.add((name, number))
            next_id += 1
            wanted -= 1
    with TABLE.open("a") as table:
        for row in added:
            table.write(row + "\n")
    print(f"added {len(added)} rows for {args.unit}")


if __name__ == "__main__":
    main()
