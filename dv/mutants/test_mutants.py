# Operator table of the mutant draw, and the mutant table against the tree
import os
import re
import subprocess
from pathlib import Path

import pytest

import draw
import run

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).parent

# Rows written by hand for the design review's governor faults, not drawn
HAND_WRITTEN = {"M43", "M44"}

# line, its mutant (None when no operator applies), and where the line sits
# (None for the rest of a statement from the line above)
CASES = [
    ("assign w = a == b;", "assign w = a != b;", "module"),
    ("assign w = a != b;", "assign w = a == b;", "module"),
    ("assign w = a && b;", "assign w = a || b;", "module"),
    ("assign w = a || b;", "assign w = a && b;", "module"),
    ("assign w = a > b;", "assign w = a >= b;", "module"),
    ("assign w = a < b;", "assign w = a <= b;", "module"),
    ("assign w = a + 1'b1;", "assign w = a + 1'b0;", "module"),
    ("assign w = a + 1'b0;", "assign w = a + 1'b1;", "module"),
    ("assign w = a + b;", "assign w = a - b;", "module"),
    ("assign w = a - b;", "assign w = a + b;", "module"),
    ("assign w = !a;", "assign w = a;", "module"),
    ("assign w = ~a;", "assign w = a;", "module"),
    ("assign w = a & b;", "assign w = a | b;", "module"),
    ("assign w = a | b;", "assign w = a & b;", "module"),
    ("assign w = a ^ b;", "assign w = a | b;", "module"),
    ("assign w = a === b;", "assign w = a !== b;", "module"),
    ("assign w = a !== b;", "assign w = a === b;", "module"),
    ("assign w = a <= b;", "assign w = a < b;", "module"),
    ("assign w = a >= b;", "assign w = a > b;", "module"),
    ("assign w = a >> 1;", "assign w = a << 1;", "module"),
    ("assign w = a << 1;", "assign w = a >> 1;", "module"),
    ("assign w = a >>> 2;", "assign w = a <<< 2;", "module"),
    ("assign w = a <<< 2;", "assign w = a >>> 2;", "module"),
    ("assign w = sel ? (a >> 1) : a;", "assign w = sel ? (a << 1) : a;", "module"),
    ("assign w = {a >> 1, 1'b0};", "assign w = {a >> 1, 1'b1};", "module"),
    ("assign w = a[base +: 4] - b;", "assign w = a[base +: 4] + b;", "module"),
    ("assign w = a[base -: 4] + b;", "assign w = a[base -: 4] - b;", "module"),
    ("assign w = a[index + 1];", None, "module"),
    ("assign w = ~&a;", None, "module"),
    ("assign w = ~^a;", None, "module"),
    ("assign w = a ** 2;", None, "module"),
    ("assign w = a; // a > b", None, "module"),
    ("x_reg <= b;", None, "always"),
    ("x_reg[3:0] <= b[3:0];", None, "always"),
    ("{x_reg, y_reg} <= {a, b};", None, "always"),
    ("if (go) x_reg <= b;", None, "always"),
    ("if (go) x_reg <= a; else if (sel) x_reg <= b;", None, "always"),
    ("case (a) 8'd1: x_reg <= b; default: x_reg <= a; endcase", None, "always"),
    ("x_reg <= a <= b;", "x_reg <= a < b;", "always"),
    ("x_reg <= a >= b;", "x_reg <= a > b;", "always"),
    ("x_reg <= (a <= b) ? a : b;", "x_reg <= (a < b) ? a : b;", "always"),
    ("if (a <= b) x_reg <= b;", "if (a < b) x_reg <= b;", "always"),
    ("x_reg <= x_reg >> 1;", "x_reg <= x_reg << 1;", "always"),
    ("x_reg <= x_reg >>> 1;", "x_reg <= x_reg <<< 1;", "always"),
    ("x_reg <= b >> a[2:0];", "x_reg <= b << a[2:0];", "always"),
    ("-> done_event;", None, "always"),
    ("a <= b) begin", "a < b) begin", None),
    ("    <= a;", None, None),
    ("    <= a <= b;", "    <= a < b;", None),
    ("x_reg <= a", None, None),
    ("$display(\"a > b\", a + 1'b1);", "$display(\"a > b\", a + 1'b0);", "always"),
]

DECLARATIONS = """\
  reg clk;
  reg go;
  reg sel;
  reg [7:0] a;
  reg [7:0] b;
  reg [7:0] x_reg;
  reg [7:0] y_reg;
  reg [2:0] base;
  reg [2:0] index;
  wire [7:0] w;
  event done_event;
"""


def operator_tokens(text):
    """The line's tokens other than names and plain numbers."""
    return [token for _, token in draw.tokens(text) if not draw.NAME.fullmatch(token)]


def replaced(old, new):
    """The (old, new) token pair when new is old with one token replaced or dropped.

    The tokens of the new line are read afresh, so two operators that run
    together (">=" and ">" out of ">>") show up as an extra token and give
    None.
    """
    before = [token for _, token in draw.tokens(old)]
    after = [token for _, token in draw.tokens(new)]
    if len(after) == len(before):
        places = [k for k in range(len(before)) if before[k] != after[k]]
        return (before[places[0]], after[places[0]]) if len(places) == 1 else None
    if len(after) == len(before) - 1:
        for k in range(len(before)):
            if before[:k] + before[k + 1:] == after:
                return (before[k], "")
    return None


def table(name):
    lines = (HERE / name).read_text().splitlines()
    assert lines, f"{name} is empty"
    return lines[0].split("\t"), [line.split("\t") for line in lines[1:] if line]


def make_database():
    """make's rule and variable listing of the project, without running anything."""
    environment = {key: value for key, value in os.environ.items()
                   if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    result = subprocess.run(["make", "-pq", "-f", "Makefile"], cwd=ROOT, env=environment,
                            capture_output=True, text=True)
    assert "# Variables" in result.stdout, result.stderr
    return result.stdout


# Operator table

@pytest.mark.parametrize("line,expected,place", CASES)
def test_mutation(line, expected, place):
    assert draw.mutate(line) == expected


@pytest.mark.parametrize("line,expected,place", [case for case in CASES if case[1]])
def test_one_token_changed(line, expected, place):
    assert replaced(line, expected) in draw.OPERATORS


def test_every_operator_of_the_list_is_exercised():
    exercised = {replaced(line, expected) for line, expected, _ in CASES if expected}
    assert set(draw.OPERATORS) <= exercised


def test_mutants_build(tmp_path):
    # Every case and the draw's mutant of it, each in a module of its own
    modules = []
    for number, (line, _, place) in enumerate(CASES):
        for kind, text in (("old", line), ("new", draw.mutate(line))):
            if text is None or place is None:
                continue
            body = text if place == "module" else f"always @(posedge clk) begin\n    {text}\n  end"
            modules.append(f"module case_{number}_{kind};\n{DECLARATIONS}  {body}\nendmodule\n")
    source = tmp_path / "cases.v"
    source.write_text("\n".join(modules))
    result = subprocess.run(["slang", "--quiet", str(source)],
                            capture_output=True, text=True)
    assert result.returncode == 0, result.stdout + result.stderr


def test_rtl_mutants_are_well_formed():
    # Every line of the RTL that the draw could take keeps its other tokens
    # and the target of an assignment that starts it
    count = 0
    for path in sorted((ROOT / "rtl").rglob("*.v")):
        for number, text in enumerate(path.read_text().splitlines(), 1):
            if draw.SKIP.match(text):
                continue
            new = draw.mutate(text)
            if new is None:
                continue
            count += 1
            place = f"{path.relative_to(ROOT)}:{number}: {new.strip()}"
            assert replaced(text, new) in draw.OPERATORS, place
            target = re.match(r"\s*\w+\s*<=", draw.outside_brackets(text))
            if target:
                assert new[:target.end()] == text[:target.end()], place
    assert count > 1000


# Mutant table

def test_table_columns():
    header, rows = table("mutants.tsv")
    assert header == draw.HEADER.rstrip("\n").split("\t")
    assert rows
    for row in rows:
        assert len(row) == len(header), row[0]
        assert row[2] in ("control", "data"), row[0]
        assert row[5] != row[6], row[0]
    identifiers = [row[0] for row in rows]
    assert len(set(identifiers)) == len(identifiers)


def test_rows_match_the_tree():
    _, rows = table("mutants.tsv")
    for ident, unit, kind, name, number, old, new, test in rows:
        path = ROOT / name
        assert path.is_file(), f"{ident}: {name} is missing"
        lines = path.read_text().splitlines(keepends=True)
        assert run.locate(lines, int(number), old) == int(number) - 1, \
            f"{ident}: line {number} of {name} no longer reads as its old text"


def test_drawn_rows_follow_the_operator_table():
    _, rows = table("mutants.tsv")
    for row in rows:
        if row[0] not in HAND_WRITTEN:
            assert draw.mutate(row[5]) == row[6], row[0]


def test_rows_run_in_ci():
    database = make_database()
    units = next(line.split(":=", 1)[1].split() for line in database.splitlines()
                 if line.startswith("MUTANT_UNITS :="))
    _, rows = table("mutants.tsv")
    for row in rows:
        assert row[1] in units, f"{row[0]}: unit {row[1]} is not run by make mutants"
        assert f"\ntest-{row[7]}:" in database, f"{row[0]}: no rule test-{row[7]}"


def test_status_tables_name_rows():
    _, rows = table("mutants.tsv")
    identifiers = {row[0] for row in rows}
    for name in ("waived.tsv", "proved.tsv", "known.tsv"):
        header, entries = table(name)
        assert header[0] == "id"
        for entry in entries:
            assert entry[0] in identifiers, f"{name}: {entry[0]}"
            assert entry[-1].strip(), f"{name}: {entry[0]} has no reason"
    assert len(table("waived.tsv")[1]) <= 2


# Line lookup of the run script

def test_locate():
    lines = ["a;\n", "  b <= c;\n", "d;\n", "d;\n"]
    assert run.locate(lines, 2, "b <= c;") == 1
    assert run.locate(lines, 1, "b <= c;") == 1
    assert run.locate(lines, 9, "b <= c;") == 1
    assert run.locate(lines, 1, "d;") is None
    assert run.locate(lines, 3, "d;") == 2
    assert run.locate(lines, 2, "e;") is None
