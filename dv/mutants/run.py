#!/usr/bin/env python3
"""Run the mutant table: each row on its own copy of the repository, against its test.

A row is killed when its test fails in simulation (a check, an assertion or the
cycle watchdog). A build error or a wall-clock time-out is no kill. Rows whose
test is not listed, or listed as a known issue, are not run.
"""

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "..", "tools"))
from draw import COLUMNS, read_table, write_table  # noqa: E402
from run_tests import FAILURE_TEXT  # noqa: E402

CRASH = re.compile(r"Segmentation fault|core dumped", re.IGNORECASE)

MAX_WAIVED = 2

# A fault can make an assertion fail on every cycle until the watchdog, which
# has written logs of 11 GB. The shell stops the simulator at this size (in
# 512-byte blocks), after the failure is already in the log.
LOG_BLOCKS = 131072
LOG_STOP = re.compile(r"^exit code (-25|153)$")
RESULT = re.compile(r"^(PASS|FAIL|KNOWN) (\S+) [0-9.]+ s(?:: (.*?)(?: \((\S+)\))?)?$")


def listed_tests():
    """Every test line of the repository's lists, by name, with its known-issue flag."""
    tests = {}
    for folder, _, files in sorted(os.walk("dv")):
        if "tests.txt" not in files:
            continue
        path = os.path.join(folder, "tests.txt")
        with open(path, encoding="utf-8") as handle:
            for line in handle:
                words = line.split("#", 1)[0].split()
                if len(words) < 4:
                    continue
                known = words[0] == "known_issue"
                if known:
                    words = words[1:]
                name = words[1] if words[0].startswith("random_init=") else words[0]
                tests[name] = (" ".join(words), known, path)
    return tests


def locate(row):
    """Line number of the row's old text now, or None when the line is gone."""
    try:
        with open(row["file"], encoding="utf-8") as handle:
            lines = handle.read().splitlines()
    except OSError:
        return None
    number = int(row["line"])
    if 0 < number <= len(lines) and lines[number - 1].strip() == row["old"]:
        return number
    hits = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
    return min(hits, key=lambda hit: abs(hit - number)) if hits else None


def copy_tree(target):
    os.makedirs(target, exist_ok=True)
    subprocess.run(["rsync", "-a", "--delete", "--exclude=/build/", "--exclude=/.git/",
                    "./", target + "/"], check=True)


def apply_row(root, row, number):
    path = os.path.join(root, row["file"])
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    text = lines[number - 1]
    indent = text[:len(text) - len(text.lstrip())]
    lines[number - 1] = indent + row["new"]
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))


def run_tests(root, test_lines, sim, jobs, timeout):
    """Run test lines with the project's runner inside a copy; name -> (reason, log)."""
    with open(os.path.join(root, "mutant_tests.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(test_lines) + "\n")
    command = [sys.executable, "tools/run_tests.py", "--sim", f"ulimit -f {LOG_BLOCKS}; {sim[0]}",
               "--random-init", sim[1], "--out", "build/mutant",
               "--jobs", str(jobs), "--timeout", str(timeout), "mutant_tests.txt"]
    result = subprocess.run(command, cwd=root, capture_output=True, text=True)
    outcomes = {}
    for line in result.stdout.splitlines():
        match = RESULT.match(line)
        if match:
            reason = match.group(3) if match.group(1) != "PASS" else None
            log = os.path.join(root, match.group(4)) if match.group(4) else None
            outcomes[match.group(2)] = (reason, log)
    return outcomes, result.stdout + result.stderr


def judge(reason, log, build_error):
    """killed, survived, timeout, crash, no build or no result, with a short reason."""
    if reason is None:
        return "survived", "test passed"
    if reason.startswith("timed out"):
        return "timeout", reason
    if not log or not os.path.isfile(log):
        return "no result", reason
    with open(log, encoding="utf-8", errors="replace") as handle:
        lines = handle.read().splitlines()[1:]
    for line in lines:
        if build_error.search(line):
            return "no build", line.strip()
    if any(CRASH.search(line) for line in lines):
        return "crash", reason
    failures = [line.strip() for line in lines if FAILURE_TEXT.search(line)]
    if not failures:
        return ("no result" if LOG_STOP.match(reason) else "killed"), reason
    stopped = " (stopped at the log limit)" if LOG_STOP.match(reason) else ""
    return "killed", failures[0] + stopped


def run_row(row, number, sim, timeout, out, build_error):
    root = os.path.join(out, row["id"])
    copy_tree(root)
    apply_row(root, row, number)
    outcomes, output = run_tests(root, [row["test_line"]], sim, 1, timeout)
    if row["test"] not in outcomes:
        return row, "no result", f"the runner gave no result: {output.strip()[-200:]}"
    reason, log = outcomes[row["test"]]
    status, detail = judge(reason, log, build_error)
    return row, status, detail


def run_suite(row, number, tests, sim, jobs, timeout, out, build_error):
    """Every test that builds the row's unit, on one mutated copy; the names that kill it."""
    from draw import unit_tests
    names = [name for name in dict.fromkeys(unit_tests(row["unit"])) if name in tests]
    root = os.path.join(out, row["id"])
    copy_tree(root)
    apply_row(root, row, number)
    outcomes, _ = run_tests(root, [tests[name][0] for name in names], sim, jobs, timeout)
    verdicts = {name: judge(*outcomes.get(name, ("no result", None)), build_error)[0]
                for name in names}
    return [name for name, verdict in verdicts.items() if verdict == "killed"], verdicts


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--sim", required=True, help="simulator command of one test")
    parser.add_argument("--random-init", default="",
                        help="simulator options of a test line that starts from a random state")
    parser.add_argument("--build-error", required=True,
                        help="regular expression of a simulator log line that marks a build error")
    parser.add_argument("--out", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=120, help="seconds per test")
    parser.add_argument("--rows", default="", help="comma-separated ids, all rows when empty")
    parser.add_argument("--suite", action="store_true",
                        help="run the chosen rows against every test of their unit and stop")
    parser.add_argument("--record", action="store_true",
                        help="write the results into the table's status column")
    args = parser.parse_args()

    if not args.build_error.strip():
        print("FAIL no build-error pattern given")
        print("0 passed, 1 failed")
        return 1
    build_error = re.compile(args.build_error)
    header, rows, comments = read_table(args.table)
    if header != COLUMNS or not rows:
        print(f"FAIL {args.table}: missing, empty or with unexpected columns")
        print("0 passed, 1 failed")
        return 1
    sim = (args.sim, args.random_init)
    chosen = set(filter(None, args.rows.split(",")))
    tests = listed_tests()
    out = os.path.abspath(args.out)
    os.makedirs(out, exist_ok=True)

    # rows that can run now
    results, runnable = {}, []
    for row in rows:
        if chosen and row["id"] not in chosen:
            continue
        number = locate(row)
        if number is None:
            results[row["id"]] = ("line gone", f"{row['file']} no longer holds the line")
        elif row["test"] not in tests:
            results[row["id"]] = ("not run", f"test {row['test']} is not listed")
        elif tests[row["test"]][1]:
            results[row["id"]] = ("not run", f"test {row['test']} is a known issue")
        else:
            runnable.append((row, number))
            row["line"] = str(number)

    if args.suite:
        for row, number in runnable:
            killers, verdicts = run_suite(row, number, tests, sim, args.jobs, args.timeout,
                                          out, build_error)
            counts = {}
            for verdict in verdicts.values():
                counts[verdict] = counts.get(verdict, 0) + 1
            summary = ", ".join(f"{count} {verdict}" for verdict, count in sorted(counts.items()))
            print(f"{row['id']} {row['unit']}: {summary}; killed by {' '.join(killers) or 'none'}",
                  flush=True)
        return 0

    # baseline: every test must pass on an unchanged copy
    names = sorted({row["test"] for row, _ in runnable})
    if names:
        base = os.path.join(out, "base")
        copy_tree(base)
        outcomes, output = run_tests(base, [tests[name][0] for name in names], sim,
                                     args.jobs, args.timeout)
        broken = {name: (outcomes.get(name) or ("no result", None))[0] for name in names
                  if name not in outcomes or outcomes[name][0] is not None}
        for name, reason in sorted(broken.items()):
            print(f"FAIL baseline {name}: {reason}")
        kept = []
        for row, number in runnable:
            if row["test"] in broken:
                results[row["id"]] = ("no baseline", f"{row['test']} fails unmutated")
            else:
                kept.append((row, number))
        runnable = kept

    # mutants in parallel
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_row, dict(row, test_line=tests[row["test"]][0]), number,
                               sim, args.timeout, out, build_error)
                   for row, number in runnable]
        for future in concurrent.futures.as_completed(futures):
            row, status, detail = future.result()
            results[row["id"]] = (status, detail)

    # report
    passed, failed, waived = 0, 0, 0
    waivers = [row for row in rows if row["status"] == "waived"]
    for row in rows:
        if row["id"] not in results:
            continue
        status, detail = results[row["id"]]
        label = status.upper()
        if status == "killed":
            passed += 1
        elif status == "survived" and row["status"] == "waived":
            waived += 1
            label, detail = "WAIVED", row["note"] or "no reason given"
            if not row["note"]:
                failed += 1
        elif status in ("survived", "timeout", "crash", "no build", "no result", "no baseline"):
            failed += 1
        print(f"{label} {row['id']} {row['unit']} {row['test']} "
              f"{row['file']}:{row['line']} {row['operator']}: {detail}", flush=True)
    if len(waivers) > MAX_WAIVED:
        print(f"FAIL {len(waivers)} rows waived, at most {MAX_WAIVED} may be")
        failed += 1
    not_run = sum(1 for status, _ in results.values() if status in ("not run", "line gone"))
    print(f"{waived} waived, {not_run} not run")
    print(f"{passed} passed, {failed} failed")

    if args.record:
        removed = {row_id: detail for row_id, (status, detail) in results.items()
                   if status in ("line gone", "no build")}
        kept = []
        for row in rows:
            if row["id"] in removed:
                status = results[row["id"]][0]
                comments.append(f"# {row['id']} left the table: {status}, "
                                f"{row['file']}: {row['old']} -> {row['new']}")
                continue
            if row["id"] in results and row["status"] != "waived":
                row["status"] = results[row["id"]][0].replace(" ", "_")
            kept.append(row)
        write_table(args.table, kept, comments)
    return 1 if failed or passed + failed == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
