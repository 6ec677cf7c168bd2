"""Count the test cases of a make test run; a case listed in known_failures.txt is reported, not counted."""
import pathlib
import sys
import xml.etree.ElementTree as ET

build = pathlib.Path(sys.argv[1])
names = sys.argv[2:]
known = {}
for line in (pathlib.Path(__file__).parent / "known_failures.txt").read_text().splitlines():
    if line.strip() and not line.startswith("#"):
        case, _, reason = line.partition(" ")
        known[case] = reason.strip()

passed, failed, waived = 0, [], []
for name in names:
    results = build / name / "results.xml"
    try:
        cases = ET.parse(results).getroot().findall(".//testcase")
    except (OSError, ET.ParseError):
        cases = []
    if not cases:
        key = f"{name}.*"
        (waived if key in known else failed).append(f"{name}: no results (build error, crash or time-out)")
        continue
    status_file = build / name / "sim.status"
    status = status_file.read_text().strip() if status_file.exists() else "missing"
    if status != "0":
        key = f"{name}.simulator"
        item = f"{key}: simulator exit status {status} (assertion or run-time error)"
        (waived if key in known or f"{name}.*" in known else failed).append(item)
    for case in cases:
        key = f"{name}.{case.get('name')}"
        bad = any(case.find(tag) is not None for tag in ("failure", "error", "skipped"))
        if not bad:
            passed += 1
        elif key in known or f"{name}.*" in known:
            waived.append(f"{key}: {known.get(key, known.get(f'{name}.*'))}")
        else:
            failed.append(key)

for item in waived:
    print(f"known issue: {item}")
for item in failed:
    print(f"FAILED: {item}")
print(f"{passed} passed, {len(failed)} failed")
sys.exit(1 if failed or not names else 0)
