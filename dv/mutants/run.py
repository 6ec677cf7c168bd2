#!/usr/bin/env python3
"""Run the mutants of mutants.tsv, each on its own copy of the tree, and record the outcome.

A row whose line has moved follows the same text to its new file and line
first, keeping its status (see draw.py). Statuses: killed (the test failed, a watchdog time-out included), survived,
nobuild (the mutated RTL does not elaborate, not a kill), gone (the line no
longer holds the old text), error (the simulation ended without results),
timeout (wall-clock limit of this script, not a kill), nobaseline (the test
fails on the unmutated tree, so the mutant cannot be judged).
"""

import argparse
import concurrent.futures
import os
import pathlib
import shutil
import subprocess
import sys
import xml.etree.ElementTree as ET

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[1]
sys.path.insert(0, str(HERE))
sys.dont_write_bytecode = True
from draw import follow, read_filelist, read_table, write_table  # noqa: E402

SKIP = shutil.ignore_patterns(".git", "build", "__pycache__", "sim_build", "*.pyc", "results.xml")


def copy_tree(dest):
    if dest.exists():
        shutil.rmtree(dest)
    shutil.copytree(ROOT, dest, ignore=SKIP, symlinks=True)


def elaborates(tree, log):
    """True when the design list of ``tree`` elaborates without error."""
    flist = tree / "rtl" / "els_psramc.f"
    with open(log, "w") as stream:
        result = subprocess.run(["slang", "-q", "-F", str(flist), "--top", "els_psramc"],
                                cwd=tree, stdout=stream, stderr=subprocess.STDOUT)
    return result.returncode == 0


def run_test(tree, test, out, seed, limit):
    """'pass', 'fail', 'error' or 'timeout' for one make test in ``tree``."""
    out.mkdir(parents=True, exist_ok=True)
    env = dict(os.environ, TMPDIR="/tmp")
    try:
        with open(out / "make.log", "w") as stream:
            subprocess.run(["make", "-C", str(tree), f"test-{test}", f"BUILD={out}", f"SEED={seed}"],
                           stdout=stream, stderr=subprocess.STDOUT, env=env, timeout=limit)
    except subprocess.TimeoutExpired:
        return "timeout"
    results = out / "test" / test / "results.xml"
    try:
        cases = ET.parse(results).getroot().findall(".//testcase")
    except (OSError, ET.ParseError):
        return "error"
    if not cases:
        return "error"
    failed = any(case.find(tag) is not None for case in cases for tag in ("failure", "error"))
    # a checker assertion shows only in the simulator's exit status
    status = out / "test" / test / "sim.status"
    if status.exists() and status.read_text().strip() != "0":
        failed = True
    return "fail" if failed else "pass"


def apply(tree, row):
    """Replace the row's line in ``tree``; False when the line is gone."""
    path = tree / row["file"]
    if not path.exists():
        return False
    lines = path.read_text().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"].strip():
        return False
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"].strip()
    path.write_text("\n".join(lines))
    return True


def baseline(test, build, seed, limit):
    tree = build / "baseline" / test / "tree"
    copy_tree(tree)
    return run_test(tree, test, build / "baseline" / test / "out", seed, limit)


def judge(row, build, seed, limit, keep, check_elab):
    work = build / row["id"]
    tree = work / "tree"
    copy_tree(tree)
    try:
        if not apply(tree, row):
            return "gone"
        if check_elab and not elaborates(tree, work / "elab.log"):
            return "nobuild"
        outcome = run_test(tree, row["test"], work / "out", seed, limit)
        return {"fail": "killed", "pass": "survived"}.get(outcome, outcome)
    finally:
        if not keep:
            shutil.rmtree(tree, ignore_errors=True)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--table", type=pathlib.Path, default=HERE / "mutants.tsv")
    parser.add_argument("--build", type=pathlib.Path,
                        default=pathlib.Path(os.environ.get("BUILD", "/tmp/els_build")) / "mutants")
    parser.add_argument("--ids", nargs="*", help="rows to run (default: every row not yet judged)")
    parser.add_argument("--all", action="store_true", help="run every row again")
    parser.add_argument("--seed", default="1")
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=1800, help="seconds per test run")
    parser.add_argument("--keep", action="store_true", help="keep each mutated tree")
    args = parser.parse_args()

    rows = read_table(args.table)
    design = [p for p in read_filelist(ROOT / "rtl" / "els_psramc.f") if p.suffix == ".v"]
    moved = follow(rows, design)
    for row in moved:
        print(f"{row['id']} follows its line to {row['file']}:{row['line']}")
    if moved:
        write_table(args.table, rows)
    if args.ids:
        todo = [row for row in rows if row["id"] in args.ids]
    elif args.all:
        # rows proved equivalent or waived with a reason keep their verdict
        todo = [row for row in rows if row["status"] not in ("equivalent", "waived")]
    else:
        todo = [row for row in rows if row["status"] in ("drawn", "error", "timeout", "nobaseline")]
    if not todo:
        print("no mutants to run")
        return 0
    build = args.build.resolve()
    build.mkdir(parents=True, exist_ok=True)
    jobs = max(1, args.jobs)

    # a mutant is judged only against a test that passes on the unmutated tree
    copy_tree(build / "baseline" / "elab")
    check_elab = elaborates(build / "baseline" / "elab", build / "baseline" / "elab.log")
    if not check_elab:
        print("the unmutated design does not elaborate, so build errors show as errors")
    tests = sorted({row["test"] for row in todo})
    with concurrent.futures.ThreadPoolExecutor(jobs) as pool:
        base = dict(zip(tests, pool.map(lambda t: baseline(t, build, args.seed, args.timeout), tests)))
    for test, outcome in base.items():
        print(f"baseline {test}: {outcome}")

    def one(row):
        if base[row["test"]] != "pass":
            return row, "nobaseline"
        return row, judge(row, build, args.seed, args.timeout, args.keep, check_elab)

    with concurrent.futures.ThreadPoolExecutor(jobs) as pool:
        for row, status in pool.map(one, todo):
            row["status"] = status
            print(f"{row['id']} {row['unit']:10s} {row['file']}:{row['line']} {row['test']}: {status}")
            write_table(args.table, rows)

    counts = {}
    for row in rows:
        counts[row["status"]] = counts.get(row["status"], 0) + 1
    print(", ".join(f"{count} {status}" for status, count in sorted(counts.items())))
    return 1 if counts.get("survived") else 0


if __name__ == "__main__":
    sys.exit(main())
