#!/usr/bin/env python3
"""Layout check"""

import argparse
import re
import sys
from pathlib import Path

NUMBER = r"-?[0-9]+(?:\.[0-9]+)?"


def read_summary(path, corners, problems):
    """Read the layout summary, refusing any line it does not expect."""
    values = {}
    patterns = {
        "design": re.compile(r"^design (\S+)$"),
        "cells": re.compile(r"^cells ([0-9]+)$"),
        "macros": re.compile(r"^macros ([0-9]+)$"),
        "area": re.compile(rf"^area ({NUMBER})$"),
        "nets": re.compile(r"^nets ([0-9]+)$"),
        "unrouted_nets": re.compile(r"^unrouted_nets ([0-9]+)$"),
        "drc_violations": re.compile(r"^drc_violations ([0-9]+)$"),
    }
    slack = re.compile(rf"^(setup|hold) (\S+) ({NUMBER})$")
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip():
            continue
        match = slack.match(line)
        if match:
            check, corner, value = match.groups()
            if corner not in corners:
                problems.append(f"{path}:{number}: unknown corner {corner}")
            values[f"{check} {corner}"] = float(value)
            continue
        for key, pattern in patterns.items():
            match = pattern.match(line)
            if match:
                values[key] = match.group(1)
                break
        else:
            problems.append(f"{path}:{number}: cannot read '{line}'")
    expected = list(patterns) + [f"{check} {corner}" for corner in corners
                                 for check in ("setup", "hold")]
    for key in expected:
        if key not in values:
            problems.append(f"{path}: no line for {key}")
    return values


def count_router_violations(path, problems):
    """Count the violations left in the router's own report."""
    count = 0
    known = re.compile(r"^(violation type:|\s+(srcs|bbox|comment|congestion|layer)\b)")
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip():
            continue
        if not known.match(line):
            problems.append(f"{path}:{number}: cannot read '{line}'")
        elif line.startswith("violation type:"):
            count += 1
    return count


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--params", default="")
    parser.add_argument("--reports", required=True, type=Path)
    parser.add_argument("--results", required=True, type=Path)
    parser.add_argument("--corners", required=True)
    parser.add_argument("--out", required=True, type=Path)
    args = parser.parse_args()
    corners = args.corners.split()
    name = f"{args.unit} {args.params}".strip()
    problems = []
    misses = []

    # Check that every file exists
    summary_path = args.reports / "6_layout_summary.rpt"
    router_path = args.reports / "5_route_drc.rpt"
    netlist_path = args.results / "6_final.v"
    for path in (summary_path, router_path, netlist_path):
        if not path.is_file():
            problems.append(f"missing {path}")
    if problems:
        for problem in problems:
            print(f"check_layout: {problem}")
        print(f"check_layout: {name}: FAILED, the layout did not finish")
        args.out.write_text(f"{name}: failed, the layout did not finish\n")
        return 1

    # Read the reports
    print(f"check_layout: reading {summary_path} and {router_path}")
    values = read_summary(summary_path, corners, problems)
    router = count_router_violations(router_path, problems)
    if values.get("design") not in (None, args.unit):
        problems.append(f"summary is of {values['design']}, not {args.unit}")

    # Judge the figures
    if not problems:
        if int(values["cells"]) == 0 or int(values["nets"]) == 0:
            problems.append("the layout holds no cells or no nets")
        if int(values["unrouted_nets"]) != 0:
            misses.append(f"{values['unrouted_nets']} of {values['nets']} nets unrouted")
        if int(values["drc_violations"]) != 0:
            misses.append(f"{values['drc_violations']} DRC violations in the final check")
        if router != 0:
            misses.append(f"{router} violations left by the router")
        for corner in corners:
            for check in ("setup", "hold"):
                slack = values[f"{check} {corner}"]
                if slack < 0:
                    misses.append(f"{check} slack {slack:.1f} ps at {corner}")

    # Report
    for problem in problems:
        print(f"check_layout: {problem}")
    if problems:
        print(f"check_layout: {name}: FAILED, the reports could not be read")
        args.out.write_text(f"{name}: failed, the reports could not be read\n")
        return 1
    slacks = " ".join(f"{check}_{corner} {values[f'{check} {corner}']:.1f}"
                      for corner in corners for check in ("setup", "hold"))
    row = (f"{name}: cells {values['cells']} macros {values['macros']} area {values['area']} "
           f"{slacks} drc {values['drc_violations']} router_drc {router} "
           f"unrouted {values['unrouted_nets']}")
    for miss in misses:
        print(f"check_layout: miss: {miss}")
    verdict = "FAILED" if misses else "passed"
    print(f"check_layout: {row}")
    print(f"check_layout: {name}: {verdict}")
    args.out.write_text(f"{row} {verdict.lower()}\n")
    return 1 if misses else 0


if __name__ == "__main__":
    sys.exit(main())
