#!/usr/bin/env python3
"""Layout figures of one design from the flow's reports, and whether it closed."""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")

FIGURE_LINES = [
    (re.compile(r"^slack (\w+) (setup|hold) (-?\d+(?:\.\d+)?)$"), "slack"),
    (re.compile(r"^cells (\d+)$"), "cells"),
    (re.compile(r"^macros (\d+)$"), "macros"),
    (re.compile(r"^cell area (\d+(?:\.\d+)?)$"), "cell_area"),
    (re.compile(r"^die area (\d+(?:\.\d+)?)$"), "die_area"),
    (re.compile(r"^unrouted nets (\d+)$"), "unrouted"),
    (re.compile(r"^router markers (\d+)$"), "markers"),
]

# Lines of the router's DRC report; each violation starts with its type
DRC_START = re.compile(r"^violation type: \S.*$")
DRC_DETAIL = re.compile(r"^\s+(srcs:.*|congestion information:.*|bbox = .*|comment:.*)$")


class ReportError(Exception):
    pass


def read_report(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text().splitlines()


def parse_figures(path):
    figures = {"slack": {}}
    for number, line in enumerate(read_report(path), 1):
        if not line.strip():
            continue
        for pattern, key in FIGURE_LINES:
            match = pattern.match(line)
            if not match:
                continue
            if key == "slack":
                corner, check, value = match.groups()
                figures["slack"][(corner, check)] = float(value)
            elif key in ("cell_area", "die_area"):
                figures[key] = float(match.group(1))
            else:
                figures[key] = int(match.group(1))
            break
        else:
            raise ReportError(f"{path}:{number}: cannot parse: {line}")

    for key in ("cells", "macros", "cell_area", "die_area", "unrouted", "markers"):
        if key not in figures:
            raise ReportError(f"{path}: no line for {key.replace('_', ' ')}")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if (corner, check) not in figures["slack"]:
                raise ReportError(f"{path}: no {check} slack at corner {corner}")
    return figures


def count_drc(path):
    violations = 0
    for number, line in enumerate(read_report(path), 1):
        if not line.strip():
            continue
        if DRC_START.match(line):
            violations += 1
        elif not (violations and DRC_DETAIL.match(line)):
            raise ReportError(f"{path}:{number}: cannot parse: {line}")
    return violations


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--design", required=True, help="design name, as the flow's DESIGN_NICKNAME")
    parser.add_argument("--flow", required=True, type=Path, help="the flow's WORK_HOME")
    parser.add_argument("--platform", default="asap7")
    args = parser.parse_args()

    reports = args.flow / "reports" / args.platform / args.design / "base"
    try:
        figures = parse_figures(reports / "6_figures.rpt")
        drc = count_drc(reports / "5_route_drc.rpt")
        # The report and the database must agree, so a report that was not written in full is caught
        if drc != figures["markers"]:
            raise ReportError(f"{drc} violations in the DRC report, {figures['markers']} in the layout")
    except ReportError as error:
        print(f"{args.design}: {error}")
        return 1

    print(f"layout of {args.design} at 575 MHz")
    print(f"{'corner':8} {'setup (ps)':>11} {'hold (ps)':>10}")
    for corner in CORNERS:
        setup = figures["slack"][(corner, "setup")]
        hold = figures["slack"][(corner, "hold")]
        print(f"{corner:8} {setup:11.2f} {hold:10.2f}")
    print(f"cells {figures['cells']}, macros {figures['macros']}")
    print(f"cell area {figures['cell_area']:.1f} um2, die area {figures['die_area']:.1f} um2")
    print(f"router DRC violations {drc}, unrouted nets {figures['unrouted']}")

    faults = []
    for (corner, check), slack in sorted(figures["slack"].items()):
        if slack < 0:
            faults.append(f"negative {check} slack at {corner}")
    if drc:
        faults.append("router DRC violations")
    if figures["unrouted"]:
        faults.append("unrouted nets")
    if faults:
        print(f"{args.design}: not closed: {', '.join(faults)}")
        return 1
    print(f"{args.design}: closed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
