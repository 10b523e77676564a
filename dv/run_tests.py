#!/usr/bin/env python3
import argparse
import concurrent.futures
import pathlib
import re
import shlex
import subprocess
import sys
import time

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
    try:
        result = subprocess.run(words, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                timeout=timeout, check=False)
        output = result.stdout.decode(errors="replace")
        failure = judge(output, result.returncode)
    except subprocess.TimeoutExpired as expired:
        output = (expired.stdout or b"").decode(errors="replace")
        failure = f"timed out after {timeout} s"
    except OSError as error:
        output = str(error)
        failure = f"could not start: {error}"
    seconds = time.monotonic() - start
    log_path.write_text(" ".join(shlex.quote(word) for word in words) + "\n" + output)
    return failure, seconds, log_path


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
        result = subprocess.run(args.build, shell=True, stdout=subprocess.PIPE,
                                stderr=subprocess.STDOUT, check=False)
        build_log = args.logs / "build.log"
        build_log.write_text(args.build + "\n" + result.stdout.decode(errors="replace"))
        seconds = time.monotonic() - start
        if result.returncode != 0:
            print(f"{args.suite}: FAIL: build exited {result.returncode} after {seconds:.1f} s,"
                  f" see {build_log}")
            return 1
        print(f"{args.suite}: build {seconds:.1f} s")

    # RUN
    # The first test runs alone so that later ones find the build in place.
    outcomes = {}
    outcomes[0] = run_one(tests[0], args.run, args.logs, args.timeout, plusarg_options)
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {
            pool.submit(run_one, test, args.run, args.logs, args.timeout, plusarg_options): index
            for index, test in enumerate(tests) if index > 0
        }
        for future in concurrent.futures.as_completed(futures):
            outcomes[futures[future]] = future.result()

    # REPORT
    failed = 0
    known_failed = 0
    known_passed = 0
    for index, (name, seed, _) in enumerate(tests):
        failure, seconds, log_path = outcomes[index]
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
        print(f"{verdict:6} {name:32} seed {seed:<10} {seconds:8.1f} s  {detail}".rstrip())

    listed = {name for name, _, _ in tests}
    for name in sorted(set(known) - listed):
        print(f"note: known issue '{name}' is not in {args.list}")

    passed = len(tests) - failed - known_failed - known_passed
    print(f"{args.suite}: {len(tests)} run, {passed} passed, {failed} failed,"
          f" {known_failed} known issues failed, {known_passed} known issues passed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
