#!/usr/bin/env python3
"""Run the synthesis lint of one top and judge its log.

The run passes only when the tool exits 0, its log starts with the tool's
header, and no line reports an error, a latch, a loop or a driver problem.
"""

import argparse
import re
import subprocess
import sys

HEADER = re.compile(r"^generated-by: gatesyn ")
FINDINGS = [
    (re.compile(r"^ERROR:"), "error"),
    (re.compile(r"^Warning: \[LINT-002\]"), "driver or loop"),
    (re.compile(r"latch", re.IGNORECASE), "latch"),
    (re.compile(r"logic loop", re.IGNORECASE), "loop"),
    (re.compile(r"no driver|more than one driver|undriven", re.IGNORECASE), "driver"),
]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--log", required=True)
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("command", nargs=argparse.REMAINDER)
    args = parser.parse_args()
    command = args.command[1:] if args.command[:1] == ["--"] else args.command
    if not command:
        parser.error("no command")

    try:
        result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                text=True, timeout=args.timeout, check=False)
        output, code = result.stdout, result.returncode
    except subprocess.TimeoutExpired as expired:
        output = expired.stdout or ""
        if isinstance(output, bytes):
            output = output.decode(errors="replace")
        code = "timed out"
    except OSError as error:
        output, code = f"cannot run: {error}\n", "could not start"

    with open(args.log, "w", encoding="utf-8") as log:
        log.write(output)

    lines = output.splitlines()
    problems = []
    if isinstance(code, str):
        problems.append(code)
    elif code != 0:
        problems.append(f"exit code {code}")
    if not lines or not HEADER.match(lines[0]):
        problems.append("log has no tool header")
    for number, line in enumerate(lines, 1):
        for pattern, kind in FINDINGS:
            if pattern.search(line):
                problems.append(f"{kind} at log line {number}: {line.strip()}")
                break

    warnings = sum(1 for line in lines if line.startswith("Warning:"))
    if problems:
        print(f"elab FAIL {args.log}")
        for problem in problems:
            print(f"  {problem}")
        return 1
    print(f"elab PASS {args.log} ({warnings} other warnings)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
