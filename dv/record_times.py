#!/usr/bin/env python3
import argparse
import pathlib
import re
import sys

from schedule import TIMES_FILE, read_times

ELAPSED_PATTERN = re.compile(r"Elapsed process time \[H:MM:SS \(secs\)\]: \S+ \((\d+)\)")
HEADER = """# Seconds of each test and proof (CPU) and of each mutant row (wall, build and test) in its
# last recorded run, written by dv/record_times.py (make times) from the runs under build/.
# The runners start whatever is missing here first and the rest longest first, so a stale
# figure only changes the order.
"""


def from_runs(build):
    times = {}
    for path in sorted(build.glob("**/times.tsv")):
        if "mutants" in path.relative_to(build).parts[:1]:
            continue
        for raw in path.read_text().splitlines():
            suite, name, seconds = raw.split("\t")
            times[(suite, name)] = float(seconds)
    results = build / "mutants" / "results.tsv"
    if results.exists():
        for raw in results.read_text().splitlines()[1:]:
            row, outcome, _, seconds = raw.split("\t")[:4]
            if outcome not in ("not run", "line gone"):
                times[("mutants", row)] = float(seconds)
    for log in sorted(build.glob("formal/*/logfile.txt")):
        match = ELAPSED_PATTERN.search(log.read_text(errors="replace"))
        if match:
            times[("formal", task_name(log.parent.name))] = float(match.group(1))
    return times


def task_name(folder):
    """mrc_ledger_balance_deep back to mrc_ledger.balance_deep: the unit is the .sby file."""
    for sby in sorted(pathlib.Path("dv/formal").glob("*.sby"), key=lambda path: -len(path.stem)):
        if folder.startswith(sby.stem + "_"):
            return f"{sby.stem}.{folder[len(sby.stem) + 1:]}"
    return folder


def main():
    parser = argparse.ArgumentParser(description="Record the times of the last runs.")
    parser.add_argument("--build", type=pathlib.Path, default=pathlib.Path("build"))
    parser.add_argument("--out", type=pathlib.Path, default=TIMES_FILE)
    args = parser.parse_args()

    times = read_times(args.out)
    found = from_runs(args.build)
    if not found:
        print(f"times: FAIL: no times found under {args.build}")
        return 1
    times.update(found)
    lines = [f"{suite}\t{name}\t{seconds:.1f}" for (suite, name), seconds in sorted(times.items())]
    args.out.write_text(HEADER + "\n".join(lines) + "\n")
    print(f"times: {len(found)} recorded, {len(times)} in {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
