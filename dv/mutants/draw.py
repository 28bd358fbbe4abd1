#!/usr/bin/env python3
"""Draw one-line RTL faults for a unit and append them to mutants.tsv."""
import argparse
import re
import subprocess
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).with_name("mutants.tsv")
HEADER = "id\tunit\tkind\tfile\tline\told\tnew\ttest\n"

# Fixed operator list, tried in this order on a drawn line. Each entry is a
# whole token, so an operator is never changed inside a longer one (">" in
# ">>" or "->", "==" in "==="), and "<=" only where it compares.
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (">", ">="),
    ("<", "<="),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("+", "-"),
    ("-", "+"),
    ("!", ""),
    ("~", ""),
    ("&", "|"),
    ("|", "&"),
    ("^", "|"),
    ("===", "!=="),
    ("!==", "==="),
    ("<=", "<"),
    (">=", ">"),
    (">>", "<<"),
    ("<<", ">>"),
    (">>>", "<<<"),
    ("<<<", ">>>"),
]

# Operators of more than one character, SystemVerilog's included, longest first
LONG_OPERATORS = sorted([
    "<<<=", ">>>=", "<<<", ">>>", "===", "!==", "==?", "!=?", "<->", "<<=", ">>=",
    "<<", ">>", "<=", ">=", "==", "!=", "&&", "||", "->", "=>", "+:", "-:", "**",
    "~&", "~|", "~^", "^~", "++", "--", "+=", "-=", "*=", "/=", "%=", "&=", "|=",
    "^=", "::", "'{",
], key=len, reverse=True)

TOKEN = re.compile("|".join([
    r"\s+",
    r'"(?:[^"\\]|\\.)*"',
    r"(?:\d[\d_]*)?'[sS]?[bodhBODH]\s*[0-9a-fA-FxXzZ_?]+",
    r"[A-Za-z_`$][\w$]*",
    r"\d[\d_]*(?:\.\d+)?",
] + [re.escape(operator) for operator in LONG_OPERATORS] + ["."]))
NAME = re.compile(r"[A-Za-z_][\w$]*")
NESTING = {"(": 1, "{": 1, "'{": 1, ")": -1, "}": -1}

# What stands before the target of a non-blocking assignment
STATEMENT_START = {None, ";", ")", ":", "begin", "else"}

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


def tokens(text):
    """Tokens of a line outside its comments and part selects, as (column, text)."""
    return [(match.start(), match.group()) for match in TOKEN.finditer(outside_brackets(text))
            if not match.group().isspace()]


def nesting(found):
    """Parenthesis and brace depth at each token.

    A line that closes more than it opens continues an expression of the line
    above, so its depth starts at the number of unmatched closers.
    """
    level = lowest = 0
    levels = []
    for _, token in found:
        levels.append(level)
        level += NESTING.get(token, 0)
        lowest = min(lowest, level)
    return [level - lowest for level in levels]


def is_assignment(found, levels, index):
    """True when the "<=" at found[index] is a non-blocking assignment.

    It is one when it stands outside every parenthesis and brace, right after
    a name or a concatenation that itself starts a statement. Anything else
    is a comparison. Where a line continues a statement of the line above, a
    "<=" that could be either is taken as an assignment and left alone,
    because a compare in its place would not build.
    """
    if levels[index] != 0:
        return False
    if index == 0:
        return True
    position = index - 1
    if found[position][1] == "}":
        while position >= 0 and not (found[position][1] in ("{", "'{") and levels[position] == 0):
            position -= 1
    elif not NAME.fullmatch(found[position][1]):
        return False
    position -= 1
    before = found[position][1] if position >= 0 else None
    return before in STATEMENT_START


def mutable(text):
    """Tokens of a line that a fault may change, as (column, text)."""
    found = tokens(text)
    levels = nesting(found)
    return [(column, token) for index, (column, token) in enumerate(found)
            if not (token == "<=" and is_assignment(found, levels, index))]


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
            if mutate(text) is not None:
                found.append(f"{path.relative_to(ROOT)}:{number}")
    return found


def shuffle(lines, seed):
    source = f"<(yes {seed})"
    result = subprocess.run(
        ["bash", "-c", f"shuf --random-source={source}"],
        input="\n".join(lines) + "\n", capture_output=True, text=True, check=True)
    return result.stdout.split()


def mutate(text):
    """The line with the first operator of the list that applies replaced, or None."""
    found = mutable(text)
    for operator, replacement in OPERATORS:
        for column, token in found:
            if token == operator:
                return text[:column] + replacement + text[column + len(token):]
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
