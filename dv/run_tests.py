#!/usr/bin/env python3
import argparse
import os
import pathlib
import re
import shlex
import signal
import subprocess
import sys
import threading
import time

from schedule import JobSlots, longest_first, read_times, run_in_order

# A test passes only if the simulator exits 0, its log holds a line that reads
# exactly "TEST PASSED", and no line contains "TEST FAILED" or the words
# "error" or "assertion" in any case. The simulators print ERROR and %Error,
# hence the case-blind match. Whole words, so a test may be named errors_*.
FAIL_PATTERN = re.compile(r"TEST FAILED|\berror\b|\bassertion\b", re.IGNORECASE)
NAME_PATTERN = re.compile(r"^[A-Za-z0-9_.-]+$")


class ListError(Exception):
    pass


def read_test_list(path):
    tests = []
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        words = shlex.split(line)
        if len(words) < 2 or not NAME_PATTERN.match(words[0]) or not words[1].isdigit():
            raise ListError(f"{path}:{number}: expected 'TEST_NAME SEED [plusargs...]': {raw}")
        for word in words[2:]:
            if not word.startswith("+"):
                raise ListError(f"{path}:{number}: '{word}' is not a plusarg")
        tests.append((words[0], int(words[1]), words[2:]))
    if not tests:
        raise ListError(f"{path}: no tests listed")
    return tests


def read_known_issues(path):
    known = {}
    if path is None or not path.exists():
        return known
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        name, _, reason = line.partition("#")
        name = name.strip()
        if not NAME_PATTERN.match(name) or not reason.strip():
            raise ListError(f"{path}:{number}: expected 'TEST_NAME # reason': {raw}")
        known[name] = reason.strip()
    return known


def judge(log_text, exit_code):
    if exit_code != 0:
        return f"exit code {exit_code}"
    lines = log_text.splitlines()
    for line in lines:
        if FAIL_PATTERN.search(line):
            return f"log: {line.strip()[:100]}"
    if not any(line.strip() == "TEST PASSED" for line in lines):
        return "no TEST PASSED line"
    return None


def group_timer(process, timeout):
    """Start a timer that kills the process and every child of its session after timeout
    seconds, or return None without a timeout. Once the process has ended, the timer has
    expired if it is no longer alive."""
    if not timeout:
        return None

    def stop():
        try:
            os.killpg(process.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass

    timer = threading.Timer(timeout, stop)
    timer.start()
    return timer


def run_command(words, log_path, timeout=None):
    """Run one command into its log. Returns (exit code or None on time-out, CPU seconds).

    A string is run by the shell. The CPU time counts the command and every process it waited for.
    """
    shell = isinstance(words, str)
    with log_path.open("w") as log:
        log.write((words if shell else " ".join(shlex.quote(word) for word in words)) + "\n")
        log.flush()
        process = subprocess.Popen(words, shell=shell, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True)

    timer = group_timer(process, timeout)
    try:
        _, status, usage = os.wait4(process.pid, 0)
    finally:
        expired = timer is not None and not timer.is_alive()
        if timer:
            timer.cancel()
    process.returncode = os.waitstatus_to_exitcode(status)
    return (None if expired else process.returncode), usage.ru_utime + usage.ru_stime


def run_one(test, template, log_dir, timeout, plusarg_options):
    name, seed, plusargs = test
    words = []
    for word in shlex.split(template.replace("{test}", name).replace("{seed}", str(seed))):
        words.extend(plusargs if word == "{plusargs}" else [word])
    for plusarg, options in plusarg_options.items():
        if plusarg in plusargs:
            words.extend(shlex.split(options.replace("{seed}", str(seed))))
    log_path = log_dir / f"{name}.{seed}.log"
    start = time.monotonic()
    cpu = 0.0
    try:
        code, cpu = run_command(words, log_path, timeout)
        output = log_path.read_text(errors="replace").split("\n", 1)[-1]
        failure = f"timed out after {timeout} s" if code is None else judge(output, code)
    except OSError as error:
        log_path.write_text(" ".join(shlex.quote(word) for word in words) + "\n" + str(error))
        failure = f"could not start: {error}"
    return failure, time.monotonic() - start, cpu, log_path


def main():
    parser = argparse.ArgumentParser(description="Run a test list and judge every log.")
    parser.add_argument("--suite", required=True, help="name used in the summary")
    parser.add_argument("--list", required=True, type=pathlib.Path)
    parser.add_argument("--known-issues", type=pathlib.Path)
    parser.add_argument("--logs", required=True, type=pathlib.Path)
    parser.add_argument("--build", help="command run once before the tests")
    parser.add_argument("--run", required=True,
                        help="command template with {test}, {seed} and {plusargs}")
    parser.add_argument("--plusarg-option", action="append", default=[],
                        metavar="PLUSARG=OPTIONS",
                        help="simulator options added to every test that has PLUSARG")
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=1800, help="seconds per test")
    args = parser.parse_args()

    try:
        tests = read_test_list(args.list)
        known = read_known_issues(args.known_issues)
    except (ListError, OSError) as error:
        print(f"{args.suite}: FAIL: {error}")
        return 1

    plusarg_options = {}
    for item in args.plusarg_option:
        plusarg, _, options = item.partition("=")
        plusarg_options[plusarg] = options

    args.logs.mkdir(parents=True, exist_ok=True)

    # BUILD
    if args.build:
        start = time.monotonic()
        build_log = args.logs / "build.log"
        code, cpu = run_command(args.build, build_log)
        seconds = time.monotonic() - start
        if code != 0:
            print(f"{args.suite}: FAIL: build exited {code} after {seconds:.1f} s,"
                  f" see {build_log}")
            return 1
        print(f"{args.suite}: build {seconds:.1f} s, {cpu:.1f} s CPU")

    # RUN
    # The shortest test runs alone first, so that later ones find the build in place. The
    # others start longest first, each in a job slot of its own.
    times = read_times()
    keys = [f"{name}.{seed}" for name, seed, _ in tests]
    order = [keys.index(key) for key in longest_first(args.suite, keys, times)]
    known_order = [index for index in order if (args.suite, keys[index]) in times]
    first = known_order[-1] if known_order else 0
    order.remove(first)
    slots = JobSlots()

    def run(index):
        return run_one(tests[index], args.run, args.logs, args.timeout, plusarg_options)

    start = time.monotonic()
    outcomes = dict(zip([first] + order, run_in_order(run, [first], 1, slots)
                        + run_in_order(run, order, args.jobs, slots)))
    wall = time.monotonic() - start

    # REPORT
    failed = 0
    known_failed = 0
    known_passed = 0
    for index, (name, seed, _) in enumerate(tests):
        failure, seconds, cpu, log_path = outcomes[index]
        if name in known:
            if failure:
                known_failed += 1
                verdict = "KNOWN"
                detail = f"{failure} (known issue: {known[name]})"
            else:
                known_passed += 1
                verdict = "FIXED"
                detail = "known issue passes, take it off the list"
        elif failure:
            failed += 1
            verdict = "FAIL"
            detail = f"{failure}, see {log_path}"
        else:
            verdict = "PASS"
            detail = ""
        print(f"{verdict:6} {name:32} seed {seed:<10} {seconds:8.1f} s {cpu:8.1f} s CPU"
              f"  {detail}".rstrip())

    listed = {name for name, _, _ in tests}
    for name in sorted(set(known) - listed):
        print(f"note: known issue '{name}' is not in {args.list}")

    # TIMES
    # Every run leaves its CPU times beside its logs. A test that dv/times.tsv lacks, or that
    # took over twice its recorded time or under half of it, is named so that make times records it anew.
    lines = [f"{args.suite}\t{key}\t{outcomes[index][2]:.1f}" for index, key in enumerate(keys)]
    (args.logs / "times.tsv").write_text("\n".join(lines) + "\n")
    stale = [key for index, key in enumerate(keys) if (args.suite, key) not in times
             or not 0.5 <= max(outcomes[index][2], 10.0)
             / max(times[(args.suite, key)], 10.0) <= 2.0]
    if stale:
        print(f"note: dv/times.tsv lacks or is off for {len(stale)} tests of {args.suite}"
              f" ({' '.join(stale[:8])}{' ...' if len(stale) > 8 else ''}), run make times")

    passed = len(tests) - failed - known_failed - known_passed
    print(f"{args.suite}: {len(tests)} run, {passed} passed, {failed} failed,"
          f" {known_failed} known issues failed, {known_passed} known issues passed,"
          f" {wall:.0f} s, {sum(outcome[2] for outcome in outcomes.values()):.0f} s CPU")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
