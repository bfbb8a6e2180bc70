#!/usr/bin/env python3
"""Read the layout reports of each unit and fail on any miss or missing report."""

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
STEPS = ("synthesis", "layout", "equivalence")


class Miss(Exception):
    pass


def read(path):
    if not path.is_file() or not path.read_text(encoding="utf-8", errors="replace").strip():
        raise Miss(f"{path} is missing or empty")
    return path.read_text(encoding="utf-8", errors="replace")


def check(folder, top, row, misses):
    """Fill one row of the table and list the misses of one unit."""
    record = {}
    for line in read(folder / "run.txt").splitlines():
        key, _, value = line.partition(" ")
        record[key] = value.split()
    row["commit"] = record.get("commit", ["-"])[0]
    row["cells"] = record.get("cells", ["-"])[0]
    minutes = 0.0
    for step in STEPS:
        if len(record.get(step, [])) != 2:
            misses.append(f"{step} did not run or left no result")
            continue
        result, seconds = record[step]
        minutes += float(seconds) / 60
        row[step] = result
        if result not in ("pass", "equivalent"):
            misses.append(f"{step} {result}")
    row["minutes"] = f"{minutes:.1f}"

    reports = folder / "flow" / "reports" / "asap7" / top / "base"
    logs = folder / "flow" / "logs" / "asap7" / top / "base"
    if not (reports / "5_route_drc.rpt").is_file():
        raise Miss("the router left no DRC report")
    drc = (reports / "5_route_drc.rpt").read_text(encoding="utf-8", errors="replace")
    violations = len(re.findall(r"^\s*violation type", drc, flags=re.MULTILINE))
    if drc.strip() and not violations:
        raise Miss("5_route_drc.rpt holds text that is no violation list")
    row["drc"] = str(violations)
    if violations:
        misses.append(f"{violations} router DRC violations")

    metrics = json.loads(read(logs / "6_report.json"))
    try:
        row["core"] = f"{metrics['finish__design__core__area']:.0f}"
        row["utilization"] = f"{100 * metrics['finish__design__instance__utilization']:.0f}%"
    except KeyError as error:
        raise Miss(f"6_report.json has no {error}") from error

    signoff = dict(line.split() for line in read(reports / "6_signoff.txt").splitlines())
    row["routed"] = "yes" if signoff.get("routed") == "1" else "no"
    if signoff.get("routed") != "1":
        misses.append("not every net is routed")
    if "drc" not in signoff or not (reports / "6_drc.rpt").is_file():
        raise Miss("the final design rule check left no count or no report")
    final = (reports / "6_drc.rpt").read_text(encoding="utf-8", errors="replace")
    final_violations = len(re.findall(r"^\s*violation type", final, flags=re.MULTILINE))
    if final_violations != int(signoff["drc"]) or (final.strip() and not final_violations):
        raise Miss("6_drc.rpt does not hold the count of 6_signoff.txt")
    row["final drc"] = str(final_violations)
    if final_violations:
        misses.append(f"{final_violations} violations in the final design rule check (6_drc.rpt)")
    for corner in CORNERS:
        for name, key in (("setup", "max"), ("hold", "min")):
            if f"{corner}_{key}" not in signoff:
                raise Miss(f"6_signoff.txt has no {name} slack at {corner}")
            slack = float(signoff[f"{corner}_{key}"])
            if abs(slack) >= 1e29:
                raise Miss(f"no path is timed for {name} at {corner}")
            row[f"{name} {corner}"] = f"{slack:.1f}"
            if slack < 0:
                misses.append(f"{name} at {corner} {slack:.1f} ps")


def rst_table(header, rows):
    widths = [max(len(str(row[column])) for row in [header] + rows) for column in range(len(header))]
    rule = "  ".join("=" * width for width in widths)
    body = ["  ".join(str(cell).ljust(width) for cell, width in zip(row, widths)).rstrip()
            for row in [header] + rows]
    return "\n".join([rule, body[0], rule] + body[1:] + [rule])


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True, help="folder with one folder per unit")
    parser.add_argument("tops", nargs="+")
    args = parser.parse_args()
    columns = ["top", "commit", "cells", "core", "utilization", "routed", "drc", "final drc",
               "setup WC", "setup BC", "hold WC", "hold BC", "equivalence", "minutes"]
    rows, failed = [], []
    for top in args.tops:
        row, misses = {"top": top}, []
        try:
            check(Path(args.out) / top, top, row, misses)
        except (Miss, OSError, ValueError) as error:
            misses.append(str(error))
        row["result"] = "pass" if not misses else "FAIL"
        rows.append([row.get(column, "-") for column in columns + ["result"]])
        failed += [f"{top}: {miss}" for miss in misses]
    table = rst_table(["Unit", "Commit", "Cells", "Core (um2)", "Util.", "Routed", "DRC", "Final DRC",
                       "Setup WC (ps)", "Setup BC (ps)", "Hold WC (ps)", "Hold BC (ps)",
                       "Equivalence", "Minutes", "Result"], rows)
    (Path(args.out) / "summary.rst").write_text(table + "\n", encoding="utf-8")
    print(table)
    for line in failed:
        print(f"miss: {line}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
