#!/usr/bin/env python3
"""Synthesis of every unit of one build, and layout of one unit."""

import argparse
import re
import shlex
import shutil
import subprocess
import sys
import time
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


def unread_prefixes(top):
    prefixes = []
    for line in read_text(UNREAD_MACROS).splitlines():
        words = line.split("#", 1)[0].split()
        if len(words) not in (0, 2):
            raise ReportError(f"{UNREAD_MACROS}: cannot read '{line}'")
        if words and words[0] == top:
            prefixes.append(words[1])
    return prefixes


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
    prefixes = unread_prefixes(top)
    lost = [name for name in names["rtl"] - names["netlist"]
            if not any(name.startswith(prefix) for prefix in prefixes)]
    problems = [f"missing from the netlist: {name}" for name in sorted(lost)]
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
    for unit in units:
        if unit["slack"] < 0:
            print(f"negative slack: {unit['top']} {unit['slack']:.0f} ps")
    for failure in failures:
        print(f"failed: {failure}")
    return 1 if failures else 0


def drc_count(report):
    if not report.is_file():
        raise ReportError(f"{report} is missing")
    text = report.read_text(encoding="utf-8", errors="replace")
    count = len(re.findall(r"^\s*violation type", text, flags=re.MULTILINE))
    if text.strip() and not count:
        raise ReportError(f"{report} holds text that is no violation list")
    return count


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


def command_pnr(args):
    if not Path(args.router).is_file():
        print(f"pnr: the router '{args.router}' is not installed")
        return 1
    out = Path(args.out).resolve() / args.unit
    shutil.rmtree(out, ignore_errors=True)
    out.mkdir(parents=True)
    steps = []

    def step(name, code, seconds, detail=""):
        state = "pass" if code == 0 else f"FAIL ({code})"
        steps.append([name, state, f"{seconds:.0f} s", detail])
        print(f"pnr {name}: {state}, {seconds:.0f} s {detail}".rstrip())
        return code == 0

    def finish():
        table = rst_table(["Step", "Result", "Time", "Detail"], steps)
        (out / "summary.rst").write_text(table + "\n", encoding="utf-8")
        print(table)
        return 0 if steps and all(row[1] == "pass" for row in steps) else 1

    settings = flow_settings(args.flow, out / "flow")
    synth_out = out / "synth"
    code, seconds = synthesize(args, settings, args.unit, synth_out, stages=True)
    detail = ""
    if code == 0:
        try:
            unit = read_unit(synth_out, args.unit)
            detail = f"{unit['cells']} cells, estimated slack {unit['slack']:.0f} ps"
            if unit["problems"] or unit["cells"] > args.max_cells:
                code, detail = "rejected", f"{detail}, {unit['problems'] or 'over the cell limit'}"
        except ReportError as error:
            code, detail = "unreadable report", str(error)
    if not step("synthesis", code, seconds, detail):
        return finish()

    netlist = synth_out / f"{args.unit}.v"
    flow_command = shlex.split(args.flow) + [
        f"WORK_HOME={out / 'flow'}", f"DESIGN_NAME={args.unit}", f"SYNTH_NETLIST_FILES={netlist}",
        f"OPENROAD_EXE={args.router}", f"NUM_CORES={args.threads}",
    ]
    code, seconds = run(flow_command, out / "flow.log", timeout=args.flow_timeout)
    if not step("layout", code, seconds, str(out / "flow.log")):
        return finish()

    platform = settings["PLATFORM"][0]
    reports = out / "flow" / "reports" / platform / args.unit / "base"
    results = out / "flow" / "results" / platform / args.unit / "base"
    try:
        violations = drc_count(reports / "5_route_drc.rpt")
        signoff = dict(line.split() for line in read_text(reports / "6_signoff.txt").splitlines())
        slacks = {key: float(value) for key, value in signoff.items() if key != "routed"}
        if "routed" not in signoff or len(slacks) != 4:
            raise ReportError(f"{reports / '6_signoff.txt'} lacks a corner or the routing state")
        if any(abs(slack) >= 1e29 for slack in slacks.values()):
            raise ReportError("a corner has no timed path")
    except (ReportError, ValueError) as error:
        step("sign-off checks", "unreadable report", 0, str(error))
        return finish()
    routed = signoff["routed"] == "1"
    step("routing", 0 if routed else "unrouted nets", 0, "every net routed" if routed else "")
    step("router DRC", 0 if violations == 0 else "violations", 0, f"{violations} violations")
    for key, slack in sorted(slacks.items()):
        corner, check = key.split("_")
        name = f"{'setup' if check == 'max' else 'hold'} {corner}"
        step(name, 0 if slack >= 0 else "negative slack", 0, f"worst slack {slack:.1f} ps")

    equivalence = out / "equivalence"
    inputs = equivalence / "inputs"
    inputs.mkdir(parents=True)
    for name in ("reference.v", "reference.v.boxes"):
        shutil.copy(synth_out / name, inputs / name)
    shutil.copy(results / "6_final.v", inputs / f"{args.unit}.v")
    shutil.copytree(synth_out / "stages", inputs / "stages")
    write_job(equivalence, args.unit, settings)
    command = shlex.split(args.equiv) + ["--config", "job.yaml"]
    code, seconds = run(command, out / "equivalence.log", cwd=equivalence, timeout=args.equiv_timeout)
    log = equivalence / "eqcheck.log"
    verdicts = re.findall(r"Verdict: ([A-Z_]+ \(exit \d+\))",
                          log.read_text(encoding="utf-8", errors="replace")) if log.is_file() else []
    if code == 0 and verdicts != ["EQUIVALENT (exit 0)"]:
        code = "verdict not read"
    step("equivalence", code, seconds, f"{verdicts[-1] if verdicts else 'no verdict'}, mode replace")
    return finish()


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
    pnr.add_argument("--unit", required=True)
    pnr.add_argument("--router", required=True)
    pnr.add_argument("--equiv", required=True)
    pnr.add_argument("--max-cells", type=int, default=40000)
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
