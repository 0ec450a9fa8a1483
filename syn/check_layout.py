#!/usr/bin/env python3
"""Layout sign-off check of one unit."""

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CORNER_FIGURES = ("setup_slack", "hold_slack", "clock_latency", "tree_latency_min",
                  "tree_latency_max")
REPORT_KEYS = (
    [f"{figure} {corner}" for figure in CORNER_FIGURES for corner in CORNERS]
    + ["flow_setup_slack", "flow_hold_slack", "cells", "hold_buffers", "area",
       "signal_nets", "unrouted_nets", "drc_markers"]
)
NUMBER = r"-?[0-9]+(?:\.[0-9]+)?(?:[eE][-+]?[0-9]+)?"
HOLD_REPAIR_LOGS = ("4_1_cts.log", "5_1_grt.log")
HOLD_BUFFER_MESSAGE = "RSZ-0032"


def fail(message):
    print(f"ERROR: {message}")
    sys.exit(1)


def read_figures(path, design):
    """Read the figures that the final report hook writes."""
    if not path.is_file():
        fail(f"{path} is missing")
    lines = path.read_text().splitlines()
    if not lines or lines[0] != f"design {design}":
        fail(f"{path} does not start with the design name {design}")
    if lines[-1] != "end":
        fail(f"{path} is cut short, it has no end line")
    figures = {}
    for line in lines[1:-1]:
        match = re.fullmatch(rf"([a-z_]+(?: WC| BC)?) ({NUMBER})", line)
        if not match or match.group(1) not in REPORT_KEYS:
            fail(f"{path}: line not understood: {line!r}")
        if match.group(1) in figures:
            fail(f"{path}: {match.group(1)} given twice")
        figures[match.group(1)] = float(match.group(2))
    missing = [key for key in REPORT_KEYS if key not in figures]
    if missing:
        fail(f"{path} lacks {', '.join(missing)}")
    return figures


def read_metric(path, key):
    """Read one figure from a stage's metrics file."""
    if not path.is_file():
        fail(f"{path} is missing")
    try:
        metrics = json.loads(path.read_text())
    except json.JSONDecodeError as error:
        fail(f"{path} is not valid JSON: {error}")
    if key not in metrics:
        fail(f"{path} lacks {key}")
    return metrics[key]


def count_drc_report(path):
    """Count the violations in the router's final DRC report."""
    if not path.is_file():
        fail(f"{path} is missing")
    return sum(1 for line in path.read_text().splitlines()
               if line.strip().startswith("violation type:"))


def count_hold_buffers(logs):
    """Add up the hold buffers that the repair steps report in the stage logs."""
    for name in HOLD_REPAIR_LOGS:
        if not (logs / name).is_file():
            fail(f"{logs / name} is missing")
    total = 0
    for path in sorted(logs.glob("*.log")):
        for line in path.read_text(errors="replace").splitlines():
            if HOLD_BUFFER_MESSAGE not in line:
                continue
            match = re.fullmatch(r"\[INFO RSZ-0032\] Inserted ([0-9]+) hold buffers\.", line.strip())
            if not match:
                fail(f"{path}: line not understood: {line!r}")
            total += int(match.group(1))
    return total


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--design", required=True)
    parser.add_argument("--flow", required=True, type=Path, help="the flow's work folder")
    parser.add_argument("--out", type=Path, help="summary file to write")
    args = parser.parse_args()

    # Find the run's folders
    part = Path("asap7") / args.design / "base"
    reports = args.flow / "reports" / part
    logs = args.flow / "logs" / part
    print(f"check_layout: reading {reports} and {logs}")

    # Read the figures of every source
    figures = read_figures(reports / "ndb_layout.rpt", args.design)
    route_drc = read_metric(logs / "5_2_route.json", "detailedroute__route__drc_errors")
    report_drc = count_drc_report(reports / "5_route_drc.rpt")
    final_setup = read_metric(logs / "6_report.json", "finish__timing__setup__ws")
    final_hold = read_metric(logs / "6_report.json", "finish__timing__hold__ws")

    inserted_hold = count_hold_buffers(logs)

    # Compare the hook's slack under the flow's constraints with the flow's own
    flow_setup = figures["flow_setup_slack"]
    flow_hold = figures["flow_hold_slack"]
    if abs(final_setup - flow_setup) > 0.5 or abs(final_hold - flow_hold) > 0.5:
        fail(f"worst slacks ({flow_setup}, {flow_hold}) disagree with the final report "
             f"({final_setup}, {final_hold})")

    # Print the unit's figures
    summary = [
        f"design            {args.design}",
        f"cells             {int(figures['cells'])}",
        f"area              {figures['area']:.1f} um2",
    ]
    for corner in CORNERS:
        summary.append(f"setup slack {corner}    {figures[f'setup_slack {corner}']:.1f} ps")
        summary.append(f"hold slack {corner}     {figures[f'hold_slack {corner}']:.1f} ps")
    for corner in CORNERS:
        summary.append(
            f"clock tree {corner}     {figures[f'tree_latency_min {corner}']:.1f} to "
            f"{figures[f'tree_latency_max {corner}']:.1f} ps, ports at "
            f"{figures[f'clock_latency {corner}']:.1f} ps")
    summary += [
        f"hold buffers      {inserted_hold} inserted, {int(figures['hold_buffers'])} in the "
        f"routed design",
        f"flow slack        setup {flow_setup:.1f} ps, hold {flow_hold:.1f} ps",
        f"DRC violations    {route_drc} (router), {report_drc} (report), "
        f"{int(figures['drc_markers'])} (markers)",
        f"unrouted nets     {int(figures['unrouted_nets'])} of {int(figures['signal_nets'])}",
    ]
    print("\n".join(summary))
    if args.out:
        args.out.write_text("\n".join(summary) + "\n")

    # Fail on any violation
    problems = []
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if figures[f"{check}_slack {corner}"] < 0:
                problems.append(f"negative {check} slack at {corner}")
    if route_drc or report_drc or figures["drc_markers"]:
        problems.append("router DRC violations")
    if figures["unrouted_nets"]:
        problems.append("unrouted nets")
    if problems:
        fail(f"{args.design}: {', '.join(problems)}")
    print(f"check_layout: {args.design} passed")


if __name__ == "__main__":
    main()
