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

# LINES AND BRANCHES PER FILE
files = {}
current = None
for line in info.read_text().splitlines():
    if line.startswith("SF:"):
        path = pathlib.Path(line[3:]).resolve()
        shipped = rtl in path.parents and "checkers" not in path.parts
        current = files.setdefault(str(path), {"lines": {}, "branches": {}}) if shipped else None
    elif current is None:
        continue
    elif line.startswith("DA:"):
        number, count = map(int, line[3:].split(",")[:2])
        current["lines"][number] = current["lines"].get(number, 0) + count
    elif line.startswith("BRDA:"):
        number, block, branch, count = line[5:].split(",")
        key = (int(number), block, branch, len(current["branches"]))
        current["branches"][key] = 0 if count == "-" else int(count)

totals = {"lines": [0, 0], "branches": [0, 0]}
report = []
used_exclusions = set()
for path in sorted(files):
    row = []
    for kind in ("lines", "branches"):
        points = files[path][kind]
        hit = total = 0
        for key, count in points.items():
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

# COVER POINTS FROM THE CHECKERS
# A cover point counts once, reached in any instance of its checker
cover = {}
for line in merged.read_text(errors="replace").splitlines():
    if not line.startswith("C '"):
        continue
    fields = dict(re.findall(r"\x01(\w+)\x02([^\x01']*)", line))
    if fields.get("t") != "user":
        continue
    count = int(line.rsplit(" ", 1)[1])
    key = (pathlib.Path(fields.get("f", "?")).name, fields.get("l", "?"), fields.get("o", ""))
    cover[key] = cover.get(key, 0) + count
points = [(*key, count) for key, count in sorted(cover.items())]

(args.out / "report.txt").write_text("\n".join(report) + "\n")
print("\n".join(report))
unreached = [p for p in points if p[3] == 0]
for path, number, name, count in points:
    print(f"cover {path}:{number} {name} hit {count}")
for key in set(excluded) - used_exclusions:
    print(f"FAIL: exclusion {key[0]}:{key[1]} names no coverage point")

line_pct = 100.0 * totals["lines"][0] / max(totals["lines"][1], 1)
branch_pct = 100.0 * totals["branches"][0] / max(totals["branches"][1], 1)
print(f"line coverage {line_pct:.1f}% ({totals['lines'][0]}/{totals['lines'][1]}), "
      f"branch coverage {branch_pct:.1f}% ({totals['branches'][0]}/{totals['branches'][1]}), "
      f"cover points {len(points) - len(unreached)}/{len(points)} reached, "
      f"{len(excluded)} exclusions, {len(missing)} runs without coverage")
ok = (not missing and line_pct >= args.threshold and branch_pct >= args.threshold
      and not unreached and used_exclusions == set(excluded) and totals["lines"][1] > 0)
sys.exit(0 if ok else 1)
