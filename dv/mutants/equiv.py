#!/usr/bin/env python3
"""Prove a surviving mutant equivalent to the original module, and mark its row.

The default proof is eqy, which matches the two designs register by register. A
mutant that only changes a register's reset value is not equivalent register by
register, so --miter proves instead that both modules, reset together and fed the
same inputs, give the same outputs in every cycle (SymbiYosys, PDR, unbounded).
A payload output (x_rdata) is compared only while the valid of its channel
(x_rvalid) is high, and the valid itself in every cycle. With --top the miter
compares an enclosing module instead, each copy flattened with the mutated
file and the --extra files below it, so that inputs the enclosing module
never drives that way do not count as a difference.
"""

import argparse
import json
import os
import pathlib
import subprocess
import sys

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[1]
sys.path.insert(0, str(HERE))
sys.dont_write_bytecode = True
from draw import read_table, write_table  # noqa: E402

JOB = """[gold]
read_verilog -I {inc} gold.v {extra}
prep -top {top}

[gate]
read_verilog -I {inc} gate.v {extra}
prep -top {top}

[strategy sby]
use sby
depth {depth}
engine smtbmc bitwuzla
"""


MITER_SBY = """[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -sv -I {inc} {sources} gold.v gate.v equiv_top.sv
prep -flatten -top equiv_top
async2sync
memory_map
opt -full
techmap
setundef -undriven -anyseq
setundef -zero
opt_clean

[files]
{files}
"""


def ports_of(work, top, inc, extra):
    """Name, direction and width of every port of ``top``, read by yosys."""
    script = f"read_verilog -I {inc} {' '.join(extra)} gold_src.v; hierarchy -top {top}; proc; write_json ports.json"
    subprocess.run(["yosys", "-q", "-p", script], cwd=work, check=True)
    module = json.loads((work / "ports.json").read_text())["modules"][top]
    return [(name, info["direction"], len(info["bits"])) for name, info in module["ports"].items()]


def write_miter(work, top, ports, result_valid=None, quiet=(), quiet_cycles=0):
    """A wrapper that resets both copies in its first cycle and asserts equal outputs after it.

    The inputs named in ``quiet`` are assumed low in the reset cycles and the first ``quiet_cycles``
    cycles after every reset.
    """
    inputs = [p for p in ports if p[1] == "input"]
    outputs = [p for p in ports if p[1] == "output"]
    lines = ["module equiv_top ("]
    lines.append(",\n".join(f"    input wire [{w - 1}:0] {n}" for n, _, w in inputs))
    lines.append(");")
    lines.append("  reg started = 1'b0;")
    lines.append("  always @(posedge clk) started <= 1'b1;")
    lines.append("  wire rst_n_both = started & rst_n;")
    if quiet:
        lines.append("  reg [7:0] since_reset = 8'd0;")
        lines.append("  always @(posedge clk) since_reset <= !rst_n_both ? 8'd0 :")
        lines.append("    (since_reset == 8'hff) ? since_reset : since_reset + 8'd1;")
        lines.append("  always @(*) begin")
        for name in quiet:
            lines.append(f"    if (!rst_n_both || since_reset < 8'd{quiet_cycles}) assume ({name} == 0);")
        lines.append("  end")
    for name, _, width in outputs:
        lines.append(f"  wire [{width - 1}:0] gold_{name};")
        lines.append(f"  wire [{width - 1}:0] gate_{name};")
    for copy in ("gold", "gate"):
        conns = [f".{n}({'rst_n_both' if n == 'rst_n' else n})" for n, _, _ in inputs]
        conns += [f".{n}({copy}_{n})" for n, _, _ in outputs]
        lines.append(f"  {top}_{copy} u_{copy} (" + ", ".join(conns) + ");")
    # a payload output is compared only while its channel's valid is high in both copies
    names = {name for name, _, _ in outputs}
    lines.append("  always @(*) if (started) begin")
    for name, _, _ in outputs:
        stems = [(v[:-len("valid")], v) for v in names if v.endswith("valid") and v != name]
        matches = [(len(stem), v) for stem, v in stems if stem and name.startswith(stem)]
        valid = max(matches)[1] if matches else None
        if result_valid and name != result_valid:
            valid = result_valid
        guard = f"gold_{valid} && " if valid else ""
        lines.append(f"    if ({guard}1'b1) assert (gold_{name} == gate_{name});")
    lines.append("  end")
    lines.append("endmodule")
    (work / "equiv_top.sv").write_text("\n".join(lines) + "\n")


def flatten(work, top, inc, extra):
    """Each copy of ``top`` flattened into one module named after the copy."""
    for copy in ("gold", "gate"):
        script = (f"read_verilog -I {inc} {' '.join(extra)} {copy}_src.v; prep -flatten -top {top}; "
                  f"rename {top} {top}_{copy}; write_verilog -noattr {copy}.v")
        subprocess.run(["yosys", "-q", "-p", script], cwd=work, check=True)


def prove_miter(work, top, inc, extra, result_valid=None, enclosing=None, quiet=(), quiet_cycles=0):
    ports = ports_of(work, enclosing or top, inc, extra)
    if enclosing:
        flatten(work, enclosing, inc, extra)
        top, extra = enclosing, []
    else:
        for copy in ("gold", "gate"):
            text = (work / f"{copy}_src.v").read_text().replace(f"module {top} ", f"module {top}_{copy} ", 1)
            (work / f"{copy}.v").write_text(text)
    write_miter(work, top, ports, result_valid, quiet, quiet_cycles)
    files = "\n".join([str(work / n) for n in ("gold.v", "gate.v", "equiv_top.sv")] + extra)
    sources = " ".join(pathlib.Path(e).name for e in extra)
    (work / "miter.sby").write_text(MITER_SBY.format(inc=inc, sources=sources, files=files))
    result = subprocess.run(["sby", "-f", "-d", str(work / "miter"), str(work / "miter.sby")],
                            cwd=work, env={**os.environ, "TMPDIR": "/tmp"})
    return result.returncode == 0


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("row", help="mutant id, e.g. M06")
    parser.add_argument("--extra", nargs="*", default=[], help="further RTL files the module needs")
    parser.add_argument("--depth", type=int, default=10)
    parser.add_argument("--miter", action="store_true", help="prove equal outputs from a common reset")
    parser.add_argument("--result-valid", help="with --miter: an output that qualifies every other one")
    parser.add_argument("--top", help="with --miter: compare this enclosing module, built from --extra")
    parser.add_argument("--quiet", nargs="*", default=[],
                        help="with --miter: inputs assumed low in reset and for --quiet-cycles after it")
    parser.add_argument("--quiet-cycles", type=int, default=0)
    parser.add_argument("--build", type=pathlib.Path, default=pathlib.Path("/tmp/els_equiv"))
    args = parser.parse_args()

    table = HERE / "mutants.tsv"
    rows = read_table(table)
    row = next(r for r in rows if r["id"] == args.row)
    source = ROOT / row["file"]
    lines = source.read_text().split("\n")
    index = int(row["line"]) - 1
    if lines[index].strip() != row["old"].strip():
        print(f"{args.row}: line {row['line']} no longer holds the old text")
        return 1
    work = (args.build / args.row).resolve()
    work.mkdir(parents=True, exist_ok=True)
    (work / "gold.v").write_text("\n".join(lines))
    (work / "gold_src.v").write_text("\n".join(lines))
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"].strip()
    (work / "gate.v").write_text("\n".join(lines))
    (work / "gate_src.v").write_text("\n".join(lines))
    top = source.stem
    if args.miter:
        extra_paths = [str((ROOT / e).resolve()) for e in args.extra]
        if not prove_miter(work, top, ROOT / "rtl" / "include", extra_paths, args.result_valid, args.top,
                           args.quiet, args.quiet_cycles):
            print(f"{args.row}: not proved equivalent")
            return 1
        row["status"] = "equivalent"
        write_table(table, rows)
        print(f"{args.row}: proved equivalent from a common reset, row marked")
        return 0
    extra = " ".join(str((ROOT / e).resolve()) for e in args.extra)
    (work / "job.eqy").write_text(JOB.format(inc=ROOT / "rtl" / "include", extra=extra, top=top,
                                             depth=args.depth))
    result = subprocess.run(["eqy", "-f", "-d", str(work / "run"), str(work / "job.eqy")],
                            cwd=work, env={**__import__("os").environ, "TMPDIR": "/tmp"})
    if result.returncode != 0:
        print(f"{args.row}: not proved equivalent")
        return 1
    row["status"] = "equivalent"
    write_table(table, rows)
    print(f"{args.row}: proved equivalent, row marked")
    return 0


if __name__ == "__main__":
    sys.exit(main())
