#!/usr/bin/env python3
"""Synthesis of every unit of one build, and layout of one unit."""

import argparse
import json
import re
import shlex
import shutil
import subprocess
import sys
import time
from pathlib import Path

MEMORY_LIMIT_BITS = 4096
SKIPPED_FOLDERS = {"common", "macros", "pkg"}
UNREAD_MACROS = Path("syn/unread_macros.txt")


class ReportError(Exception):
    pass


def run(command, log, cwd=None, timeout=None):
    start = time.monotonic()
    with open(log, "w", encoding="utf-8") as handle:
        try:
            result = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT, cwd=cwd,
                                    timeout=timeout, check=False)
            code = result.returncode
        except subprocess.TimeoutExpired:
            code = "timed out"
        except OSError as error:
            handle.write(f"cannot run: {error}\n")
            code = "could not start"
    return code, time.monotonic() - start


def flow_settings(flow, work, names):
    command = shlex.split(flow) + [f"WORK_HOME={work}"] + [f"print-{name}" for name in names]
    result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                            check=False)
    if result.returncode != 0:
        raise ReportError(f"the flow could not print its settings:\n{result.stdout}")
    settings = {}
    for line in result.stdout.splitlines():
        name, separator, value = line.partition(": ")
        if separator and name in names:
            settings[name] = value.split()
    missing = [name for name in names if not settings.get(name)]
    if missing:
        raise ReportError(f"the flow has no value for {' '.join(missing)}")
    return settings


def unit_tops(filelist):
    tops = []
    for line in Path(filelist).read_text(encoding="utf-8").splitlines():
        words = line.split("//")[0].split()
        for index, word in enumerate(words):
            if word in ("-f", "-F") and index + 1 < len(words):
                folder = Path(words[index + 1]).parent.name
                if folder not in SKIPPED_FOLDERS and folder != "top":
                    tops.append(f"lug_{folder}")
            elif word.startswith("rtl/top/") and "lug_top" not in tops:
                tops.append("lug_top")
    for top in tops:
        if not list(Path("rtl").glob(f"*/{top}.sv")):
            raise ReportError(f"{filelist} lists {top}, but no rtl/*/{top}.sv exists")
    return tops


def synthesize(args, settings, top, out, stages=False):
    out.mkdir(parents=True, exist_ok=True)
    tie_high = settings["TIEHI_CELL_AND_PORT"]
    tie_low = settings["TIELO_CELL_AND_PORT"]
    macros = [Path(lib).stem for lib in settings["ADDITIONAL_LIBS"]]
    command = shlex.split(args.synth) + [
        "top", top,
        "filelist", f"rtl/lug_{args.build}.f",
        "out", str(out),
        "sdc", settings["SDC_FILE"][0],
        "libs", " ".join(settings["WC_LIB_FILES"]),
        "macros", " ".join(macros),
        "dont_use", " ".join(settings["DONT_USE_CELLS"]),
        "tie_high", " ".join(tie_high),
        "tie_low", " ".join(tie_low),
        "threads", str(args.threads),
        "stages", "1" if stages else "0",
    ]
    for stale in list(out.glob("*.txt")) + [out / f"{top}.v"]:
        stale.unlink(missing_ok=True)
    code, seconds = run(command, out / "synth.log", timeout=args.timeout)
    return code, seconds


def read_fields(path, names):
    fields = {}
    for line in read_text(path).splitlines():
        words = line.split()
        for name in names:
            parts = name.split()
            if words[:len(parts)] == parts and len(words) > len(parts):
                fields[name] = words[len(parts)]
    missing = [name for name in names if name not in fields]
    if missing:
        raise ReportError(f"{path}: no line for {', '.join(missing)}")
    return fields


def read_text(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    text = path.read_text(encoding="utf-8", errors="replace")
    if not text.strip():
        raise ReportError(f"{path} is empty")
    return text


PATH_LINE = re.compile(r"^Path from (\S+) to (\S+): starts at (-?[\d.]+), arrives at (-?[\d.]+), "
                       r"is needed at (-?[\d.]+), slack (-?[\d.]+)$")
CELL_LINE = re.compile(r"^\s+-?[\d.]+\s+[\d.]+\s+[\d.]+\s+\d+\s+\S+")
RESULT_LINE = re.compile(r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); "
                         r"the clock of ([\d.]+) ps is (missed by|met with) ([\d.]+) ps")
MEMORY_LINE = re.compile(r"^(\S+) (\S+): (\d+) x (\d+) = (\d+) bits")


def read_paths(path):
    paths = []
    for line in read_text(path).splitlines():
        match = PATH_LINE.match(line)
        if match:
            start, end, _, _, _, slack = match.groups()
            paths.append({"start": start, "end": end, "slack": float(slack), "depth": -1})
        elif paths and CELL_LINE.match(line):
            paths[-1]["depth"] += 1
    if not paths:
        raise ReportError(f"{path}: no path could be read")
    return paths


def is_register_pin(name):
    return "/" in name


def unread_macros(top):
    prefixes = []
    for number, line in enumerate(read_text(UNREAD_MACROS).splitlines(), 1):
        words = line.split("#", 1)[0].split()
        if not words:
            continue
        if len(words) != 2:
            raise ReportError(f"{UNREAD_MACROS}:{number}: expected a top and an instance prefix")
        if words[0] == top:
            prefixes.append(words[1])
    return prefixes


def read_macros(out, top):
    path = out / "macros.txt"
    counts = read_fields(path, ["rtl", "netlist"])
    names = {"rtl_cell": [], "netlist_cell": []}
    for line in read_text(path).splitlines():
        words = line.split()
        if words and words[0] in names:
            if len(words) != 2:
                raise ReportError(f"{path}: cannot read '{line}'")
            names[words[0]].append(words[1])
    rtl, netlist = set(names["rtl_cell"]), set(names["netlist_cell"])
    if len(rtl) != int(counts["rtl"]) or len(netlist) != int(counts["netlist"]):
        raise ReportError(f"{path}: the macro names do not add up to the counts")
    prefixes = unread_macros(top)
    missing = sorted(rtl - netlist)
    removed = [name for name in missing if any(name.startswith(prefix) for prefix in prefixes)]
    lost = [name for name in missing if name not in removed]
    return {"rtl": len(rtl), "netlist": len(netlist), "removed": removed, "lost": lost,
            "extra": sorted(netlist - rtl)}


def read_unit(out, top):
    log = read_text(out / "synth.log")
    lines = log.splitlines()
    if not lines[0].startswith("generated-by: gatesyn "):
        raise ReportError(f"{out / 'synth.log'} has no tool header")
    errors = [line for line in lines if line.startswith("ERROR")]
    if errors:
        raise ReportError(f"{out / 'synth.log'}: {errors[0]}")
    matches = [RESULT_LINE.search(line) for line in lines]
    matches = [match for match in matches if match]
    if len(matches) != 1:
        raise ReportError(f"{out / 'synth.log'}: the result note could not be read")
    cells, registers, area, period, verdict, margin = matches[0].groups()
    slack = -float(margin) if verdict == "missed by" else float(margin)

    results = read_fields(out / "results.txt", ["cells", "registers", "area", "worst slack"])
    if int(results["cells"]) != int(cells):
        raise ReportError(f"{out}: results.txt and the log disagree on the cell count")

    paths = read_paths(out / "estimate.txt")
    worst = min(paths, key=lambda path: path["slack"])
    internal = [path for path in paths if is_register_pin(path["start"]) and is_register_pin(path["end"])]
    worst_internal = min(internal, key=lambda path: path["slack"]) if internal else None

    macros = read_macros(out, top)
    large_memories = []
    for line in read_text(out / "memories.txt").splitlines():
        match = MEMORY_LINE.match(line)
        if match and int(match.group(5)) > MEMORY_LIMIT_BITS:
            large_memories.append(f"{match.group(2)} ({match.group(5)} bits)")
        elif not match and not line.startswith("#"):
            raise ReportError(f"{out / 'memories.txt'}: cannot read '{line}'")
    if not (out / f"{top}.v").is_file():
        raise ReportError(f"{out}: no netlist was written")

    return {
        "top": top,
        "cells": int(cells),
        "registers": int(registers),
        "area": float(area),
        "period": float(period),
        "slack": slack,
        "ideal_slack": float(results["worst slack"]),
        "worst": worst,
        "worst_internal": worst_internal,
        "paths": paths,
        "macros_rtl": macros["rtl"],
        "macros_netlist": macros["netlist"],
        "macros_removed": macros["removed"],
        "macros_lost": macros["lost"],
        "macros_extra": macros["extra"],
        "large_memories": large_memories,
        "macros_ok": not macros["lost"] and not macros["extra"] and not large_memories,
    }


def rst_table(header, rows):
    widths = [max(len(str(row[column])) for row in [header] + rows) for column in range(len(header))]
    rule = "  ".join("=" * width for width in widths)
    lines = [rule, "  ".join(str(cell).ljust(width) for cell, width in zip(header, widths)).rstrip(), rule]
    for row in rows:
        lines.append("  ".join(str(cell).ljust(width) for cell, width in zip(row, widths)).rstrip())
    lines.append(rule)
    return "\n".join(lines)


def summary_table(units):
    header = ["Unit", "Cells", "Registers", "Area (um2)", "Slack (ps)", "Worst path",
              "Depth", "Reg-to-reg slack (ps)", "Macros (RTL/netlist)"]
    rows = []
    for unit in units:
        worst = unit["worst"]
        internal = unit["worst_internal"]
        macros = f"{unit['macros_rtl']}/{unit['macros_netlist']}"
        if unit["macros_removed"]:
            macros += f" ({len(unit['macros_removed'])} unread)"
        if not unit["macros_ok"]:
            macros += " MISMATCH"
        rows.append([
            unit["top"], unit["cells"], unit["registers"], f"{unit['area']:.0f}", f"{unit['slack']:.0f}",
            f"{worst['start']} -> {worst['end']}", worst["depth"],
            f"{internal['slack']:.0f}" if internal else "none", macros,
        ])
    return rst_table(header, rows)


def command_units(args):
    out = Path(args.out) / args.build
    out.mkdir(parents=True, exist_ok=True)
    settings = flow_settings(args.flow, out / "flow", FLOW_NAMES)
    tops = args.tops.split() if args.tops else unit_tops(f"rtl/lug_{args.build}.f")
    if not tops:
        print("synth: no unit top is listed")
        return 1

    units, failures = [], []
    for top in tops:
        unit_out = out / top
        code, seconds = synthesize(args, settings, top, unit_out)
        if code != 0:
            failures.append(f"{top}: synthesis ended with {code} ({unit_out / 'synth.log'})")
            print(f"synth FAIL {top} ({code}, {seconds:.0f} s)")
            continue
        try:
            unit = read_unit(unit_out, top)
        except ReportError as error:
            failures.append(f"{top}: {error}")
            print(f"synth FAIL {top}: {error}")
            continue
        unit["seconds"] = seconds
        units.append(unit)
        state = "met" if unit["slack"] >= 0 else "NEGATIVE SLACK"
        print(f"synth done {top}: {unit['cells']} cells, slack {unit['slack']:.0f} ps ({state}), "
              f"{seconds:.0f} s")

    table = summary_table(units) if units else ""
    (out / "summary.rst").write_text(table + "\n", encoding="utf-8")
    (out / "summary.json").write_text(json.dumps(units, indent=1) + "\n", encoding="utf-8")
    if table:
        print(table)
    for unit in units:
        if unit["slack"] < 0:
            print(f"negative slack: {unit['top']} {unit['slack']:.0f} ps, "
                  f"{unit['worst']['start']} -> {unit['worst']['end']}")
        for name in unit["macros_removed"]:
            print(f"unread macro removed: {unit['top']} {name} (listed in {UNREAD_MACROS})")
        if not unit["macros_ok"]:
            print(f"macro mismatch: {unit['top']} has {unit['macros_rtl']} in the RTL and "
                  f"{unit['macros_netlist']} in the netlist, large flop memories: "
                  f"{', '.join(unit['large_memories']) or 'none'}")
            for name in unit["macros_lost"]:
                print(f"  missing from the netlist: {name}")
            for name in unit["macros_extra"]:
                print(f"  not in the RTL: {name}")
    for failure in failures:
        print(f"failed: {failure}")
    bad_macros = [unit for unit in units if not unit["macros_ok"]]
    return 1 if failures or bad_macros else 0


FLOW_NAMES = ["WC_LIB_FILES", "ADDITIONAL_LIBS", "DONT_USE_CELLS", "TIEHI_CELL_AND_PORT",
              "TIELO_CELL_AND_PORT", "SDC_FILE", "PLATFORM"]


def drc_count(report):
    if not report.is_file():
        raise ReportError(f"{report} is missing")
    text = report.read_text(encoding="utf-8", errors="replace")
    count = len(re.findall(r"^\s*violation type", text, flags=re.MULTILINE))
    if text.strip() and not count:
        raise ReportError(f"{report} holds text that is no violation list")
    return count


def read_signoff(path):
    values = {}
    for line in read_text(path).splitlines():
        words = line.split()
        if len(words) != 2:
            raise ReportError(f"{path}: cannot read '{line}'")
        values[words[0]] = words[1]
    return values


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
    router = Path(args.router)
    if not args.router or not router.is_file():
        print(f"pnr: the router '{args.router}' is not installed")
        return 1
    out = Path(args.out).resolve() / args.unit
    if out.exists():
        shutil.rmtree(out)
    out.mkdir(parents=True)
    steps = []

    def step(name, code, seconds, detail=""):
        state = "pass" if code == 0 else f"FAIL ({code})"
        steps.append((name, state, f"{seconds:.0f} s", detail))
        print(f"pnr {name}: {state}, {seconds:.0f} s {detail}".rstrip())
        return code == 0

    def finish():
        table = rst_table(["Step", "Result", "Time", "Detail"], [list(row) for row in steps])
        (out / "summary.rst").write_text(table + "\n", encoding="utf-8")
        print(table)
        return 0 if steps and all(row[1] == "pass" for row in steps) else 1

    settings = flow_settings(args.flow, out / "flow", FLOW_NAMES)

    synth_out = out / "synth"
    code, seconds = synthesize(args, settings, args.unit, synth_out, stages=True)
    detail = ""
    if code == 0:
        try:
            unit = read_unit(synth_out, args.unit)
            detail = f"{unit['cells']} cells, estimated slack {unit['slack']:.0f} ps"
            if unit["cells"] > args.max_cells:
                detail += f", over {args.max_cells} cells"
                code = "too large"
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
        signoff = read_signoff(reports / "6_signoff.txt")
        slacks = {key: float(value) for key, value in signoff.items() if key != "routed"}
        if "routed" not in signoff or len(slacks) != 4:
            raise ReportError(f"{reports / '6_signoff.txt'} lacks a corner or the routing state")
        untimed = [key for key, slack in slacks.items() if abs(slack) >= 1e29]
        if untimed:
            raise ReportError(f"no path is timed for {' '.join(untimed)}")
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
    shutil.copy(synth_out / "reference.v", inputs / "reference.v")
    shutil.copy(synth_out / "reference.v.boxes", inputs / "reference.v.boxes")
    shutil.copy(results / "6_final.v", inputs / f"{args.unit}.v")
    shutil.copytree(synth_out / "stages", inputs / "stages")
    write_job(equivalence, args.unit, settings)
    command = shlex.split(args.equiv) + ["--config", "job.yaml"]
    code, seconds = run(command, out / "equivalence.log", cwd=equivalence, timeout=args.equiv_timeout)
    verdicts = []
    if (equivalence / "eqcheck.log").is_file():
        verdicts = re.findall(r"Verdict: ([A-Z_]+ \(exit \d+\))",
                              (equivalence / "eqcheck.log").read_text(encoding="utf-8", errors="replace"))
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
