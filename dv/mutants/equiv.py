#!/usr/bin/env python3
"""Prove a surviving mutant equivalent to the original module with eqy, and mark its row."""

import argparse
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


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("row", help="mutant id, e.g. M06")
    parser.add_argument("--extra", nargs="*", default=[], help="further RTL files the module needs")
    parser.add_argument("--depth", type=int, default=10)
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
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"].strip()
    (work / "gate.v").write_text("\n".join(lines))
    top = source.stem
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
