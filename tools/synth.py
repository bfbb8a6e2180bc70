#!/usr/bin/env python3
"""Synthesis of every unit of one build, and layout of one unit."""

import argparse
import re
import shlex
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

MEMORY_LIMIT_BITS = 4096
UNREAD_MACROS = Path("syn/unread_macros.txt")
FLOW_NAMES = ["WC_LIB_FILES", "ADDITIONAL_LIBS", "DONT_USE_CELLS", "TIEHI_CELL_AND_PORT",
              "TIELO_CELL_AND_PORT", "SDC_FILE", "PLATFORM"]
RESULT_LINE = re.compile(r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); "
                         r"the clock of ([\d.]+) ps is (missed by|met with) ([\d.]+) ps")
PATH_LINE = re.compile(r"^Path from (\S+) to (\S+): .*, slack (-?[\d.]+)$")
MEMORY_LINE = re.compile(r"^(\S+) (\S+): (\d+) x (\d+) = (\d+) bits")


class ReportError(Exception):
    pass


def run(command, log, cwd=None, timeout=None):
    start = time.monotonic()
    with open(log, "w", encoding="utf-8") as handle:
        try:
            code = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT, cwd=cwd,
                                  timeout=timeout, check=False).returncode
        except subprocess.TimeoutExpired:
            code = "timed out"
        except OSError as error:
            handle.write(f"cannot run: {error}\n")
            code = "could not start"
    return code, time.monotonic() - start


def read_text(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    text = path.read_text(encoding="utf-8", errors="replace")
    if not text.strip():
        raise ReportError(f"{path} is empty")
    return text


def flow_settings(flow, work):
    command = shlex.split(flow) + [f"WORK_HOME={work}"] + [f"print-{name}" for name in FLOW_NAMES]
    result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                            check=False)
    settings = {}
    for line in result.stdout.splitlines():
        name, separator, value = line.partition(": ")
        if separator and name in FLOW_NAMES:
            settings[name] = value.split()
    missing = [name for name in FLOW_NAMES if not settings.get(name)]
    if result.returncode != 0 or missing:
        raise ReportError(f"the flow gave no value for {' '.join(missing)}:\n{result.stdout}")
    return settings


def unit_tops(filelist):
    tops = []
    for line in Path(filelist).read_text(encoding="utf-8").splitlines():
        words = line.split("//")[0].split()
        for index, word in enumerate(words[:-1]):
            folder = Path(words[index + 1]).parent.name
            if word in ("-f", "-F") and folder not in ("common", "macros", "pkg", "top"):
                tops.append(f"lug_{folder}")
        if any(word.startswith("rtl/top/") for word in words) and "lug_top" not in tops:
            tops.append("lug_top")
    return tops


def synthesize(args, settings, top, out, stages=False):
    out.mkdir(parents=True, exist_ok=True)
    for stale in list(out.glob("*.txt")) + [out / f"{top}.v"]:
        stale.unlink(missing_ok=True)
    command = shlex.split(args.synth) + [
        "top", top,
        "filelist", f"rtl/lug_{args.build}.f",
        "out", str(out),
        "sdc", settings["SDC_FILE"][0],
        "libs", " ".join(settings["WC_LIB_FILES"]),
        "macros", " ".join(Path(lib).stem for lib in settings["ADDITIONAL_LIBS"]),
        "dont_use", " ".join(settings["DONT_USE_CELLS"]),
        "tie_high", " ".join(settings["TIEHI_CELL_AND_PORT"]),
        "tie_low", " ".join(settings["TIELO_CELL_AND_PORT"]),
        "threads", str(args.threads),
        "stages", "1" if stages else "0",
    ]
    return run(command, out / "synth.log", timeout=args.timeout)


def unread_waivers(top):
    """Memory prefix and the number of its tiles that may be missing, for one top."""
    waivers = {}
    for line in read_text(UNREAD_MACROS).splitlines():
        words = line.split("#", 1)[0].split()
        if not words:
            continue
        if len(words) != 3 or not words[2].isdigit() or int(words[2]) == 0:
            raise ReportError(f"{UNREAD_MACROS}: cannot read '{line}'")
        if words[0] == top:
            if words[1] in waivers:
                raise ReportError(f"{UNREAD_MACROS}: {top} {words[1]} is listed twice")
            waivers[words[1]] = int(words[2])
    return waivers


def check_macros(out, top):
    names = {"rtl": set(), "netlist": set()}
    counts = {}
    for line in read_text(out / "macros.txt").splitlines():
        words = line.split()
        if len(words) == 2 and words[0] in ("rtl_cell", "netlist_cell"):
            names[words[0].split("_")[0]].add(words[1])
        elif len(words) == 2 and words[0] in ("rtl", "netlist"):
            counts[words[0]] = int(words[1])
        else:
            raise ReportError(f"{out / 'macros.txt'}: cannot read '{line}'")
    if counts != {key: len(value) for key, value in names.items()}:
        raise ReportError(f"{out / 'macros.txt'}: the macro names do not add up to the counts")
    waivers = unread_waivers(top)
    waived = {prefix: [] for prefix in waivers}
    lost = []
    for name in sorted(names["rtl"] - names["netlist"]):
        prefix = next((prefix for prefix in waivers if name.startswith(prefix)), None)
        if prefix is None:
            lost.append(name)
        else:
            waived[prefix].append(name)
    problems = [f"missing from the netlist: {name}" for name in lost]
    for prefix, tiles in waived.items():
        for name in tiles:
            print(f"synth {top}: unread macro removed: {name}")
        if len(tiles) > waivers[prefix]:
            problems.append(f"{len(tiles)} macros of {prefix} missing from the netlist, "
                            f"{waivers[prefix]} waived")
    problems += [f"not in the RTL: {name}" for name in sorted(names["netlist"] - names["rtl"])]
    for line in read_text(out / "memories.txt").splitlines():
        match = MEMORY_LINE.match(line)
        if not match and not line.startswith("#"):
            raise ReportError(f"{out / 'memories.txt'}: cannot read '{line}'")
        if match and int(match.group(5)) > MEMORY_LIMIT_BITS:
            problems.append(f"flop memory {match.group(2)} of {match.group(5)} bits")
    return len(names["rtl"]), len(names["netlist"]), problems


def read_unit(out, top):
    lines = read_text(out / "synth.log").splitlines()
    if not lines[0].startswith("generated-by: gatesyn "):
        raise ReportError(f"{out / 'synth.log'} has no tool header")
    errors = [line for line in lines if line.startswith("ERROR")]
    results = [match for match in map(RESULT_LINE.search, lines) if match]
    if errors or len(results) != 1:
        raise ReportError(f"{out / 'synth.log'}: {errors[0] if errors else 'no single result note'}")
    cells, registers, area, _, verdict, margin = results[0].groups()
    paths = [match.groups() for match in map(PATH_LINE.match, read_text(out / "estimate.txt")
                                             .splitlines()) if match]
    if not paths:
        raise ReportError(f"{out / 'estimate.txt'}: no path could be read")
    if not (out / f"{top}.v").is_file():
        raise ReportError(f"{out}: no netlist was written")
    rtl, netlist, problems = check_macros(out, top)
    worst = min(paths, key=lambda path: float(path[2]))
    return {"top": top, "cells": int(cells), "registers": int(registers), "area": float(area),
            "slack": -float(margin) if verdict == "missed by" else float(margin),
            "start": worst[0], "end": worst[1], "macros": f"{rtl}/{netlist}", "problems": problems}


def rst_table(header, rows):
    widths = [max(len(str(row[column])) for row in [header] + rows) for column in range(len(header))]
    rule = "  ".join("=" * width for width in widths)
    body = ["  ".join(str(cell).ljust(width) for cell, width in zip(row, widths)).rstrip()
            for row in [header] + rows]
    return "\n".join([rule, body[0], rule] + body[1:] + [rule])


def command_units(args):
    out = Path(args.out) / args.build
    out.mkdir(parents=True, exist_ok=True)
    settings = flow_settings(args.flow, out / "flow")
    tops = args.tops.split() if args.tops else unit_tops(f"rtl/lug_{args.build}.f")
    if not tops:
        print("synth: no unit top is listed")
        return 1
    units, failures = [], []
    for top in tops:
        code, seconds = synthesize(args, settings, top, out / top)
        try:
            if code != 0:
                raise ReportError(f"synthesis ended with {code} ({out / top / 'synth.log'})")
            unit = read_unit(out / top, top)
        except ReportError as error:
            failures.append(f"{top}: {error}")
            print(f"synth FAIL {top}: {error}")
            continue
        units.append(unit)
        failures += [f"{top}: {problem}" for problem in unit["problems"]]
        print(f"synth done {top}: {unit['cells']} cells, slack {unit['slack']:.0f} ps, {seconds:.0f} s")
    rows = [[unit["top"], unit["cells"], unit["registers"], f"{unit['area']:.0f}",
             f"{unit['slack']:.0f}", f"{unit['start']} -> {unit['end']}", unit["macros"]]
            for unit in units]
    table = rst_table(["Unit", "Cells", "Registers", "Area (um2)", "Slack (ps)", "Worst path",
                       "Macros (RTL/netlist)"], rows) if rows else ""
    (out / "summary.rst").write_text(table + "\n", encoding="utf-8")
    print(table)
    failures += [f"{unit['top']}: negative setup slack {unit['slack']:.0f} ps"
                 for unit in units if unit["slack"] < 0]
    for failure in failures:
        print(f"failed: {failure}")
    return 1 if failures else 0


def write_job(folder, unit, settings):
    libs = ", ".join(f"'{lib}'" for lib in settings["WC_LIB_FILES"])
    lines = [
        "input_paths:",
        "  - ['inputs/reference.v', 'inputs/reference.v.boxes']",
        f"  - ['inputs/{unit}.v', 'inputs/reference.v.boxes']",
        f"verilog_design1_top: '{unit}'",
        f"verilog_design2_top: '{unit}'",
        f"liberty_files: [{libs}]",
        "mode: replace",
        "golden_x: free",
        "coarse_cells: true",
        "clock: ['clk_i']",
        "hints: ['inputs/stages']",
        "budget_wall_s: 3600",
        "report_json: 'report.json'",
        "log_file: 'eqcheck.log'",
    ]
    (folder / "job.yaml").write_text("\n".join(lines) + "\n", encoding="utf-8")


def commit_name():
    """The last commit that changed the RTL, marked where the RTL or syn/ differ from it."""
    head = subprocess.run(["git", "log", "-1", "--format=%h", "--", "rtl"], stdout=subprocess.PIPE,
                          text=True, check=False).stdout.strip() or "unknown"
    changes = subprocess.run(["git", "status", "--porcelain", "--", "rtl", "syn"],
                             stdout=subprocess.PIPE, text=True, check=False).stdout.strip()
    return f"{head}+changes" if changes else head


def layout_unit(args, settings, unit, commit):
    """Synthesis, layout and equivalence of one top, recorded in run.txt."""
    out = Path(args.out).resolve() / unit
    shutil.rmtree(out, ignore_errors=True)
    out.mkdir(parents=True)
    record = [f"top {unit}", f"build {args.build}", f"commit {commit}"]

    def note(line):
        record.append(line)
        (out / "run.txt").write_text("\n".join(record) + "\n", encoding="utf-8")
        print(f"pnr {unit}: {line}", flush=True)

    synth_out = out / "synth"
    code, seconds = synthesize(args, settings, unit, synth_out, stages=True)
    if code == 0:
        try:
            report = read_unit(synth_out, unit)
            note(f"cells {report['cells']}")
            if report["problems"]:
                code = "macro-or-memory-fault"
                print(f"pnr {unit}: {report['problems']}")
        except ReportError as error:
            code = "unreadable-report"
            print(f"pnr {unit}: {error}")
    note(f"synthesis {'pass' if code == 0 else str(code).replace(' ', '-')} {seconds:.0f}")
    if code != 0:
        return

    flow_command = shlex.split(args.flow) + [
        f"WORK_HOME={out / 'flow'}", f"DESIGN_NAME={unit}",
        f"SYNTH_NETLIST_FILES={synth_out / f'{unit}.v'}",
        f"OPENROAD_EXE={args.router}", f"NUM_CORES={args.threads}",
    ]
    code, seconds = run(flow_command, out / "flow.log", timeout=args.flow_timeout)
    note(f"layout {'pass' if code == 0 else 'fail'} {seconds:.0f}")
    final = out / "flow" / "results" / settings["PLATFORM"][0] / unit / "base" / "6_final.v"
    if not final.is_file():
        return

    # the checker runs in the real folder with its inputs one folder below
    equivalence = out / "equivalence"
    inputs = equivalence / "inputs"
    inputs.mkdir(parents=True)
    for name in ("reference.v", "reference.v.boxes"):
        shutil.copy(synth_out / name, inputs / name)
    shutil.copy(final, inputs / f"{unit}.v")
    shutil.copytree(synth_out / "stages", inputs / "stages")
    write_job(equivalence, unit, settings)
    command = shlex.split(args.equiv) + ["--config", "job.yaml"]
    code, seconds = run(command, out / "equivalence.log", cwd=equivalence, timeout=args.equiv_timeout)
    log = equivalence / "eqcheck.log"
    verdicts = re.findall(r"Verdict: ([A-Z_]+) \(exit (\d+)\)",
                          log.read_text(encoding="utf-8", errors="replace")) if log.is_file() else []
    if code == 0 and verdicts == [("EQUIVALENT", "0")]:
        result = "equivalent"
    else:
        result = (verdicts[-1][0].lower() if verdicts else "no-verdict") + f"/exit-{code}"
    note(f"equivalence {result} {seconds:.0f}")


def command_pnr(args):
    if not Path(args.router).is_file():
        print(f"pnr: the router '{args.router}' is not installed")
        return 1
    units = args.units.split()
    if not units:
        print("pnr: no unit is named")
        return 1
    Path(args.out).mkdir(parents=True, exist_ok=True)
    settings = flow_settings(args.flow, Path(args.out).resolve() / "flow")
    commit = commit_name()
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        runs = {unit: pool.submit(layout_unit, args, settings, unit, commit) for unit in units}
    status = 0
    for unit, result in runs.items():
        if result.exception():
            print(f"pnr {unit}: stopped by {result.exception()!r}")
            status = 1
    return status


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--synth", required=True, help="command of tools/synth.tcl")
    parser.add_argument("--flow", required=True, help="make command of the layout flow")
    parser.add_argument("--build", default="large")
    parser.add_argument("--out", required=True)
    parser.add_argument("--threads", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=3600)
    commands = parser.add_subparsers(dest="command", required=True)
    units = commands.add_parser("units")
    units.add_argument("--tops", default="")
    pnr = commands.add_parser("pnr")
    pnr.add_argument("--units", required=True)
    pnr.add_argument("--jobs", type=int, default=1)
    pnr.add_argument("--router", required=True)
    pnr.add_argument("--equiv", required=True)
    pnr.add_argument("--flow-timeout", type=int, default=4 * 3600)
    pnr.add_argument("--equiv-timeout", type=int, default=2 * 3600)
    args = parser.parse_args()
    try:
        return command_units(args) if args.command == "units" else command_pnr(args)
    except ReportError as error:
        print(f"{args.command}: {error}")
        return 1


if __name__ == "__main__":
    sys.exit(main())
