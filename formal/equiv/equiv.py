#!/usr/bin/env python3
"""Prove a unit of this tree equal at its ports to the same unit of another commit, from reset."""
import argparse
import json
import re
import subprocess
import sys
import tarfile
import io
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
FOLDERS = {"cb_sched": "sched", "uci_demux": "ingest"}
PREFIX = "equiv_base_"


def file_list(tree, unit):
    """Sources of a unit in the order of its file list, common files first."""
    folder = FOLDERS.get(unit, unit)
    listed = [line.strip() for line in (tree / f"rtl/{folder}/{folder}.f").read_text().splitlines()]
    files = [tree / name for name in listed if name and not name.startswith(("+", "-", "//"))]
    models = sorted((tree / "dv/models").glob("*.v"))
    return models + [f for f in files if f.exists()]


def export_base(commit, out):
    """The base commit's rtl/ and macro models, with every module renamed."""
    data = subprocess.run(["git", "-C", str(ROOT), "archive", commit, "rtl", "dv/models"],
                          capture_output=True, check=True).stdout
    base = out / "base"
    with tarfile.open(fileobj=io.BytesIO(data)) as archive:
        archive.extractall(base)
    sources = list(base.rglob("*.v"))
    names = set()
    for path in sources:
        names.update(re.findall(r"^\s*module\s+(\w+)", path.read_text(), re.M))
    pattern = re.compile(r"\b(" + "|".join(sorted(names, key=len, reverse=True)) + r")\b")
    for path in sources:
        path.write_text(pattern.sub(lambda m: PREFIX + m.group(1), path.read_text()))
    return base


def yosys(script, log):
    result = subprocess.run(["yosys", "-q", "-l", str(log), "-p", script], capture_output=True, text=True)
    if result.returncode != 0:
        sys.stdout.write(result.stdout[-3000:] + result.stderr[-3000:])
        raise SystemExit(f"yosys failed, see {log}")


def read_cmd(tree, unit, top, defines):
    files = " ".join(str(f) for f in file_list(tree, unit))
    return f"read_slang {defines} -I {tree}/rtl/include --top {top} {files}"


def parse_vcd(path):
    """Values of every signal by step, as bit strings, keyed by dotted name."""
    codes, scope, values, step, trace = {}, [], {}, -1, {}
    for line in path.read_text().splitlines():
        words = line.split()
        if not words:
            continue
        if words[0] == "$scope":
            scope.append(words[2])
        elif words[0] == "$upscope":
            scope.pop()
        elif words[0] == "$var":
            codes.setdefault(words[3], []).append(".".join(scope + [words[4]]))
        elif words[0].startswith("#"):
            if step >= 0:
                trace[step] = dict(values)
            step = int(words[0][1:]) // 10
        elif words[0][0] in "b":
            for name in codes.get(words[1], []):
                values[name] = words[0][1:]
        elif words[0][0] in "01xz":
            for name in codes.get(words[0][1:], []):
                values[name] = words[0][0]
    trace[step] = dict(values)
    return trace


def explain(out, task, outputs):
    """Print the outputs that part in a counterexample, step by step, base against this tree."""
    vcds = sorted((out / task).glob("engine_*/trace.vcd"))
    if not vcds:
        return
    trace = parse_vcd(vcds[0])
    print(f"counterexample {vcds[0]}")
    for step in sorted(trace):
        values = trace[step]
        reset = next((v for k, v in values.items() if k.endswith("u_miter.in_rst_n")), "?")
        for port in outputs:
            gold = next((v for k, v in values.items() if k.endswith(f".gold.{port}")), None)
            gate = next((v for k, v in values.items() if k.endswith(f".gate.{port}")), None)
            if gold is not None and gate is not None and gold.lstrip("0") != gate.lstrip("0"):
                print(f"  step {step} rst_n={reset} {port}: base {gold} tree {gate}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--unit", required=True)
    parser.add_argument("--base", required=True, help="commit whose unit is the reference")
    parser.add_argument("--out", required=True)
    parser.add_argument("--depth", type=int, default=20, help="depth of the bounded check")
    parser.add_argument("--timeout", type=int, default=1800, help="seconds for each engine")
    parser.add_argument("--param", action="append", default=[], help="NAME=VALUE for both designs")
    parser.add_argument("--rev", help="commit or branch to check instead of this tree's files")
    parser.add_argument("--plant", help="FILE:LINE:OLD:NEW, a one-line change applied to a copy of the checked tree")
    args = parser.parse_args()
    out = Path(args.out).resolve()
    subprocess.run(["rm", "-rf", str(out)], check=True)
    out.mkdir(parents=True)
    base = export_base(args.base, out)
    tree = ROOT
    if args.rev or args.plant:
        tree = out / "new"
        data = subprocess.run(["git", "-C", str(ROOT), "archive", args.rev or "HEAD", "rtl", "dv/models"],
                              capture_output=True, check=True).stdout
        with tarfile.open(fileobj=io.BytesIO(data)) as archive:
            archive.extractall(tree)
    if args.plant:
        name, line, old, new = args.plant.split(":", 3)
        lines = (tree / name).read_text().splitlines(keepends=True)
        index = int(line) - 1
        if old not in lines[index]:
            raise SystemExit(f"{name}:{line} does not hold {old!r}")
        lines[index] = lines[index].replace(old, new, 1)
        (tree / name).write_text("".join(lines))
    top = f"pud_{args.unit}"
    defines = "-D PUD_FORMAL " + " ".join(f"-G {p}" for p in args.param)

    # Both designs, flattened, memories kept as arrays; the miter's trigger is any output apart.
    # Registers without a reset start at zero in both, since old and new ones do not pair.
    yosys("; ".join([
        read_cmd(base, args.unit, PREFIX + top, defines), "proc", "flatten", "design -stash base",
        read_cmd(tree, args.unit, top, defines), "proc", "flatten", f"write_json -noscopeinfo {out}/unit.json",
        f"design -copy-from base {PREFIX}{top}",
        f"miter -equiv -flatten {PREFIX}{top} {top} equiv_miter",
        "hierarchy -top equiv_miter", "setundef -zero -init", "opt_clean",
        f"write_rtlil {out}/miter.il", f"write_json {out}/miter.json"]), out / "miter.log")
    ports = json.loads((out / "miter.json").read_text())["modules"]["equiv_miter"]["ports"]
    inputs = [(name, len(p["bits"])) for name, p in ports.items() if p["direction"] == "input"]
    if ("in_clk", 1) not in inputs or ("in_rst_n", 1) not in inputs:
        raise SystemExit("the unit has no clk and rst_n inputs")

    # Reset is forced in the first cycle, whose outputs hang on the power-up state and go unchecked
    decls = "".join(f"    input wire [{w - 1}:0] {n},\n" for n, w in inputs if n != "in_clk")
    conns = ",\n".join(f"      .{n}({'in_rst_n & started' if n == 'in_rst_n' else n})" for n, _ in inputs)
    (out / "equiv_top.sv").write_text(
        "module equiv_top (\n" + decls + "    input wire in_clk,\n    output wire differ\n);\n"
        "  wire trigger;\n  reg started = 1'b0;\n\n  always @(posedge in_clk) started <= 1'b1;\n"
        "  assign differ = started & trigger;\n\n"
        "`ifdef FORMAL\n  always @* assert (!differ);\n`endif\n\n"
        f"  equiv_miter u_miter (\n{conns},\n      .trigger(trigger)\n  );\nendmodule\n")

    # Unbounded: signal correspondence and induction on the miter's AIG
    yosys("; ".join([
        f"read_rtlil {out}/miter.il", f"read_verilog {out}/equiv_top.sv", "hierarchy -top equiv_top",
        "proc", "flatten", "memory -nomap", "memory_map", "opt -fast", "setundef -zero -init", "async2sync",
        "techmap", "opt -fast -nodffe -nosdff", "dfflegalize -cell $_DFF_P_ 01", "abc -g AND", "opt_clean",
        f"write_aiger -zinit {out}/miter.aig"]), out / "aig.log")
    status = {}
    try:
        result = subprocess.run(["yosys-abc", "-c", f"read_aiger {out}/miter.aig; print_stats; dprove"],
                                capture_output=True, text=True, timeout=args.timeout, cwd=out)
        text = result.stdout + result.stderr
    except subprocess.TimeoutExpired:
        text = "timeout\n"
    (out / "prove.log").write_text(text)
    if "Networks are equivalent" in text:
        status["prove"] = "PASS"
    elif "NOT EQUIVALENT" in text.upper():
        status["prove"] = "FAIL"
    else:
        status["prove"] = "no answer"
    print(f"{args.unit} prove: {status['prove']}")
    if status["prove"] == "PASS":
        print(f"{args.unit} equal to {args.base} at every port from reset (unbounded)")
        return 0

    # Bounded check, which also gives the trace of a difference
    (out / "equiv.sby").write_text(
        f"[options]\nmode bmc\ndepth {args.depth}\nmulticlock off\n\n[engines]\nabc bmc3\n\n"
        "[script]\nread_rtlil miter.il\nread_verilog -formal equiv_top.sv\nprep -top equiv_top\n\n"
        f"[files]\n{out}/miter.il\n{out}/equiv_top.sv\n")
    try:
        result = subprocess.run(["sby", "-f", "-d", str(out / "bmc"), str(out / "equiv.sby")],
                                capture_output=True, text=True, timeout=args.timeout)
        text = result.stdout
    except subprocess.TimeoutExpired:
        text = "timeout\n"
    (out / "bmc.log").write_text(text)
    done = [line for line in text.splitlines() if "DONE" in line]
    status["bmc"] = done[-1].split("DONE")[1].strip() if done else "no result"
    print(f"{args.unit} bmc: {status['bmc']}")
    if status["prove"] != "FAIL" and status["bmc"].startswith("(PASS"):
        print(f"{args.unit} equal to {args.base} for {args.depth} cycles after reset only (bounded)")
        return 2
    modules = json.loads((out / "unit.json").read_text())["modules"]
    outputs = [n for n, p in modules[top]["ports"].items() if p["direction"] == "output"]
    if status["bmc"].startswith("(FAIL"):
        explain(out, "bmc", outputs)
    print(f"{args.unit} differs from {args.base} or no answer; trace in {out}")
    return 1


if __name__ == "__main__":
    sys.exit(main())
