#!/usr/bin/env python3
"""Prove a mutant of the HARQ combine equal to the combine from reset."""
import argparse
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
COMBINE = "rtl/harq/pud_harq_cmb.v"
SOURCES = ["rtl/common/pud_fifo.v", COMBINE]


def mutant_text(ident):
    rows = [line.split("\t") for line in TABLE.read_text().splitlines()[1:] if line]
    row = next((r for r in rows if r[0] == ident), None)
    if row is None or row[3] != COMBINE:
        raise SystemExit(f"{ident} is not a row on {COMBINE}")
    lines = (ROOT / COMBINE).read_text().splitlines(keepends=True)
    places = [k for k, text in enumerate(lines) if text.strip() == row[5]]
    index = int(row[4]) - 1
    if index >= len(lines) or lines[index].strip() != row[5]:
        if len(places) != 1:
            raise SystemExit(f"the line of {ident} is gone")
        index = places[0]
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row[6] + "\n"
    text = "".join(lines)
    if text.count("module pud_harq_cmb #(") != 1:
        raise SystemExit("cannot rename the combine module")
    return text.replace("module pud_harq_cmb #(", "module pud_harq_cmb_mutant #(")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--mutant", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    out = Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)
    (out / "pud_harq_cmb_mutant.v").write_text(mutant_text(args.mutant))
    files = [ROOT / "rtl/include/pud_defs.vh"] + [ROOT / s for s in SOURCES] + [
        out / "pud_harq_cmb_mutant.v", ROOT / "formal/harq/cmb_equiv.sv"]
    names = " ".join(f.name for f in files if f.suffix != ".vh")
    (out / "equiv.sby").write_text(
        "[options]\nmode prove\n\n[engines]\nabc pdr\n\n[script]\n"
        f"read_slang -D PUD_FORMAL --top harq_cmb_equiv {names}\nprep -top harq_cmb_equiv\n\n"
        "[files]\n" + "".join(f"{f}\n" for f in files))
    result = subprocess.run(["sby", "-f", "-d", str(out / "run"), str(out / "equiv.sby")],
                            capture_output=True, text=True)
    (out / "sby.log").write_text(result.stdout + result.stderr)
    done = [line for line in result.stdout.splitlines() if "DONE" in line]
    print("\n".join(done) if done else "no result")
    return 0 if result.returncode == 0 and any("DONE (PASS" in line for line in done) else 1


if __name__ == "__main__":
    sys.exit(main())
