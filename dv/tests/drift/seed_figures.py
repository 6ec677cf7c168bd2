import re
import sys
from pathlib import Path

FIGURES = re.compile(r"DRIFT FIGURES: worst ([+-][\d.]+) taps \(CS(\d)\), (\d+) of (\d+) bursts past 2 taps, "
                     r"probe share ([\d.]+)% \(channel (\d)\)")
RUN_SHARE = re.compile(r"channel (\d): probes took ([\d.]+)% of channel time over the (\d+) cycles of the run")
FIRST = re.compile(r"CS(\d) at CK_DIV (\d): first (\d+) bursts after the measurement .* worst ([+-][\d.]+) taps")
ERRORS = re.compile(r"(\d+) read or write errors")
RESULT = re.compile(r"\*\* \S+\.(\S+)\s+(PASS|FAIL)")


def runs(folder):
    for log in sorted(Path(folder).glob("s*/test/*/sim.log")):
        seed = int(log.parts[-4][1:])
        yield log.parts[-2], seed, log


def main(folder):
    rows = []
    for name, seed, log in runs(folder):
        text = log.read_text(errors="replace")
        verdict_file = log.parent.parent / f"{name}.verdict"
        verdict = verdict_file.read_text().strip() if verdict_file.exists() else "running"
        cases = ", ".join(f"{case} {result}" for case, result in RESULT.findall(text))
        failure = next((line.strip() for line in text.splitlines() if "AssertionError:" in line
                        or "WatchdogTimeout:" in line), "")
        errors = ERRORS.search(text)
        miscompares = int(errors.group(1)) if errors else 0
        windows = FIGURES.findall(text)
        for index, (worst, cs, misses, bursts, share, ch) in enumerate(windows):
            rows.append((name, seed, verdict, index + 1, f"{worst} (CS{cs})", f"{misses}/{bursts}",
                         f"{share}% (ch{ch})", miscompares))
        if not windows:
            rows.append((name, seed, verdict, "-", "-", "-", "-", miscompares))
        extra = [f"run share ch{ch} {share}% over {cycles}" for ch, share, cycles in RUN_SHARE.findall(text)]
        extra += [f"CS{cs} CK_DIV {ratio} first {count} bursts worst {worst}"
                  for cs, ratio, count, worst in FIRST.findall(text)]
        print(f"# {name} seed {seed}: {verdict}; {cases}")
        for line in extra:
            print(f"#   {line}")
        if failure:
            print(f"#   {failure[:300]}")
    print("| test | seed | verdict | window | worst taps | bursts past 2 | probe share | miscompares |")
    print("|---|---|---|---|---|---|---|---|")
    for row in rows:
        print("| " + " | ".join(str(item) for item in row) + " |")


if __name__ == "__main__":
    main(sys.argv[1] if len(sys.argv) > 1 else "build/seeds")
