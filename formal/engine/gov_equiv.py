#!/usr/bin/env python3
"""Prove a mutant of the governor equal to the governor where the engine reads it."""
import argparse
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
GOVERNOR = "rtl/engine/pud_ldpc_gov.v"
HARNESS = ROOT / "formal" / "engine" / "gov_equiv.sv"
DEFINES = ROOT / "rtl" / "include" / "pud_defs.vh"

# The regs run proves every register but the backstop time equal, and the use
# run takes that as given; the ports run compares every output in every
# cycle, and the caller says whether it must pass or fail
TASKS = {
    "regs": ("mode prove\n", "abc scorr; pdr", "-D GOV_EQUIV_REGS "),
    "use": ("mode prove\ndepth 4\n", "smtbmc yices", ""),
    "ports": ("mode bmc\ndepth 8\n", "smtbmc yices", "-D GOV_EQUIV_PORTS "),
}


def mutant_text(ident):
    rows = [line.split("\t") for line in TABLE.read_text().splitlines()[1:] if line]
    row = next((r for r in rows if r[0] == ident), None)
    if row is None or row[3] != GOVERNOR:
        raise SystemExit(f"{ident} is not a row on {GOVERNOR}")
    lines = (ROOT / GOVERNOR).read_text().splitlines(keepends=True)
    places = [k for k, text in enumerate(lines) if text.strip() == row[5]]
    index = int(row[4]) - 1
    if index >= len(lines) or lines[index].strip() != row[5]:
        if len(places) != 1:
            raise SystemExit(f"the line of {ident} is gone")
        index = places[0]
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row[6] + "\n"
    text = "".join(lines)
    if text.count("module pud_ldpc_gov #(") != 1:
        raise SystemExit("cannot rename the governor module")
    return text.replace("module pud_ldpc_gov #(", "module pud_ldpc_gov_mutant #(")


def run_task(out, task, small):
    options, engine, defines = TASKS[task]
    if small:
        defines += "-D PUD_SMALL "
    files = [DEFINES, ROOT / GOVERNOR, out / "pud_ldpc_gov_mutant.v", HARNESS]
    names = " ".join(f.name for f in files if f.suffix != ".vh")
    sby = out / f"{task}.sby"
    sby.write_text(
        f"[options]\n{options}\n[engines]\n{engine}\n\n[script]\n"
        f"read_slang -I. {defines}--top gov_equiv {names}\nprep -top gov_equiv\n\n"
        "[files]\n" + "".join(f"{f}\n" for f in files))
    result = subprocess.run(["sby", "-f", "-d", str(out / task), str(sby)],
                            capture_output=True, text=True)
    (out / f"{task}.log").write_text(result.stdout + result.stderr)
    done = [line for line in result.stdout.splitlines() if "DONE" in line]
    failed = [line for line in result.stdout.splitlines() if "failed assertion" in line
              or "Assert failed" in line]
    print(f"{task}: " + ("; ".join(done) if done else "no result"))
    for line in failed[:3]:
        print(f"{task}: {line.strip()}")
    if result.returncode != 0 and not any("DONE (FAIL" in line for line in done):
        return "error"
    if any("DONE (PASS" in line for line in done):
        return "pass"
    if any("DONE (FAIL" in line for line in done):
        return "fail"
    return "error"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--mutant", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--ports", choices=["equal", "differ"], default="equal",
                        help="what the run that compares every output in every cycle must show")
    parser.add_argument("--small", action="store_true", help="the small build's defines")
    args = parser.parse_args()
    out = Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)
    (out / "pud_ldpc_gov_mutant.v").write_text(mutant_text(args.mutant))
    results = {task: run_task(out, task, args.small) for task in TASKS}
    want = "pass" if args.ports == "equal" else "fail"
    if results["regs"] == "pass" and results["use"] == "pass" and results["ports"] == want:
        print(f"{args.mutant} proved equal where the engine reads the governor")
        return 0
    print(f"{args.mutant} not proved: " + ", ".join(f"{task} run {result}" for task, result in results.items())
          + f" (ports run wanted {want})")
    return 1


if __name__ == "__main__":
    sys.exit(main())
