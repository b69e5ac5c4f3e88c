#!/usr/bin/env python3
"""Sign-off figures of the unit layouts, one row per unit, from their final reports."""

import argparse
import json
import math
import sys
from pathlib import Path

PLATFORM = "asap7"
VARIANT = "base"

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
TIMING_KEYS = [f"{check}_{figure}_{corner}"
               for check in CHECKS for corner in CORNERS for figure in ("wns", "tns")]
CORNER_KEYS = TIMING_KEYS + [
    "die_area",
    "core_area",
    "standard_cells",
    "macros",
    "physical_cells",
    "cell_area",
    "macro_area",
    "unrouted_nets",
    "utilization",
]
BOX_KEYS = ("die_area", "core_area")
COUNT_KEYS = ("standard_cells", "macros", "physical_cells", "unrouted_nets")

DRC_KEY = "detailedroute__route__drc_errors"


class ReportError(Exception):
    pass


def read_corners(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    figures = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip():
            continue
        words = line.split()
        if words[0] not in CORNER_KEYS:
            raise ReportError(f"{path}:{number}: unexpected line: {line}")
        if words[0] in figures:
            raise ReportError(f"{path}:{number}: second line for {words[0]}")
        try:
            values = [float(word) for word in words[1:]]
        except ValueError:
            raise ReportError(f"{path}:{number}: not a number: {line}") from None
        if not all(math.isfinite(value) for value in values):
            raise ReportError(f"{path}:{number}: not a finite number: {line}")
        expected = 4 if words[0] in BOX_KEYS else 1
        if len(values) != expected:
            raise ReportError(f"{path}:{number}: expected {expected} values: {line}")
        if words[0] in COUNT_KEYS and not values[0].is_integer():
            raise ReportError(f"{path}:{number}: not a count: {line}")
        figures[words[0]] = values if expected > 1 else values[0]
    missing = [key for key in CORNER_KEYS if key not in figures]
    if missing:
        raise ReportError(f"{path}: no line for {', '.join(missing)}")
    return figures


def read_drc_count(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    try:
        metrics = json.loads(path.read_text())
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: {error}") from None
    if DRC_KEY not in metrics:
        raise ReportError(f"{path}: no {DRC_KEY}")
    value = metrics[DRC_KEY]
    if not isinstance(value, int) or isinstance(value, bool):
        raise ReportError(f"{path}: {DRC_KEY} is not a count: {value!r}")
    return value


def read_unit(work, unit):
    """Router DRC count and final figures of one unit; the count alone if the
    final reports are missing, with the error that fails the unit."""
    reports = work / unit / "reports" / PLATFORM / unit / VARIANT
    logs = work / unit / "logs" / PLATFORM / unit / VARIANT
    corners = reports / "6_corners.rpt"
    route = logs / "5_2_route.json"
    drc = read_drc_count(route)
    try:
        figures = read_corners(corners)
        # A report left from an earlier run would hide a route that stopped
        if corners.stat().st_mtime < route.stat().st_mtime:
            raise ReportError(f"{corners} is older than {route}")
    except ReportError as error:
        return {"drc": drc}, error
    figures["drc"] = drc
    return figures, None


def misses(figures):
    missed = []
    if figures["drc"] != 0:
        missed.append(f"{figures['drc']} router DRC violations")
    if figures["unrouted_nets"] != 0:
        missed.append(f"{int(figures['unrouted_nets'])} unrouted nets")
    for check in CHECKS:
        for corner in CORNERS:
            if figures[f"{check}_wns_{corner}"] < 0:
                missed.append(f"{check} at {corner}")
    return missed


def row(unit, figures):
    x0, y0, x1, y1 = figures["die_area"]
    return [
        unit,
        *(f"{figures[key]:.1f}" for key in TIMING_KEYS),
        f"{x1 - x0:.1f} x {y1 - y0:.1f}",
        f"{figures['cell_area'] + figures['macro_area']:.0f}",
        f"{figures['utilization']:.1f}",
        f"{int(figures['standard_cells'])}",
        f"{int(figures['macros'])}",
        f"{figures['drc']}",
        f"{int(figures['unrouted_nets'])}",
    ]


HEADER = [
    "unit",
    *(key.replace("_", " ").replace("wns", "WNS").replace("tns", "TNS") for key in TIMING_KEYS),
    "die (um)",
    "cell+macro area (um2)",
    "util (%)",
    "instances",
    "macros",
    "DRC",
    "unrouted",
]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("work", type=Path, help="folder that holds one flow work folder per unit")
    parser.add_argument("units", nargs="+", help="unit tops, each laid out in WORK/UNIT")
    arguments = parser.parse_args()

    rows = [HEADER]
    failures = []
    drc_column = HEADER.index("DRC")
    for unit in arguments.units:
        try:
            figures, error = read_unit(arguments.work, unit)
        except ReportError as error:
            failures.append(f"{unit}: {error}")
            rows.append([unit] + ["-"] * (len(HEADER) - 1))
            continue
        if error is not None:
            failures.append(f"{unit}: {figures['drc']} router DRC violations, {error}")
            line = [unit] + ["-"] * (len(HEADER) - 1)
            line[drc_column] = f"{figures['drc']}"
            rows.append(line)
            continue
        rows.append(row(unit, figures))
        missed = misses(figures)
        if missed:
            failures.append(f"{unit}: missed " + ", ".join(missed))

    widths = [max(len(line[column]) for line in rows) for column in range(len(HEADER))]
    for line in rows:
        print("  ".join(cell.rjust(width) if column else cell.ljust(width)
                        for column, (cell, width) in enumerate(zip(line, widths))))
    print()
    print("Slack and TNS are in ps, setup and hold each at both corners. Instances are")
    print("standard cells without fillers, taps and decaps; utilization is standard cells")
    print("and macros over the core.")
    if failures:
        print("Layout targets missed:")
        for failure in failures:
            print(f"  {failure}")
        return 1
    print(f"Layout targets met by all {len(arguments.units)} units")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except SystemExit:
        raise
    except BaseException as error:
        print(f"layout_report: {type(error).__name__}: {error}", file=sys.stderr)
        sys.exit(1)
