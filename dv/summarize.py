"""Count the test cases of a make test run against the known failures of known_failures.txt."""
import pathlib
import re
import sys
import xml.etree.ElementTree as ET

LINE = re.compile(r"(\S+)\s+/((?:[^/\\]|\\.)+)/\s+(\S.*)")


def known_failures(path):
    """NAME.CASE -> (expected failure, reason), and the lines that could not be read."""
    known, bad = {}, []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        match = LINE.fullmatch(line.strip())
        if match is None:
            bad.append(f"{path.name} line {number}: not NAME.CASE /EXPECTED FAILURE/ REASON")
            continue
        try:
            known[match.group(1)] = (re.compile(match.group(2)), match.group(3))
        except re.error as error:
            bad.append(f"{path.name} line {number}: expected failure is no regular expression ({error})")
    return known, bad


def failure_text(case):
    """Message of the case's failure, error or skip element, or None when it passed."""
    for tag in ("failure", "error", "skipped"):
        element = case.find(tag)
        if element is not None:
            return element.get("message") or (element.text or "").strip() or tag
    return None


build = pathlib.Path(sys.argv[1])
names = sys.argv[2:]
known, failed = known_failures(pathlib.Path(__file__).parent / "known_failures.txt")
passed, waived, fixed = 0, [], []
for name in names:
    results = build / name / "results.xml"
    try:
        cases = ET.parse(results).getroot().findall(".//testcase")
    except (OSError, ET.ParseError):
        cases = []
    if not cases:
        failed.append(f"{name}: no results (build error, crash or time-out)")
        continue
    status_file = build / name / "sim.status"
    status = status_file.read_text().strip() if status_file.exists() else "missing"
    if status != "0":
        failed.append(f"{name}: simulator exit status {status} (assertion or run-time error)")

    seen = set()
    for case in cases:
        key = f"{name}.{case.get('name')}"
        seen.add(key)
        text = failure_text(case)
        listed = known.get(key)
        if text is None:
            passed += 1
            if listed:
                fixed.append(key)
        elif listed and listed[0].match(text):
            waived.append(f"{key}: {listed[1]}")
        elif listed:
            failed.append(f"{key}: {text.splitlines()[0]} (listed for /{listed[0].pattern}/ only)")
        else:
            failed.append(f"{key}: {text.splitlines()[0]}")
    for key in sorted(k for k in known if k.partition(".")[0] == name and k not in seen):
        failed.append(f"{key}: listed as a known failure but not in the results")

for item in waived:
    print(f"known issue: {item}")
for key in fixed:
    print(f"PASSES, still listed as a known failure: {key}")
for item in failed:
    print(f"FAILED: {item}")
print(f"{passed} passed, {len(waived)} known failures, {len(fixed)} listed cases passed, {len(failed)} failed")
sys.exit(1 if failed or not names else 0)
