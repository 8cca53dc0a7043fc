#!/usr/bin/env python3
"""Sign-off figures of one unit layout, read from the flow's reports and logs."""

import argparse
import re
import sys
from pathlib import Path


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text(errors="replace")


def find(pattern, text, where):
    match = re.search(pattern, text, re.MULTILINE)
    if not match:
        raise ReportError(f"no figure for /{pattern}/ in {where}")
    return match


CHECKS = [("max", "setup"), ("min", "hold"), ("recovery", "recovery"), ("removal", "removal")]
CORNERS = ["WC", "BC"]

CORNER_LINES = [
    re.compile(r"slack (\S+) (max|min|recovery|removal) worst (\S+) total (\S+)"),
    re.compile(r"slack (\S+) (recovery|removal) none"),
    re.compile(r"nets signal (\d+) routed (\d+)"),
    re.compile(r"cells (\d+) area ([\d.]+)"),
    re.compile(r"macros (\d+) area ([\d.]+)"),
    re.compile(r"core area ([\d.]+) utilization ([\d.]+)"),
]


def corner_figures(path):
    text = read(path)
    for number, line in enumerate(text.splitlines(), 1):
        if not any(pattern.fullmatch(line) for pattern in CORNER_LINES):
            raise ReportError(f"unparsed line {number} in {path}: {line!r}")

    slack = {}
    for corner, check, worst, total in re.findall(
        r"^slack (\S+) (max|min|recovery|removal) worst (\S+) total (\S+)$", text, re.MULTILINE
    ):
        try:
            slack[(corner, check)] = (float(worst), float(total))
        except ValueError:
            raise ReportError(f"unparsed slack of {corner} {check} in {path}")
    # Every unit has reset flops, so a corner without a recovery or removal path is an error
    for corner in CORNERS:
        for check, label in CHECKS:
            if (corner, check) not in slack:
                raise ReportError(f"no {label} slack at corner {corner} in {path}")
            # STA gives a slack of about 1e30 when no path is timed
            if abs(slack[(corner, check)][0]) > 1e6:
                raise ReportError(f"no timed {label} path at corner {corner} in {path}")

    nets = find(r"^nets signal (\d+) routed (\d+)$", text, path)
    cells = find(r"^cells (\d+) area ([\d.]+)$", text, path)
    macros = find(r"^macros (\d+) area ([\d.]+)$", text, path)
    core = find(r"^core area ([\d.]+) utilization ([\d.]+)$", text, path)
    return {
        "slack": slack,
        "signal_nets": int(nets.group(1)),
        "routed_nets": int(nets.group(2)),
        "cells": int(cells.group(1)),
        "cell_area": float(cells.group(2)),
        "macros": int(macros.group(1)),
        "macro_area": float(macros.group(2)),
        "core_area": float(core.group(1)),
        "utilization": float(core.group(2)),
    }


def drc_count(path):
    counts = re.findall(r"Number of violations = (\d+)", read(path))
    if not counts:
        raise ReportError(f"no violation count in {path}")
    return int(counts[-1])


# Elapsed time: 0:04.26[h:]min:sec. CPU time: user 4.08 sys 0.17 (99%). Peak memory: 671508KB.
STEP_LINE = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB")


STAGES = [
    ("1_", "synthesis"),
    ("2_1", "floorplan"),
    ("2_2", "macro placement"),
    ("2_3", "tap cells"),
    ("2_4", "power grid"),
    ("3_1", "global placement without pins"),
    ("3_2", "pin placement"),
    ("3_3", "global placement"),
    ("3_4", "resizing"),
    ("3_5", "detailed placement"),
    ("4_", "clock tree"),
    ("5_1", "global route"),
    ("5_2", "detailed route"),
    ("5_3", "fill"),
    ("6_", "final report"),
]


def stage_name(log):
    for prefix, name in STAGES:
        if log.name.startswith(prefix):
            return name
    raise ReportError(f"step log {log} belongs to no known stage")


def run_cost(log_dir):
    """Run time and peak memory of the finished steps, the last stage finished, and
    the step that started without finishing (None when every step finished)."""
    # Step logs are numbered; make pnr-stage writes its own beside them
    logs = sorted(log_dir.glob("[0-9]*.log"))
    if not logs:
        raise ReportError(f"no step logs in {log_dir}")
    seconds = 0.0
    peak_kb = 0
    reached = None
    unfinished = None
    for log in logs:
        text = read(log)
        # time still prints its figures for a step that a signal ended
        match = None if "Command terminated by signal" in text else STEP_LINE.search(text)
        if not match:
            if unfinished is not None:
                raise ReportError(f"no elapsed time in {unfinished} or {log}")
            unfinished = log
            continue
        if unfinished is not None:
            raise ReportError(f"no elapsed time in {unfinished}, though later steps finished")
        hours, minutes, secs, memory = match.groups()
        seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
        peak_kb = max(peak_kb, int(memory))
        reached = stage_name(log)
    return seconds, peak_kb, reached, unfinished


def last_stage_report(reports):
    """Figures of the latest database of a stopped run (make pnr-stage), if any."""
    stage_reports = sorted(p for p in reports.glob("*_corners.rpt") if p.name != "6_corners.rpt")
    return stage_reports[-1] if stage_reports else None


def describe(figures):
    slack = figures["slack"]
    timing = ", ".join(f"{label} {corner} {slack[(corner, check)][0]:+.1f} ps"
                       for check, label in CHECKS for corner in CORNERS)
    return (
        f"nets {figures['routed_nets']}/{figures['signal_nets']} routed, {timing}, "
        f"cells {figures['cells']} ({figures['cell_area']:.1f} um2), "
        f"macros {figures['macros']} ({figures['macro_area']:.1f} um2), "
        f"utilization {figures['utilization']:.1f}%"
    )


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--unit", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("work", type=Path, help="WORK_HOME of the unit run")
    args = parser.parse_args()

    nickname = f"cmb_ddrc_{args.build}_{args.unit}"
    reports = args.work / "reports" / "asap7" / nickname / "base"
    logs = args.work / "logs" / "asap7" / nickname / "base"
    name = f"{args.build} {args.unit}"

    try:
        seconds, peak_kb, reached, unfinished = run_cost(logs)
        cost = (f"reached {reached or 'nothing'}, runtime {seconds / 60:.0f} min, "
                f"peak memory {peak_kb / 1048576:.1f} GB")
        if unfinished is not None or not (reports / "6_corners.rpt").exists():
            stopped = f"stopped in {unfinished.name}" if unfinished else "no final report"
            print(f"PNR {name}: {cost}, {stopped}")
            stage_report = last_stage_report(reports)
            if stage_report is not None:
                figures = corner_figures(stage_report)
                print(f"PNR {name}: at {stage_report.name}, {describe(figures)}")
            print(f"PNR FAIL {name}: the run did not reach the final report")
            return 1
        figures = corner_figures(reports / "6_corners.rpt")
        drc = drc_count(logs / "5_2_route.log")
    except ReportError as error:
        print(f"PNR ERROR {name}: {error}")
        return 1

    print(f"PNR {name}: DRC {drc}, {describe(figures)}, {cost}")

    failures = []
    if figures["routed_nets"] != figures["signal_nets"]:
        failures.append(f"{figures['signal_nets'] - figures['routed_nets']} nets unrouted")
    if drc != 0:
        failures.append(f"{drc} router DRC violations")
    for check, label in CHECKS:
        for corner in CORNERS:
            worst = figures["slack"][(corner, check)][0]
            if worst < 0:
                failures.append(f"{label} slack {worst:.1f} ps at {corner}")
    for failure in failures:
        print(f"PNR FAIL {name}: {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
