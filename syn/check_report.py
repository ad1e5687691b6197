#!/usr/bin/env python3
"""Check the synthesis report of one design and print its figures."""

import re
import sys

NUMBER = r"(-?\d+(?:\.\d+)?)"

SUMMARY_KEYS = {
    "cells": ["standard_cells", "macros", "instances"],
    "area": ["standard_cell_um2", "macro_um2", "total_um2"],
    "setup": ["worst_slack_ps", "total_negative_slack_ps"],
}

# Every design's report must have each of its groups
PATH_GROUPS = {
    "hc_bpu_top": [
        "worst",
        "s1_s0_loop",
        "s1_s0_write_enable",
        "tage_hash_s1",
        "tage_pred_s2",
        "override_kill",
        "override_restore",
        "override_pc",
        "ghr_refold",
        "fold_update_s1",
        "outgoing_read_s1",
        "upd_tage_u2",
        "upd_u2",
        "wbuf_tage_compare",
        "ftq_flush_free",
        "regs",
        "itp_lookup_out",
        "itp_override_kill",
        "itp_override_restore",
        "itp_override_pc",
        "itp_ftq_write",
        "itp_alloc_out",
        "itp_retire_out",
        "itp_outcome_out",
    ],
    "hc_itp_top": [
        "worst",
        "lookup_hash_i1",
        "bypass_i1",
        "pred_i2",
        "pred_out",
        "alloc_in",
        "retire_in",
        "record_t2",
        "train_t3",
        "table_write",
        "regs",
    ],
}


def split_sections(text):
    sections = {}
    name = None
    for line in text.splitlines():
        header = re.match(r"^\[(\S+)\]\s*$", line)
        if header:
            name = header.group(1)
            if name in sections:
                raise ValueError(f"section [{name}] appears twice")
            sections[name] = []
        elif name is not None:
            sections[name].append(line)
    return sections


def parse_values(name, lines):
    values = {}
    for line in lines:
        if not line.strip():
            continue
        match = re.match(r"^(\S+)\s+" + NUMBER + r"\s*$", line)
        if not match:
            raise ValueError(f"[{name}] cannot parse line '{line}'")
        values[match.group(1)] = float(match.group(2))
    return values


def parse_path(name, lines):
    text = "\n".join(lines)
    if "No paths found" in text:
        raise ValueError(f"[path.{name}] reports no path")
    start = re.search(r"^Startpoint:\s+(\S+)", text, re.MULTILINE)
    end = re.search(r"^Endpoint:\s+(\S+)", text, re.MULTILINE)
    slack = re.search(r"^\s*" + NUMBER + r"\s+slack \((MET|VIOLATED)\)", text, re.MULTILINE)
    if not (start and end and slack):
        raise ValueError(f"[path.{name}] has no startpoint, endpoint or slack")
    value = float(slack.group(1))
    if (value < 0) != (slack.group(2) == "VIOLATED"):
        raise ValueError(f"[path.{name}] slack sign disagrees with its verdict")
    return start.group(1), end.group(1), value


def check(path, design):
    if design not in PATH_GROUPS:
        raise ValueError(f"no path groups are known for {design}")
    with open(path, encoding="utf-8") as report:
        text = report.read()
    title = re.match(r"^Hogchoker-BPU synthesis, (\S+) on ", text)
    if not title or title.group(1) != design:
        raise ValueError(f"the report is not one of {design}")
    sections = split_sections(text)

    summary = {}
    for name, keys in SUMMARY_KEYS.items():
        if name not in sections:
            raise ValueError(f"section [{name}] is missing")
        values = parse_values(name, sections[name])
        for key in keys:
            if key not in values:
                raise ValueError(f"[{name}] has no {key}")
        summary[name] = values

    if "macros" not in sections:
        raise ValueError("section [macros] is missing")
    macros = parse_values("macros", sections["macros"])
    if sum(macros.values()) != summary["cells"]["macros"]:
        raise ValueError("[macros] does not add up to the macro count in [cells]")
    if summary["cells"]["standard_cells"] <= 0 or summary["area"]["total_um2"] <= 0:
        raise ValueError("the netlist is empty")

    paths = {}
    for group in PATH_GROUPS[design]:
        name = f"path.{group}"
        if name not in sections:
            raise ValueError(f"section [{name}] is missing")
        paths[group] = parse_path(group, sections[name])

    return summary, macros, paths


def main():
    if len(sys.argv) != 3:
        print("usage: check_report.py REPORT DESIGN", file=sys.stderr)
        return 2
    path, design = sys.argv[1], sys.argv[2]
    try:
        summary, macros, paths = check(path, design)
    except (OSError, ValueError) as error:
        print(f"check_report: {path}: {error}", file=sys.stderr)
        return 1

    cells = summary["cells"]
    setup = summary["setup"]
    print(f"{int(cells['standard_cells'])} standard cells, {int(cells['macros'])} macros "
          f"({', '.join(f'{int(count)} {name}' for name, count in macros.items())}), "
          f"{summary['area']['total_um2']:.0f} um2")
    print(f"WNS {setup['worst_slack_ps']:.1f} ps, TNS {setup['total_negative_slack_ps']:.1f} ps")
    for group, (start, end, slack) in paths.items():
        verdict = "met" if slack >= 0 else "VIOLATED"
        print(f"{group:20s} {slack:9.1f} ps {verdict:8s} {start} -> {end}")

    # Setup timing
    failures = []
    if setup["worst_slack_ps"] < 0:
        failures.append(f"worst setup slack {setup['worst_slack_ps']:.1f} ps is negative")
    if setup["total_negative_slack_ps"] != 0:
        failures.append(f"total negative slack is {setup['total_negative_slack_ps']:.1f} ps")
    failures += [f"path group {group} has {slack:.1f} ps of slack" for group, (_, _, slack) in paths.items()
                 if slack < 0]
    for failure in failures:
        print(f"FAIL {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
