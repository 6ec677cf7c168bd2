#!/usr/bin/env python3
"""Run the mutants of mutants.tsv, each on its own copy of the tree, and record the outcome.

A row whose line has moved follows the same text to its new file and line
first, keeping its status (see draw.py). Statuses: killed (the test failed, a watchdog time-out included), survived,
nobuild (the mutated RTL does not elaborate, not a kill), gone (the line no
longer holds the old text), error (the simulation ended without results),
timeout (wall-clock limit of this script, not a kill), nobaseline (the test
fails on the unmutated tree, so the mutant cannot be judged).

A row's test is a make test (NAME) or one case of it (NAME.CASE). A run stops
at its first failing case or its first simulator error (STOP_AT_ERROR=1),
since one failure decides the verdict.
"""

import argparse
import concurrent.futures
import os
import pathlib
import re
import select
import shutil
import subprocess
import sys
import threading
import time
import xml.etree.ElementTree as ET

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[1]
sys.path.insert(0, str(HERE))
sys.dont_write_bytecode = True
from draw import follow, read_filelist, read_table, write_table  # noqa: E402
from tree_id import tree_id  # noqa: E402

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


def known_failures():
    """Cases of dv/known_failures.txt, which fail on the design itself and so judge no mutant."""
    known = set()
    for line in (ROOT / "dv" / "known_failures.txt").read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            known.add(line.split()[0])
    return known


KNOWN = known_failures()


def results_of(folder, case=""):
    """'pass', 'fail' or 'error' from the results of one test run, and its seconds of test time."""
    try:
        cases = ET.parse(folder / "results.xml").getroot().findall(".//testcase")
    except (OSError, ET.ParseError):
        return "error", 0.0
    cases = [c for c in cases if f"{folder.name}.{c.get('name')}" not in KNOWN]
    if case:
        cases = [c for c in cases if c.get("name") == case]
    if not cases:
        return "error", 0.0
    seconds = sum(float(c.get("time", 0)) for c in cases)
    failed = any(c.find(tag) is not None for c in cases for tag in ("failure", "error"))
    # a checker assertion shows only in the simulator's exit status
    status = folder / "sim.status"
    if status.exists() and status.read_text().strip() != "0":
        failed = True
    return ("fail" if failed else "pass"), seconds


def run_test(tree, test, out, seed, limit):
    """'pass', 'fail', 'error' or 'timeout' for one make test or case in ``tree``, and its test time."""
    name, _, case = test.partition(".")
    out.mkdir(parents=True, exist_ok=True)
    env = {k: v for k, v in os.environ.items() if k not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    env.update(TMPDIR="/tmp", COCOTB_MAX_FAILURES="1", ELS_TREE_ID="")
    skipped = [key.partition(".")[2] for key in KNOWN if key.partition(".")[0] == name]
    if case:
        env["COCOTB_TEST_FILTER"] = rf"\.{case}$"
    elif skipped:
        # a known failure would end the run at its first case, so it is left out
        env["COCOTB_TEST_FILTER"] = r"^(?!.*\.(?:" + "|".join(map(re.escape, skipped)) + r")$)"
    try:
        with open(out / "make.log", "w") as stream:
            command = ["make", "-C", str(tree), f"test-{name}", f"BUILD={out}", f"SEED={seed}", "STOP_AT_ERROR=1"]
            subprocess.run(command, stdout=stream, stderr=subprocess.STDOUT, env=env, timeout=limit)
    except subprocess.TimeoutExpired:
        return "timeout", 0.0
    outcome, seconds = results_of(out / "test" / name)
    if case and outcome != "error" and results_of(out / "test" / name, case)[0] == "error":
        return "error", 0.0
    return outcome, seconds


def reused(test, folder, seed, tree):
    """make test's verdict and test time for ``test``, or None unless it ran on this seed and tree.

    A case of a test always runs its own baseline, because make test ran it among the others.
    """
    if folder is None or "." in test:
        return None
    verdict = folder / f"{test}.verdict"
    stamp = folder / test / "run.id"
    if not verdict.exists() or not stamp.exists():
        return None
    if stamp.read_text().split() != [f"seed={seed}", f"tree={tree}"]:
        return None
    # the verdict is written after the stamp of the same run
    if verdict.stat().st_mtime < stamp.stat().st_mtime:
        return None
    outcome, seconds = results_of(folder / test)
    if outcome == "error" or outcome != verdict.read_text().strip():
        return None
    return outcome, seconds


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


class Slots:
    """Job slots: the one make gave this script, and tokens of make's jobserver when there is one.

    Without a jobserver only --jobs limits the runs. A token goes back exactly as it was read.
    """

    def __init__(self):
        self.lock = threading.Lock()
        self.own_free = True
        self.reader = self.writer = None
        flags = os.environ.get("MAKEFLAGS", "")
        fifo = re.search(r"--jobserver-auth=fifo:(\S+)", flags)
        pipe = re.search(r"--jobserver-auth=(\d+),(\d+)", flags)
        try:
            if fifo:
                self.reader = self.writer = os.open(fifo.group(1), os.O_RDWR | os.O_NONBLOCK)
            elif pipe:
                self.reader, self.writer = int(pipe.group(1)), int(pipe.group(2))
                os.fstat(self.reader)
                os.fstat(self.writer)
        except OSError:
            self.reader = self.writer = None

    def _take_own(self):
        with self.lock:
            if self.own_free:
                self.own_free = False
                return True
            return False

    def acquire(self):
        if self._take_own():
            return "own"
        if self.reader is None:
            return "free"
        # wait for a token, or for this script's own slot to come free
        while True:
            ready, _, _ = select.select([self.reader], [], [], 0.5)
            if ready:
                try:
                    token = os.read(self.reader, 1)
                    if token:
                        return token
                except BlockingIOError:
                    pass
            if self._take_own():
                return "own"

    def release(self, token):
        if token == "own":
            with self.lock:
                self.own_free = True
        elif token != "free":
            os.write(self.writer, token)


def baseline(test, build, seed, limit):
    tree = build / "baseline" / test / "tree"
    copy_tree(tree)
    try:
        return run_test(tree, test, build / "baseline" / test / "out", seed, limit)
    finally:
        shutil.rmtree(tree, ignore_errors=True)


def judge(row, build, seed, limit, keep, check_elab):
    work = build / row["id"]
    tree = work / "tree"
    copy_tree(tree)
    try:
        if not apply(tree, row):
            return "gone"
        if check_elab and not elaborates(tree, work / "elab.log"):
            return "nobuild"
        outcome, _ = run_test(tree, row["test"], work / "out", seed, limit)
        return {"fail": "killed", "pass": "survived"}.get(outcome, outcome)
    finally:
        if not keep:
            shutil.rmtree(tree, ignore_errors=True)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--table", type=pathlib.Path, default=HERE / "mutants.tsv")
    parser.add_argument("--build", type=pathlib.Path,
                        default=pathlib.Path(os.environ.get("BUILD", "/tmp/els_build")) / "mutants")
    parser.add_argument("--tests", type=pathlib.Path,
                        help="make test's result folder, whose verdicts serve as baselines")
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
    slots = Slots()

    def in_slot(task, *task_args):
        token = slots.acquire()
        try:
            return task(*task_args)
        finally:
            slots.release(token)

    # a mutant is judged only against a test that passes on the unmutated tree
    copy_tree(build / "baseline" / "elab")
    check_elab = elaborates(build / "baseline" / "elab", build / "baseline" / "elab.log")
    shutil.rmtree(build / "baseline" / "elab", ignore_errors=True)
    if not check_elab:
        print("the unmutated design does not elaborate, so build errors show as errors")
    tests = sorted({row["test"] for row in todo})
    tree = tree_id()
    base = {}
    for test in tests:
        found = reused(test, args.tests, args.seed, tree)
        if found:
            base[test] = found
            print(f"baseline {test}: {found[0]} (make test, {found[1]:.0f} s)")
    missing = [t for t in tests if t not in base]
    with concurrent.futures.ThreadPoolExecutor(max(1, args.jobs)) as pool:
        runs = pool.map(lambda t: in_slot(baseline, t, build, args.seed, args.timeout), missing)
        for test, found in zip(missing, runs):
            base[test] = found
            print(f"baseline {test}: {found[0]} ({found[1]:.0f} s)")

    # longest first: a row's time from its last run in this folder, else its test's time
    def expected(row):
        record = build / row["id"] / "seconds"
        if record.exists():
            return float(record.read_text())
        return base[row["test"]][1]

    todo.sort(key=lambda row: (-expected(row), row["id"]))

    def one(row):
        if base[row["test"]][0] != "pass":
            return row, "nobaseline", 0.0
        started = time.monotonic()
        status = judge(row, build, args.seed, args.timeout, args.keep, check_elab)
        seconds = time.monotonic() - started
        (build / row["id"]).mkdir(parents=True, exist_ok=True)
        (build / row["id"] / "seconds").write_text(f"{seconds:.0f}\n")
        return row, status, seconds

    with concurrent.futures.ThreadPoolExecutor(max(1, args.jobs)) as pool:
        futures = [pool.submit(in_slot, one, row) for row in todo]
        for future in concurrent.futures.as_completed(futures):
            row, status, seconds = future.result()
            row["status"] = status
            print(f"{row['id']} {row['unit']:10s} {row['file']}:{row['line']} {row['test']}: {status} "
                  f"({seconds:.0f} s)")
            write_table(args.table, rows)

    counts = {}
    for row in rows:
        counts[row["status"]] = counts.get(row["status"], 0) + 1
    print(", ".join(f"{count} {status}" for status, count in sorted(counts.items())))
    # a row that could not be judged fails the run as a survivor does
    unsettled = [row["id"] for row in todo
                 if row["status"] in ("survived", "error", "timeout", "nobaseline", "drawn")]
    if unsettled:
        print("not killed, proved or waived: " + " ".join(unsettled))
    return 1 if unsettled else 0


if __name__ == "__main__":
    sys.exit(main())
