#!/usr/bin/env python3
"""Run every test of the given tests.txt lists in the simulator.

A line is: [known_issue] [random_init=MODULE] name filelist top seed
[+plusarg ...]. random_init starts MODULE from a random two-state value
derived from the seed. A test passes
when the simulator exits 0, its log holds the line TEST PASSED and no line
reports an error or a failed assertion.
"""

import argparse
import concurrent.futures
import os
import re
import shlex
import signal
import subprocess
import sys
import time

FAILURE_TEXT = re.compile(
    r"^(ERROR|FATAL):|^%(Error|Fatal)|assertion .*failed|TEST FAILED|Segmentation fault|core dumped",
    re.IGNORECASE)


class Test:
    def __init__(self, origin, known_issue, name, filelist, top, seed, plusargs, random_init):
        self.origin = origin
        self.random_init = random_init
        self.known_issue = known_issue
        self.name = name
        self.filelist = filelist
        self.top = top
        self.seed = seed
        self.plusargs = plusargs


def parse_lists(paths):
    tests, problems = [], []
    for path in paths:
        try:
            with open(path, encoding="utf-8") as handle:
                lines = handle.read().splitlines()
        except OSError as error:
            problems.append(f"{path}: {error}")
            continue
        for number, line in enumerate(lines, 1):
            words = line.split("#", 1)[0].split()
            if not words:
                continue
            origin = f"{path}:{number}"
            known_issue = words[0] == "known_issue"
            if known_issue:
                words = words[1:]
            random_init = None
            if words and words[0].startswith("random_init="):
                random_init = words[0].split("=", 1)[1]
                words = words[1:]
            if len(words) < 4:
                problems.append(f"{origin}: expected name, filelist, top and seed")
                continue
            name, filelist, top, seed = words[:4]
            plusargs = words[4:]
            if not seed.isdigit():
                problems.append(f"{origin}: seed {seed} is not a number")
                continue
            if not os.path.isfile(filelist):
                problems.append(f"{origin}: no file list {filelist}")
                continue
            if any(not arg.startswith("+") for arg in plusargs):
                problems.append(f"{origin}: only +plusargs may follow the seed")
                continue
            tests.append(Test(origin, known_issue, name, filelist, top, seed, plusargs,
                              random_init))
    seen, unique = {}, []
    for test in tests:
        if test.name in seen:
            problems.append(f"{test.origin}: name {test.name} also at {seen[test.name]}")
        else:
            seen[test.name] = test.origin
            unique.append(test)
    return unique, problems


def run_test(test, template, random_init_template, out_dir, timeout):
    extra = ""
    if test.random_init:
        extra = random_init_template.format(seed=test.seed, module=shlex.quote(test.random_init))
    command = template.format(filelist=shlex.quote(test.filelist), top=shlex.quote(test.top),
                              seed=test.seed, extra=extra,
                              plusargs=" ".join(shlex.quote(arg) for arg in test.plusargs))
    log_path = os.path.join(out_dir, f"{test.name}.log")
    start = time.monotonic()
    reason = None
    with open(log_path, "w", encoding="utf-8", errors="replace") as log:
        log.write(f"# {command}\n")
        log.flush()
        process = subprocess.Popen(command, shell=True, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
            reason = f"timed out after {timeout} s"
    seconds = time.monotonic() - start

    with open(log_path, encoding="utf-8", errors="replace") as log:
        lines = log.read().splitlines()[1:]
    if reason is None:
        failures = [line for line in lines if FAILURE_TEXT.search(line)]
        if code != 0:
            reason = f"exit code {code}"
        elif failures:
            reason = f"log reports: {failures[0].strip()}"
        elif not any(line.strip() == "TEST PASSED" for line in lines):
            reason = "no TEST PASSED line"
    return test, reason, seconds, log_path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True, help="command with {filelist} {top} {seed} {plusargs}")
    parser.add_argument("--random-init", default="",
                        help="options with {seed} {module} for a random_init line")
    parser.add_argument("--out", default="build/test")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=600, help="seconds per test")
    parser.add_argument("--filter", default="", help="regular expression on test names")
    parser.add_argument("lists", nargs="*")
    args = parser.parse_args()

    os.makedirs(args.out, exist_ok=True)
    tests, problems = parse_lists(args.lists)
    if args.filter:
        tests = [test for test in tests if re.search(args.filter, test.name)]
    for test in tests:
        if test.random_init and not args.random_init:
            problems.append(f"{test.origin}: random_init needs --random-init")
    for problem in problems:
        print(f"FAIL {problem}")

    passed, failed, known = 0, len(problems), 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_test, test, args.sim, args.random_init, args.out,
                               args.timeout) for test in tests]
        for future in concurrent.futures.as_completed(futures):
            test, reason, seconds, log_path = future.result()
            if reason is None:
                passed += 1
                note = " (known issue now passes)" if test.known_issue else ""
                print(f"PASS {test.name} {seconds:.1f} s{note}", flush=True)
            elif test.known_issue:
                known += 1
                print(f"KNOWN {test.name} {seconds:.1f} s: {reason} ({log_path})", flush=True)
            else:
                failed += 1
                print(f"FAIL {test.name} {seconds:.1f} s: {reason} ({log_path})", flush=True)

    if passed + failed + known == 0:
        print("no test ran")
    print(f"{known} known issues failing")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or passed + failed + known == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
