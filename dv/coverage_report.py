"""Merge Verilator coverage files, report line, branch and cover-point coverage of the shipped RTL."""
import argparse
import pathlib
import re
import subprocess
import sys

parser = argparse.ArgumentParser()
parser.add_argument("out", type=pathlib.Path)
parser.add_argument("runs", nargs="+", type=pathlib.Path)
parser.add_argument("--threshold", type=float, default=90.0)
args = parser.parse_args()

root = pathlib.Path(__file__).resolve().parent.parent
rtl = root / "rtl"
args.out.mkdir(parents=True, exist_ok=True)

# Every listed run must have produced its coverage file
data = []
missing = []
for run in args.runs:
    dat = run / "coverage.dat"
    (data if dat.exists() else missing).append(dat)
for dat in missing:
    print(f"FAIL: no coverage file {dat}")
if not data:
    sys.exit(1)

merged = args.out / "merged.dat"
info = args.out / "merged.info"
subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, data)], check=True)
subprocess.run(["verilator_coverage", "--write-info", str(info), str(merged)], check=True)

# EXCLUSIONS: "rtl/path.v:LINE reason"
excluded = {}
for line in (root / "dv" / "coverage_exclusions.txt").read_text().splitlines():
    if not line.strip() or line.startswith("#"):
        continue
    where, _, reason = line.partition(" ")
    if not reason.strip():
        print(f"FAIL: exclusion {where} has no reason")
        sys.exit(1)
    path, _, number = where.rpartition(":")
    excluded[(str((root / path).resolve()), int(number))] = reason.strip()

# POINTS OF THE MERGED RUNS
# A branch is an arm of an if, a ?: or a case. Arms are counted once per source place, so a
# branch is hit when any instance of any parameter set takes it.
points = []
for line in merged.read_text(errors="replace").splitlines():
    if line.startswith("C '"):
        fields = dict(re.findall(r"\x01(\w+)\x02([^\x01']*)", line))
        points.append((fields, int(line.rsplit(" ", 1)[1])))


def shipped(name):
    path = pathlib.Path(name).resolve()
    return rtl in path.parents and "checkers" not in path.parts


# LINES AND BRANCHES PER FILE
files = {}
current = None
for line in info.read_text().splitlines():
    if line.startswith("SF:"):
        path = pathlib.Path(line[3:]).resolve()
        current = files.setdefault(str(path), {"lines": {}, "branches": {}}) if shipped(path) else None
    elif current is not None and line.startswith("DA:"):
        number, count = map(int, line[3:].split(",")[:2])
        current["lines"][number] = current["lines"].get(number, 0) + count
for fields, count in points:
    arm = fields.get("t") == "branch" or (fields.get("t") == "line" and fields.get("o") == "case")
    if not arm or not shipped(fields.get("f", "/")):
        continue
    path = str(pathlib.Path(fields["f"]).resolve())
    key = (int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
    branches = files.setdefault(path, {"lines": {}, "branches": {}})["branches"]
    branches[key] = branches.get(key, 0) + count

totals = {"lines": [0, 0], "branches": [0, 0]}
report = []
used_exclusions = set()
for path in sorted(files):
    row = []
    for kind in ("lines", "branches"):
        counts = files[path][kind]
        hit = total = 0
        for key, count in counts.items():
            number = key if kind == "lines" else key[0]
            if (path, number) in excluded:
                used_exclusions.add((path, number))
                continue
            total += 1
            hit += count > 0
        totals[kind][0] += hit
        totals[kind][1] += total
        row.append(f"{hit}/{total}")
    report.append(f"{pathlib.Path(path).relative_to(root)}  lines {row[0]}  branches {row[1]}")
    for number in sorted(n for n, c in files[path]["lines"].items() if c == 0):
        if (path, number) not in excluded:
            report.append(f"    missed line {number}")
    for (number, _, arm), count in sorted(files[path]["branches"].items()):
        if count == 0 and (path, number) not in excluded:
            report.append(f"    missed branch {number} {arm}")

# COVER POINTS FROM THE CHECKERS
# A cover point counts once, reached in any instance of its checker
cover = {}
for fields, count in points:
    if fields.get("t") != "user":
        continue
    key = (pathlib.Path(fields.get("f", "?")).name, fields.get("l", "?"), fields.get("o", ""))
    cover[key] = cover.get(key, 0) + count
covers = [(*key, count) for key, count in sorted(cover.items())]

(args.out / "report.txt").write_text("\n".join(report) + "\n")
print("\n".join(report))
unreached = [p for p in covers if p[3] == 0]
for path, number, name, count in covers:
    print(f"cover {path}:{number} {name} hit {count}")
for key in set(excluded) - used_exclusions:
    print(f"FAIL: exclusion {key[0]}:{key[1]} names no coverage point")

line_pct = 100.0 * totals["lines"][0] / max(totals["lines"][1], 1)
branch_pct = 100.0 * totals["branches"][0] / max(totals["branches"][1], 1)
print(f"line coverage {line_pct:.1f}% ({totals['lines'][0]}/{totals['lines'][1]}), "
      f"branch coverage {branch_pct:.1f}% ({totals['branches'][0]}/{totals['branches'][1]}), "
      f"cover points {len(covers) - len(unreached)}/{len(covers)} reached, "
      f"{len(excluded)} exclusions, {len(missing)} runs without coverage")
ok = (not missing and line_pct >= args.threshold and branch_pct >= args.threshold
      and not unreached and used_exclusions == set(excluded) and totals["lines"][1] > 0)
sys.exit(0 if ok else 1)
