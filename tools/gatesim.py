#!/usr/bin/env python3
"""Run one unit or top-level test on a netlist instead of its RTL, from X."""

import argparse
import glob
import os
import sys
from pathlib import Path

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run_tests  # noqa: E402

# RTL folders that the netlist does not replace: packages and macro models
KEPT_FOLDERS = ("rtl/pkg/", "rtl/macros/")
SMALL_DEFINE = "LUG_BUILD_SMALL"
# leaves out the testbench probes that name the RTL hierarchy
NETLIST_DEFINE = "+define+LUG_TB_NETLIST"


class ListError(Exception):
    pass


def expand(path, words):
    try:
        text = Path(path).read_text(encoding="utf-8")
    except OSError as error:
        raise ListError(f"{path}: {error}") from error
    tokens = []
    for line in text.splitlines():
        tokens += line.split("//")[0].split()
    index = 0
    while index < len(tokens):
        token = tokens[index]
        if token in ("-f", "-F"):
            if index + 1 == len(tokens):
                raise ListError(f"{path}: {token} without a file")
            expand(tokens[index + 1], words)
            index += 2
            continue
        words.append(token)
        index += 1
    return words


def netlist_list(test, netlist, cells, build):
    words = expand(test.filelist, [])
    options, packages, macros, bench, defines = [], [], [], [], set()
    for word in words:
        if word.startswith("+define+"):
            defines.update(name for name in word.split("+")[2:] if name)
            options.append(word)
        elif word.startswith("+") or word.startswith("-"):
            options.append(word)
        elif word.startswith(KEPT_FOLDERS[0]):
            packages.append(word)
        elif word.startswith(KEPT_FOLDERS[1]):
            macros.append(word)
        elif not word.startswith("rtl/"):
            bench.append(word)
    if (SMALL_DEFINE in defines) != (build == "small"):
        raise ListError(f"{test.filelist} is not a list of the {build} build")
    if not bench:
        raise ListError(f"{test.filelist} names no testbench file")
    ordered = list(dict.fromkeys(options + [NETLIST_DEFINE] + packages + macros + [netlist] + cells
                                 + bench))
    return ordered


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True, help="command with {filelist} {top} {seed} {plusargs}")
    parser.add_argument("--unit", required=True)
    parser.add_argument("--build", choices=("large", "small"), required=True)
    parser.add_argument("--test", required=True, help="name of a test line")
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--cells", required=True, help="glob patterns of the cell models")
    parser.add_argument("--out", required=True)
    parser.add_argument("--timeout", type=int, default=1800)
    args = parser.parse_args()

    netlist = Path(args.netlist)
    if not netlist.is_file():
        print(f"gatesim: no netlist {netlist}; synthesize {args.unit} of the {args.build} build first")
        return 1
    cells = sorted({path for pattern in args.cells.split() for path in glob.glob(pattern)})
    if not cells:
        print(f"gatesim: no cell model matches '{args.cells}'")
        return 1

    lists = sorted(glob.glob("dv/unit/*/tests.txt")) + ["dv/top/tests.txt"]
    tests, problems = run_tests.parse_lists(lists)
    matches = [test for test in tests if test.name == args.test]
    if not matches:
        print(f"gatesim: no test named {args.test}")
        for problem in problems:
            print(f"gatesim: {problem}")
        return 1
    test = matches[0]
    if test.random_init:
        print(f"gatesim: {args.test} starts from a random state, not from X")
        return 1

    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    try:
        words = netlist_list(test, str(netlist), cells, args.build)
    except ListError as error:
        print(f"gatesim: {error}")
        return 1
    filelist = out / f"{args.unit}_{args.build}.f"
    filelist.write_text("\n".join(words) + "\n", encoding="utf-8")

    test.filelist = str(filelist)
    test.name = f"{args.test}_gates"
    _, reason, seconds, log = run_tests.run_test(test, args.sim, "", str(out), args.timeout)
    state = "PASS" if reason is None else f"FAIL ({reason})"
    print(f"gatesim {state} {args.test} on {netlist}, {seconds:.0f} s, log {log}")
    return 0 if reason is None else 1


if __name__ == "__main__":
    sys.exit(main())
