#!/usr/bin/env python3
"""Check a unit of this tree equal at its ports to the same unit of another commit, from reset."""
import argparse
import io
import json
import re
import subprocess
import sys
import tarfile
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
PREFIX = "equiv_base_"
CUT = "equiv_cut"

# Folder of each unit whose file list is not named after it
FOLDERS = {"cb_sched": "sched", "uci_demux": "ingest", "uci_rr_fold": "uci_rr", "uci_rr_flush": "uci_rr"}
COMMON = {"fifo": ["rtl/common/pud_fifo.v"], "skid": ["rtl/common/pud_skid.v"]}

# The RAM wrapper with its array removed: writes and reads leave as outputs, qualified by
# their enables, and the read data comes from one input shared by both designs.
RAM_STUB = """module pud_ram_1r1w #(
    parameter DEPTH = 64,
    parameter WIDTH = 32,
    parameter MACRO = 0,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
);
  (* keep *) wire [ADDR_W+WIDTH:0] CUT_wr = wr_en ? {1'b1, wr_addr, wr_data} : 0;
  (* keep *) wire [ADDR_W:0] CUT_rd = rd_en ? {1'b1, rd_addr} : 0;
  (* keep *) wire [WIDTH-1:0] CUT_rd_data = 0;

  assign rd_data = CUT_rd_data;
endmodule
""".replace("CUT", CUT)


def file_list(tree, unit, cut):
    """Sources of a unit in the order of its file list, macro models first."""
    if unit in COMMON:
        files = [tree / name for name in COMMON[unit]]
    else:
        folder = FOLDERS.get(unit, unit)
        listed = [line.strip() for line in (tree / f"rtl/{folder}/{folder}.f").read_text().splitlines()]
        files = [tree / name for name in listed if name and not name.startswith(("+", "-", "//"))]
    models = [] if cut else sorted((tree / "dv/models").glob("*.v"))
    return models + [f for f in files if f.exists()]


def export(commit, where, rename):
    """A commit's rtl/ and macro models, with every module renamed if asked."""
    data = subprocess.run(["git", "-C", str(ROOT), "archive", commit, "rtl", "dv/models"],
                          capture_output=True, check=True).stdout
    with tarfile.open(fileobj=io.BytesIO(data)) as archive:
        archive.extractall(where)
    return where


def rename_modules(tree):
    sources = list(tree.rglob("*.v"))
    names = set()
    for path in sources:
        names.update(re.findall(r"^\s*module\s+(\w+)", path.read_text(), re.M))
    pattern = re.compile(r"\b(" + "|".join(sorted(names, key=len, reverse=True)) + r")\b")
    for path in sources:
        path.write_text(pattern.sub(lambda m: PREFIX + m.group(1), path.read_text()))


def yosys(script, log):
    result = subprocess.run(["yosys", "-q", "-l", str(log), "-p", script], capture_output=True, text=True)
    if result.returncode != 0:
        sys.stdout.write(result.stdout[-3000:] + result.stderr[-3000:])
        raise SystemExit(f"yosys failed, see {log}")


def load(tree, unit, top, defines, cut, paired=()):
    files = " ".join(str(f) for f in file_list(tree, unit, cut))
    steps = [f"read_slang {defines} -I {tree}/rtl/include --top {top} {files}", "proc", "flatten"]
    if cut:
        steps += [f"expose -input w:*.{CUT}_rd_data", f"expose w:*.{CUT}_wr w:*.{CUT}_rd"]
    for path in paired:
        # Brackets of generate names would read as a character class
        glob = path.replace("[", "?").replace("]", "?")
        steps += [f"expose -input w:{glob}.rd_data",
                  " ".join(f"expose w:{glob}.{port}" for port in ("wr_en", "wr_addr", "wr_data", "rd_en", "rd_addr"))]
    return steps


def ram_paths(tree, unit, top, defines, log):
    """Instance paths of every RAM wrapper in one design, found with the stub in place."""
    yosys("; ".join(load(tree, unit, top, defines, True)[:3] + [f"tee -o {log}.list select -list w:*.{CUT}_rd_data"]),
          log)
    names = Path(f"{log}.list").read_text().split()
    return {name.split("/", 1)[1][:-len(f".{CUT}_rd_data")] for name in names if "/" in name}


def qualifiers(outputs):
    """Valid output of each data output: the valid whose stem is the longest prefix of its name."""
    stems = {name[:-len("valid")]: name for name in outputs if name.endswith("valid")}
    result = {}
    for name in outputs:
        if name.endswith(("valid", "ready")) or CUT in name or "." in name:
            continue
        matches = [stem for stem in stems if stem and name.startswith(stem)]
        if matches:
            result[name] = stems[max(matches, key=len)]
    return result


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


def explain(out, outputs, inputs, qualify):
    """Print the inputs and the parting outputs of a counterexample, step by step."""
    trace = parse_vcd(out / "trace.vcd")
    print(f"counterexample {out / 'trace.vcd'}")

    def value(values, suffix):
        return next((v for k, v in values.items() if k.endswith(suffix)), None)

    for step in sorted(trace):
        values = trace[step]
        given = " ".join(f"{n}={value(values, 'equiv_top.' + n)}" for n, _ in inputs
                         if n != "in_clk" and value(values, "equiv_top." + n) not in (None, ""))
        print(f"  step {step} in: {given}")
        for port in outputs:
            gold = value(values, f"gold_{port}")
            gate = value(values, f"gate_{port}")
            if gold is not None and gate is not None and gold != gate:
                valid = qualify.get(port)
                held = valid and value(values, f"gold_{valid}") == "0" and value(values, f"gate_{valid}") == "0"
                print(f"  step {step} out {port}: base {gold} tree {gate}{' (valid low, not counted)' if held else ''}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--unit", required=True)
    parser.add_argument("--base", required=True, help="commit whose unit is the reference")
    parser.add_argument("--out", required=True)
    parser.add_argument("--depth", type=int, default=25, help="frames of the bounded check, reset included")
    parser.add_argument("--timeout", type=int, default=1800, help="seconds for each engine")
    parser.add_argument("--param", action="append", default=[], help="NAME=VALUE for both designs")
    parser.add_argument("--define", action="append", default=[], help="NAME or NAME=VALUE for both designs")
    parser.add_argument("--cut-ram", action="store_true", help="replace every RAM wrapper by shared free data")
    parser.add_argument("--cut-paired", action="store_true",
                        help="replace the RAM wrappers found at the same path in both designs by shared free data")
    parser.add_argument("--strict", action="store_true", help="compare data outputs while their valid is low too")
    parser.add_argument("--prove", action="store_true", help="try the unbounded proof first")
    parser.add_argument("--env", help="Verilog lines for the test harness that define wire env_ok, a legal input "
                        "in this cycle, over the in_* inputs and the base design's gold_* outputs")
    parser.add_argument("--rev", help="commit or branch to check instead of this tree's files")
    parser.add_argument("--plant", help="FILE:LINE:OLD:NEW, a one-line change applied to a copy of the checked tree")
    args = parser.parse_args()
    out = Path(args.out).resolve()
    subprocess.run(["rm", "-rf", str(out)], check=True)
    out.mkdir(parents=True)
    started = time.time()

    base = export(args.base, out / "base", True)
    tree = ROOT
    if args.rev or args.plant or args.cut_ram or args.cut_paired:
        tree = export(args.rev or "HEAD", out / "new", False)
    if args.plant:
        name, line, old, new = args.plant.split(":", 3)
        lines = (tree / name).read_text().splitlines(keepends=True)
        index = int(line) - 1
        if old not in lines[index]:
            raise SystemExit(f"{name}:{line} does not hold {old!r}")
        lines[index] = lines[index].replace(old, new, 1)
        (tree / name).write_text("".join(lines))
    top = f"pud_{args.unit}"
    defines = " ".join([f"-D {d}" for d in ["PUD_FORMAL"] + args.define] + [f"-G {p}" for p in args.param])
    paired = []
    if args.cut_paired:
        for where, name in ((base, "stub_base"), (tree, "stub_new")):
            export(args.base if where is base else (args.rev or "HEAD"), out / name, False)
            (out / name / "rtl/common/pud_ram_1r1w.v").write_text(RAM_STUB)
        found = [ram_paths(out / name, args.unit, top, defines, out / f"{name}.log") for name in ("stub_base", "stub_new")]
        paired = sorted(found[0] & found[1])
        print(f"RAMs cut, at the same path in both: {' '.join(paired) or 'none'}")
        print(f"RAMs kept as arrays: {' '.join(sorted(found[0] ^ found[1])) or 'none'}")
    if args.cut_ram:
        for where in (base, tree):
            (where / "rtl/common/pud_ram_1r1w.v").write_text(RAM_STUB)
    rename_modules(base)

    # Both designs flattened, memories kept as arrays, every output of both brought out.
    # Registers without a reset start at zero in both, since old and new ones do not pair.
    yosys("; ".join(
        load(base, args.unit, PREFIX + top, defines, args.cut_ram, paired) + ["design -stash base"] +
        load(tree, args.unit, top, defines, args.cut_ram, paired) + [
            f"write_json -noscopeinfo {out}/unit.json", f"design -copy-from base {PREFIX}{top}",
            f"miter -equiv -flatten -make_outputs {PREFIX}{top} {top} equiv_miter",
            "hierarchy -top equiv_miter", "setundef -zero -init", "opt_clean",
            f"write_rtlil {out}/miter.il", f"write_json {out}/miter.json"]), out / "miter.log")
    ports = json.loads((out / "miter.json").read_text())["modules"]["equiv_miter"]["ports"]
    inputs = [(name, len(p["bits"])) for name, p in ports.items() if p["direction"] == "input"]
    outputs = {name[len("gold_"):]: len(p["bits"]) for name, p in ports.items() if name.startswith("gold_")}
    if ("in_clk", 1) not in inputs or ("in_rst_n", 1) not in inputs:
        raise SystemExit("the unit has no clk and rst_n inputs")
    qualify = {} if args.strict else qualifiers(list(outputs))
    for path in paired:
        qualify.update({f"{path}.wr_addr": f"{path}.wr_en", f"{path}.wr_data": f"{path}.wr_en",
                        f"{path}.rd_addr": f"{path}.rd_en"})
    cut = sorted(name for name in outputs if CUT in name or any(name.startswith(path + ".") for path in paired))
    print(f"{args.unit}: {len(outputs) - len(cut)} outputs, {len(cut)} cut RAM ports, "
          f"{len(qualify)} compared only while valid")
    for name, valid in sorted(qualify.items()):
        print(f"  {name} while {valid}")

    # Reset is forced in the first cycle, whose outputs hang on the power-up state and go unchecked.
    # A data output is compared while its valid is high in either design.
    def esc(name):
        return "\\" + name + " " if re.search(r"[^\w]", name) else name

    decls = "".join(f"    input wire [{w - 1}:0] {esc(n)},\n" for n, w in inputs if n != "in_clk")
    conns = ",\n".join([f"      .{esc(n)}({'in_rst_n & started' if n == 'in_rst_n' else esc(n)})"
                        for n, _ in inputs] +
                       [f"      .{esc(k + n)}({esc(k + n)})" for n in outputs for k in ("gold_", "gate_")])
    wires = "".join(f"  wire [{w - 1}:0] {esc(k + n)};\n" for n, w in outputs.items() for k in ("gold_", "gate_"))
    terms = []
    for n in outputs:
        term = f"({esc('gold_' + n)} != {esc('gate_' + n)})"
        if n in qualify:
            term = f"(({esc('gold_' + qualify[n])} | {esc('gate_' + qualify[n])}) & {term})"
        terms.append(term)
    # Inputs outside the unit's contract stop the comparison for the rest of the trace
    environment = "  wire legal = 1'b1;\n"
    if args.env:
        environment = (Path(args.env).read_text() + "  reg held = 1'b1;\n  wire legal = held & env_ok;\n\n"
                       "  always @(posedge in_clk) held <= legal;\n")
    (out / "equiv_top.sv").write_text(
        "module equiv_top (\n" + decls + "    input wire in_clk,\n    output wire differ\n);\n" + wires +
        "  wire trigger;\n  reg started = 1'b0;\n\n  always @(posedge in_clk) started <= 1'b1;\n"
        "  assign trigger = " + " |\n      ".join(terms) + ";\n" + environment +
        "  assign differ = started & trigger & legal;\n\n"
        "`ifdef FORMAL\n  always @* assert (!differ);\n`endif\n\n"
        f"  equiv_miter u_miter (\n{conns},\n      .trigger()\n  );\nendmodule\n")

    gates = [
        f"read_rtlil {out}/miter.il", f"read_verilog {out}/equiv_top.sv", "hierarchy -top equiv_top",
        "proc", "flatten", "memory -nomap", "memory_map", "opt -fast", "setundef -zero -init", "async2sync",
        "techmap", "opt -fast -nodffe -nosdff", "dfflegalize -cell $_DFF_P_ 01", "abc -g AND", "opt_clean"]
    yosys("; ".join(gates + [f"write_aiger -zinit -map {out}/miter.map {out}/miter.aig"]), out / "aig.log")

    def abc(command, log):
        begin = time.time()
        with open(out / log, "w") as stream:
            try:
                subprocess.run(["yosys-abc", "-c", f"read_aiger {out}/miter.aig; print_stats; {command}"],
                               stdout=stream, stderr=subprocess.STDOUT, timeout=args.timeout + 60, cwd=out)
            except subprocess.TimeoutExpired:
                stream.write("timeout\n")
        return (out / log).read_text(), time.time() - begin

    # Unbounded: signal correspondence and induction, then property directed reachability
    if args.prove:
        text, spent = abc(f"dprove -T {args.timeout}", "prove.log")
        if "Networks are equivalent" in text:
            print(f"{args.unit} prove: PASS, unbounded, {spent:.0f} s")
            return 0
        if "NOT EQUIVALENT" in text.upper():
            print(f"{args.unit} prove: FAIL")
        else:
            text, spent = abc(f"pdr -T {args.timeout}", "pdr.log")
            if re.search(r"Property proved|UNSAT", text):
                print(f"{args.unit} pdr: PASS, unbounded, {spent:.0f} s")
                return 0
            print(f"{args.unit} prove: no answer")

    # Bounded check; frame 0 is the reset cycle
    text, spent = abc(f"bmc3 -F {args.depth} -T {args.timeout} -v; write_cex -a {out}/cex.aiw", "bmc.log")
    frames = [int(m) for m in re.findall(r"^\s*(\d+)\s*\+", text, re.M)]
    asserted = re.search(r"was asserted in frame (\d+)", text)
    if asserted is None and re.search(rf"No output asserted in {args.depth} frames", text):
        print(f"{args.unit} bmc: PASS, {args.depth - 1} cycles after reset, {spent:.0f} s")
        return 2
    if asserted is None:
        reached = re.findall(r"[Rr]eached .*?frame (\d+)|No output asserted in (\d+) frames", text)
        print(f"{args.unit} bmc: no answer, {text.strip().splitlines()[-1] if text.strip() else ''}, "
              f"last frame {max(frames) if frames else '?'}, {spent:.0f} s")
        return 1

    # A difference: replay the witness on the gates, then its inputs on the RTL for named outputs
    frame = int(asserted.group(1))
    print(f"{args.unit} bmc: FAIL in frame {frame}, {spent:.0f} s")
    yosys("; ".join(gates + [f"sim -clock in_clk -r {out}/cex.aiw -map {out}/miter.map -vcd {out}/gates.vcd "
                             f"-n {frame + 1}"]), out / "replay_gates.log")
    yosys("; ".join([f"read_rtlil {out}/miter.il", f"read_verilog {out}/equiv_top.sv", "hierarchy -top equiv_top",
                     "proc", "flatten", "memory_map", "opt_clean",
                     f"sim -clock in_clk -r {out}/gates.vcd -scope equiv_top -vcd {out}/trace.vcd -n {frame + 1}"]),
          out / "replay_rtl.log")
    explain(out, list(outputs), inputs, qualify)
    print(f"{args.unit} differs from {args.base}; trace in {out}, {time.time() - started:.0f} s in all")
    return 1


if __name__ == "__main__":
    sys.exit(main())
