#!/usr/bin/env python3
"""Check one routed unit: its report.txt and the router's DRC report."""

import re
import sys

from check_report import parse_path, split_sections

NUMBER = r"(-?\d+(?:\.\d+)?(?:e[+-]?\d+)?)"
CORNERS = ["WC", "BC"]

SUMMARY_KEYS = {
    "cells": ["standard_cells", "macros"],
    "area": ["standard_cell_um2", "macro_um2", "core_um2", "utilization"],
    "routing": ["signal_nets", "unrouted_nets", "design_is_routed"],
}
CORNER_KEYS = [
    "setup_worst_slack_ps",
    "setup_total_negative_slack_ps",
    "hold_worst_slack_ps",
    "hold_total_negative_slack_ps",
]

# OpenSTA prints a huge slack when a corner has no constrained path at all
NO_PATH_SLACK = 1e29


def parse_values(name, lines, keys):
    values = {}
    for line in lines:
        if not line.strip():
            continue
        match = re.match(r"^(\S+)\s+" + NUMBER + r"\s*$", line)
        if not match:
            raise ValueError(f"[{name}] cannot parse line '{line}'")
        values[match.group(1)] = float(match.group(2))
    for key in keys:
        if key not in values:
            raise ValueError(f"[{name}] has no {key}")
    return values


def count_drc(path):
    with open(path, encoding="utf-8") as report:
        text = report.read()
    entries = len(re.findall(r"^violation type:", text, re.MULTILINE))
    if entries == 0 and text.strip():
        raise ValueError(f"{path}: not empty, but no violation entry parsed")
    return entries


def check(report_path, drc_path):
    with open(report_path, encoding="utf-8") as report:
        sections = split_sections(report.read())

    figures = {}
    for name, keys in SUMMARY_KEYS.items():
        if name not in sections:
            raise ValueError(f"section [{name}] is missing")
        figures[name] = parse_values(name, sections[name], keys)
    if figures["cells"]["standard_cells"] <= 0:
        raise ValueError("the design is empty")

    for corner in CORNERS:
        name = f"corner.{corner}"
        if name not in sections:
            raise ValueError(f"section [{name}] is missing")
        figures[name] = parse_values(name, sections[name], CORNER_KEYS)
        for check_type in ["setup", "hold"]:
            if figures[name][f"{check_type}_worst_slack_ps"] > NO_PATH_SLACK:
                raise ValueError(f"[{name}] has no {check_type} path")
        for delay in ["max", "min"]:
            if f"path.{corner}.{delay}" not in sections:
                raise ValueError(f"section [path.{corner}.{delay}] is missing")
            parse_path(f"{corner}.{delay}", sections[f"path.{corner}.{delay}"])

    figures["drc"] = count_drc(drc_path)

    failures = []
    routing = figures["routing"]
    if routing["unrouted_nets"] > 0:
        failures.append(f"{int(routing['unrouted_nets'])} unrouted nets")
    if routing["design_is_routed"] != 1:
        failures.append(f"the router does not report the design as routed (design_is_routed "
                        f"{routing['design_is_routed']:g})")
    if figures["drc"] > 0:
        failures.append(f"{figures['drc']} router DRC violations")
    for corner in CORNERS:
        for check_type in ["setup", "hold"]:
            slack = figures[f"corner.{corner}"][f"{check_type}_worst_slack_ps"]
            if slack < 0:
                failures.append(f"{check_type} slack {slack:.1f} ps at {corner}")
    return figures, failures


def main():
    if len(sys.argv) != 3:
        print("usage: check_pnr.py REPORT DRC_REPORT", file=sys.stderr)
        return 2
    report_path, drc_path = sys.argv[1], sys.argv[2]
    try:
        figures, failures = check(report_path, drc_path)
    except (OSError, ValueError) as error:
        print(f"check_pnr: {error}", file=sys.stderr)
        return 1

    cells = figures["cells"]
    area = figures["area"]
    slacks = " ".join(
        f"{corner} setup {figures[f'corner.{corner}']['setup_worst_slack_ps']:.1f} "
        f"hold {figures[f'corner.{corner}']['hold_worst_slack_ps']:.1f}"
        for corner in CORNERS)
    print(f"{int(cells['standard_cells'])} cells, {int(cells['macros'])} macros, "
          f"{area['standard_cell_um2'] + area['macro_um2']:.0f} um2, "
          f"{int(figures['routing']['unrouted_nets'])} unrouted, {figures['drc']} DRC, {slacks}")
    for failure in failures:
        print(f"FAIL {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
