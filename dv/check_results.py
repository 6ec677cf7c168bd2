"""Fail unless a cocotb results file exists, names at least one test and has no failure."""
import os
import pathlib
import sys
import xml.etree.ElementTree as ET

results, log = sys.argv[1], sys.argv[2]

# Seed and tree of this run, for the mutant baselines (see dv/mutants/run.py)
stamp = pathlib.Path(results).parent / "run.id"
tree = os.environ.get("ELS_TREE_ID", "")
if tree:
    stamp.write_text(f"seed={os.environ.get('COCOTB_RANDOM_SEED', '')} tree={tree}\n")
elif stamp.exists():
    stamp.unlink()

try:
    root = ET.parse(results).getroot()
except (OSError, ET.ParseError) as err:
    print(f"FAIL: no readable results ({err}); see {log}")
    sys.exit(1)
cases = root.findall(".//testcase")
failed = [c for c in cases if c.find("failure") is not None or c.find("error") is not None]
skipped = [c for c in cases if c.find("skipped") is not None]
for case in cases:
    state = "FAIL" if case in failed else "SKIP" if case in skipped else "PASS"
    print(f"{state} {case.get('classname')}.{case.get('name')}")
if not cases:
    print(f"FAIL: no test ran; see {log}")
    sys.exit(1)
if failed or skipped:
    print(f"{len(failed)} failed, {len(skipped)} skipped; see {log}")
    sys.exit(1)
