#!/usr/bin/env python3
import argparse
import collections
import pathlib
import shlex
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))
sys.path.insert(0, str(ROOT / "dv" / "mutants"))

from draw import read_table  # noqa: E402
from run_tests import FAIL_PATTERN, group_timer, judge, read_test_list  # noqa: E402
from schedule import JobSlots, longest_first, read_times, run_in_order  # noqa: E402

# Unit testbenches a row may name as unit/NAME, each run with seed 1. A testbench whose tests
# have names of their own is named as unit/NAME/TEST, which runs the first seed of TEST in the
# testbench's list.
UNIT_SEED = 1
UNIT_LISTS = ROOT / "dv" / "unit"

# Folders copied for every run. The model's register header check includes
# the software header from sw/.
SOURCE_FOLDERS = ("rtl", "dv", "sw")

# Results that pass the run. A survivor passes only with a waiver or a proof
# recorded in the result column of the table.
ACCEPTED_SURVIVOR_NOTES = ("waived", "equivalent")


class RowError(Exception):
    pass


def same_text(line, old):
    """A line holds a row's old text when they differ at most in spacing."""
    return line.split() == old.split()


def locate(row):
    """Line index of the row's old text, at its line number or moved elsewhere."""
    path = ROOT / row["file"]
    if not path.exists():
        raise RowError(f"{row['file']} is gone")
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if 0 < number <= len(lines) and same_text(lines[number - 1], row["old"]):
        return lines, number - 1
    matches = [index for index, line in enumerate(lines) if same_text(line, row["old"])]
    if len(matches) == 1:
        return lines, matches[0]
    if not matches:
        raise RowError(f"line gone: {row['old']}")
    raise RowError(f"old text is on {len(matches)} lines of {row['file']}")


def report_locations(rows):
    """Print where each row's old text is now, for moving rows after the RTL changes."""
    moved = 0
    sources = sorted((ROOT / "rtl").glob("*.sv"))
    for row in rows:
        path = ROOT / row["file"]
        lines = path.read_text().splitlines() if path.exists() else []
        number = int(row["line"])
        if 0 < number <= len(lines) and same_text(lines[number - 1], row["old"]):
            continue
        moved += 1
        places = [f"{row['file']}:{index}" for index, line in enumerate(lines, start=1)
                  if same_text(line, row["old"])]
        if not places:
            for source in sources:
                for index, line in enumerate(source.read_text().splitlines(), start=1):
                    if same_text(line, row["old"]):
                        places.append(f"{source.relative_to(ROOT)}:{index}")
        shown = " ".join(places[:6]) + (f" and {len(places) - 6} more" if len(places) > 6 else "")
        print(f"{row['id']} {row['file']}:{number} "
              + (f"moved, old text at {shown}" if places else "gone"))
    print(f"mutants: {len(rows) - moved} of {len(rows)} rows at their lines")
    return 1 if moved else 0


def copy_sources(work):
    """Copy what the testbenches compile: the RTL, dv/ and the software header."""
    for folder in SOURCE_FOLDERS:
        if (ROOT / folder).exists():
            shutil.copytree(ROOT / folder, work / folder,
                            ignore=shutil.ignore_patterns("__pycache__"))


def prepare(row, work):
    """Copy the sources into the mutant's folder and patch the copy."""
    lines, index = locate(row)
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    copy_sources(work)
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    ending = "\n" if lines[index].endswith("\n") else ""
    lines[index] = indent + row["new"] + ending
    (work / row["file"]).write_text("".join(lines))
    return index + 1


def fill(template, test, seed, plusargs, options):
    words = []
    for word in shlex.split(template.replace("{test}", test).replace("{seed}", str(seed))):
        words.extend(list(plusargs) if word == "{plusargs}" else [word])
    for plusarg, extra in options.items():
        if plusarg in plusargs:
            words.extend(shlex.split(extra.replace("{seed}", str(seed))))
    return words


def resolve(test, suites, top_tests, md_tests):
    """Suite, test name, seed and plusargs of a test column entry."""
    if test.startswith("unit/"):
        name, _, case = test.split("/", 1)[1].partition("/")
        if name not in suites:
            raise RowError(f"no unit testbench {name}")
        if not case:
            return name, name, UNIT_SEED, ()
        bench_list = UNIT_LISTS / name / "list"
        if not bench_list.exists():
            raise RowError(f"unit testbench {name} has no list")
        listed = [(seed, plusargs) for listed_name, seed, plusargs
                  in read_test_list(bench_list) if listed_name == case]
        if not listed:
            raise RowError(f"test {case} is not in the list of unit testbench {name}")
        seed, plusargs = listed[0]
        return name, case, seed, tuple(plusargs)
    if test.startswith("md/"):
        name = test.split("/", 1)[1]
        if "md-top" not in suites:
            raise RowError("no mode-decision testbench given")
        if name not in md_tests:
            raise RowError(f"test {name} is not in the mode-decision test list")
        seed, plusargs = md_tests[name]
        return "md-top", name, seed, tuple(plusargs)
    if "top" not in suites:
        raise RowError("no top-level testbench given")
    if test not in top_tests:
        raise RowError(f"test {test} is not in the test list")
    seed, plusargs = top_tests[test]
    return "top", test, seed, tuple(plusargs)


class Collector:
    """Keep what the verdict needs of a log without holding all of it.

    A mutant can make a testbench print without end, so the head and tail of
    the output, every verdict line and the first failure lines are kept.
    """

    HEAD = 4000
    TAIL = 400
    FAILURES = 200

    def __init__(self):
        self.head = []
        self.tail = collections.deque(maxlen=self.TAIL)
        self.kept = []
        self.count = 0

    def add(self, line):
        self.count += 1
        if len(self.head) < self.HEAD:
            self.head.append(line)
            return
        if line.strip() == "TEST PASSED" or (
                len(self.kept) < self.FAILURES and FAIL_PATTERN.search(line)):
            self.kept.append(line)
        self.tail.append(line)

    def text(self):
        lines = list(self.head)
        if self.count > self.HEAD:
            dropped = self.count - self.HEAD - len(self.tail)
            lines += self.kept
            lines.append(f"[{dropped} lines left out, failure and verdict lines kept above]")
            lines += list(self.tail)
        return "\n".join(lines) + "\n"


def simulate(words, cwd, timeout):
    """Run one simulation. Returns (exit code or None on time-out, collected text)."""
    collector = Collector()
    process = subprocess.Popen(words, cwd=cwd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                               start_new_session=True)
    timer = group_timer(process, timeout)
    try:
        for raw in process.stdout:
            collector.add(raw.decode(errors="replace").rstrip("\n"))
        code = process.wait()
    finally:
        expired = timer is not None and not timer.is_alive()
        if timer:
            timer.cancel()
    return (None if expired else code), collector.text()


def execute(work, suite, test, seed, plusargs, suites, options, timeout, log=None):
    """Build and run one test in a prepared copy. Returns (outcome, detail, seconds)."""
    build, run = suites[suite]
    start = time.monotonic()
    log = log or work / "mutant.log"
    result = subprocess.run(build, shell=True, cwd=work, stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, check=False)
    text = f"$ {build}\n" + result.stdout.decode(errors="replace")
    if result.returncode != 0:
        log.write_text(text)
        return "no-build", f"build exited {result.returncode}", time.monotonic() - start
    words = fill(run, test, seed, plusargs, options)
    code, output = simulate(words, work, timeout)
    log.write_text(text + "$ " + shlex.join(words) + "\n" + output)
    seconds = time.monotonic() - start
    if code is None:
        return "timeout", f"no verdict after {timeout} s", seconds
    failure = judge(output, code)
    if failure is None:
        return "survived", "test passed", seconds
    # Only the testbench's verdict or its checkers' errors count as a kill. The
    # simulator stops on its own at the error limit, so a plain exit after
    # error lines is a kill too. A run ended by a signal, or a failing exit
    # without any error line, is reported and the row has to be looked at.
    if "TEST FAILED" in output or failure.startswith("log:"):
        return "killed", failure, seconds
    first_error = next((line for line in output.splitlines() if FAIL_PATTERN.search(line)), None)
    if code > 0 and first_error is not None:
        return "killed", f"{failure} after: {first_error.strip()[:100]}", seconds
    return "crashed", failure, seconds


def main():
    parser = argparse.ArgumentParser(description="Run every row of the mutant table.")
    parser.add_argument("--table", type=pathlib.Path, default=ROOT / "dv/mutants/mutants.tsv")
    parser.add_argument("--list", type=pathlib.Path, default=ROOT / "dv/tests/list")
    parser.add_argument("--md-list", type=pathlib.Path, default=ROOT / "dv/tests/md_list")
    parser.add_argument("--work", type=pathlib.Path, default=ROOT / "build/mutants")
    parser.add_argument("--suite", action="append", default=[], nargs=3,
                        metavar=("NAME", "BUILD", "RUN"),
                        help="a testbench: build command and run template")
    parser.add_argument("--plusarg-option", action="append", default=[],
                        metavar="PLUSARG=OPTIONS")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=600, help="seconds per simulation")
    parser.add_argument("--only", nargs="*", help="row ids to run")
    parser.add_argument("--locate", action="store_true",
                        help="list the rows whose old text is not at their line, run nothing")
    args = parser.parse_args()

    if args.locate:
        return report_locations(read_table(args.table))

    suites = {name: (build, run) for name, build, run in args.suite}
    options = dict(item.partition("=")[::2] for item in args.plusarg_option)
    top_tests = {name: (seed, plusargs) for name, seed, plusargs in read_test_list(args.list)}
    md_tests = {name: (seed, plusargs) for name, seed, plusargs in read_test_list(args.md_list)}
    rows = [row for row in read_table(args.table) if not args.only or row["id"] in args.only]
    if not rows:
        print("mutants: FAIL: no rows to run")
        return 1

    # Every test the table names must pass on an unchanged copy first, or a
    # failure under a mutant would prove nothing.
    plans = {}
    problems = {}
    for row in rows:
        test = row["added_test"] or row["test"]
        try:
            if not test:
                raise RowError("no test named")
            plans[row["id"]] = resolve(test, suites, top_tests, md_tests)
        except RowError as error:
            problems[row["id"]] = str(error)

    baseline = ROOT / args.work / "baseline"
    if baseline.exists():
        shutil.rmtree(baseline)
    baseline.mkdir(parents=True)
    copy_sources(baseline)

    # The shortest test of each suite runs alone and fills the simulator's cache for the
    # others, which then run side by side, longest first.
    failed = 0
    times = read_times()
    slots = JobSlots()
    needed = {(plan[0], f"{plan[1]}.{plan[2]}"): plan for plan in set(plans.values())}
    order = [needed[key]
             for key in sorted(needed, key=lambda key: (-times.get(key, float("inf")),) + key)]
    first = {}
    for plan in reversed(order):
        first.setdefault(plan[0], plan)

    def base(plan):
        suite, test, seed, plusargs = plan
        log = baseline / f"{suite}.{test}.log"
        outcome, detail, seconds = execute(baseline, suite, test, seed, plusargs,
                                           suites, options, args.timeout, log)
        verdict = "PASS" if outcome == "survived" else "FAIL"
        print(f"{verdict:9} baseline {suite}/{test} seed {seed} {seconds:7.1f} s"
              + ("" if verdict == "PASS" else f"  {outcome}: {detail}"), flush=True)
        return verdict == "FAIL"

    failed += sum(run_in_order(base, first.values(), 1, slots))
    rest = [plan for plan in order if plan not in first.values()]
    failed += sum(run_in_order(base, rest, args.jobs, slots))
    if failed:
        print("mutants: FAIL: a test fails on the unchanged design, no mutant was run")
        return 1

    def one(row):
        if row["id"] in problems:
            return row, "not run", problems[row["id"]], 0.0
        work = ROOT / args.work / row["id"]
        try:
            prepare(row, work)
        except RowError as error:
            return row, "line gone", str(error), 0.0
        suite, test, seed, plusargs = plans[row["id"]]
        outcome, detail, seconds = execute(work, suite, test, seed, plusargs,
                                           suites, options, args.timeout)
        if outcome == "killed":
            shutil.rmtree(work / "build", ignore_errors=True)
        return row, outcome, detail, seconds

    def show(result):
        row, outcome, _, seconds = result
        print(f"  {row['id']} {outcome} after {seconds:.1f} s", flush=True)

    by_id = {row["id"]: row for row in rows}
    ordered = [by_id[key] for key in longest_first("mutants", list(by_id), times)]
    finished = {result[0]["id"]: result
                for result in run_in_order(one, ordered, args.jobs, slots, show)}
    results = [finished[row["id"]] for row in rows]

    # REPORT
    summary = {}
    report = []
    for row, outcome, detail, seconds in results:
        test = row["added_test"] or row["test"]
        note = row["result"]
        accepted = outcome == "killed" or (
            outcome == "survived" and note.startswith(ACCEPTED_SURVIVOR_NOTES))
        summary[outcome] = summary.get(outcome, 0) + 1
        verdict = "PASS" if accepted else "FAIL"
        if not accepted:
            failed += 1
        line = (f"{verdict:5} {row['id']} {row['class']:7} {row['file']}:{row['line']} "
                f"{row['operator']:12} {test:20} {outcome:9} {seconds:6.1f} s  {detail[:90]}")
        if outcome == "survived" and accepted:
            line += f"  ({note[:120]})"
        print(line)
        report.append("\t".join([row["id"], outcome, test, f"{seconds:.1f}", detail]))
    (ROOT / args.work / "results.tsv").write_text(
        "id\toutcome\ttest\tseconds\tdetail\n" + "\n".join(report) + "\n")
    counts = ", ".join(f"{count} {name}" for name, count in sorted(summary.items()))
    print(f"mutants: {len(results)} rows: {counts}; {failed} not accepted")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
