#!/usr/bin/env python3
# =============================================================================
# read_reports.py
# Judge the layout reports of one unit
# =============================================================================

import argparse
import pathlib
import re
import sys

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold", "recovery", "removal")
NUMBER = r"-?[0-9]+(?:\.[0-9]+)?"

# The two registers of the reset synchronizer are reset from the asynchronous
# reset pin alone, so they have no recovery or removal check.
NO_RESET_CHECKS = {"ccd_reset_sync"}


class ReportError(Exception):
    pass


# -----------------------------------------------------------------------------
# Signoff figures
# -----------------------------------------------------------------------------

def read_signoff(path, unit):
    if not path.is_file():
        raise ReportError(f"{path.name} is missing")
    patterns = {
        "unit": re.compile(r"unit (\S+)"),
        "cells": re.compile(r"cells ([0-9]+)"),
        "macros": re.compile(r"macros ([0-9]+)"),
        "nets": re.compile(r"nets ([0-9]+)"),
        "unrouted": re.compile(r"unrouted ([0-9]+)"),
        "path": re.compile(rf"path (\S+) ({'|'.join(CHECKS)}) ({NUMBER}|none) (\S+) (\S+)"),
        "end": re.compile(r"end"),
    }
    figures = {"paths": {}}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        for kind, pattern in patterns.items():
            match = pattern.fullmatch(line)
            if match:
                break
        else:
            raise ReportError(f"{path.name} line {number} is not understood: {line!r}")
        if kind == "path":
            slack = None if match[3] == "none" else float(match[3])
            figures["paths"][(match[1], match[2])] = (slack, match[4], match[5])
        elif kind == "unit":
            figures["unit"] = match[1]
        elif kind == "end":
            figures["end"] = True
        else:
            figures[kind] = int(match[1])
    for key in ("unit", "cells", "macros", "nets", "unrouted", "end"):
        if key not in figures:
            raise ReportError(f"{path.name} has no '{key}' line")
    if figures["unit"] != unit:
        raise ReportError(f"{path.name} is for {figures['unit']}, not {unit}")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in figures["paths"]:
                raise ReportError(f"{path.name} has no {check} path for corner {corner}")
    return figures


# -----------------------------------------------------------------------------
# Router violations
# -----------------------------------------------------------------------------

def read_violations(path):
    if not path.is_file():
        raise ReportError(f"{path.name} is missing")
    count = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.strip()
        if text.startswith("violation type:"):
            count += 1
        elif text and not re.match(r"(srcs|bbox|comment|type)\b", text):
            raise ReportError(f"{path.name} line {number} is not understood: {line!r}")
    return count


# -----------------------------------------------------------------------------
# Verdict
# -----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser(description="Judge the layout reports of one unit")
    parser.add_argument("unit", help="module name of the unit")
    parser.add_argument("work", type=pathlib.Path, help="work folder of the layout")
    arguments = parser.parse_args()

    reports = arguments.work / "reports" / "asap7" / arguments.unit / "base"
    results = arguments.work / "results" / "asap7" / arguments.unit / "base"
    result_path = arguments.work / "result"

    try:
        for name in ("6_final.gds", "6_final.v", "6_final.spef"):
            if not (results / name).is_file():
                raise ReportError(f"{name} was not written")
        figures = read_signoff(reports / "6_signoff.txt", arguments.unit)
        violations = read_violations(reports / "5_route_drc.rpt")
    except ReportError as error:
        result_path.write_text(f"FAIL {error}\n")
        print(f"LAYOUT FAIL {arguments.unit}: {error}")
        return 1

    print(f"unit        {arguments.unit}")
    print(f"cells       {figures['cells']}")
    print(f"macros      {figures['macros']}")
    print(f"nets        {figures['nets']}")
    print(f"unrouted    {figures['unrouted']}")
    print(f"violations  {violations}")
    faults = []
    if figures["unrouted"]:
        faults.append(f"{figures['unrouted']} unrouted nets")
    if violations:
        faults.append(f"{violations} router violations")
    worst = {}
    for corner in CORNERS:
        for check in CHECKS:
            slack, start, end = figures["paths"][(corner, check)]
            if slack is None:
                print(f"{corner} {check:9s}none")
                if check in ("setup", "hold") or arguments.unit not in NO_RESET_CHECKS:
                    faults.append(f"{corner} {check} has no timed path")
                continue
            print(f"{corner} {check:9s}{slack:.2f} ps")
            worst[check] = min(worst.get(check, slack), slack)
            if slack < 0:
                faults.append(f"{corner} {check} slack {slack:.2f} ps from {start} to {end}")

    if faults:
        result_path.write_text("FAIL " + "; ".join(faults) + "\n")
        print(f"LAYOUT FAIL {arguments.unit}: " + "; ".join(faults))
        return 1
    summary = ", ".join(f"{check} {worst[check]:.2f}" for check in CHECKS if check in worst)
    result_path.write_text(f"PASS {summary}\n")
    print(f"LAYOUT PASS {arguments.unit}: {summary} ps")
    return 0


if __name__ == "__main__":
    sys.exit(main())
