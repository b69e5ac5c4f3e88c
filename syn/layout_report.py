#!/usr/bin/env python3
"""Sign-off figures of a finished layout run, from its final reports."""

import argparse
import json
import sys
from pathlib import Path

PLATFORM = "asap7"
DESIGN = "kap_bbp"
VARIANT = "base"

CORNER_KEYS = [
    "setup_wns_WC",
    "setup_tns_WC",
    "hold_wns_BC",
    "hold_tns_BC",
    "setup_wns_BC",
    "hold_wns_WC",
    "die_area",
    "core_area",
    "standard_cells",
    "macros",
    "physical_cells",
    "cell_area",
    "macro_area",
    "utilization",
]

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
        try:
            values = [float(word) for word in words[1:]]
        except ValueError:
            raise ReportError(f"{path}:{number}: not a number: {line}") from None
        expected = 4 if words[0] in ("die_area", "core_area") else 1
        if len(values) != expected:
            raise ReportError(f"{path}:{number}: expected {expected} values: {line}")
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


def outline(box):
    x0, y0, x1, y1 = box
    return f"{x1 - x0:.2f} x {y1 - y0:.2f} um ({(x1 - x0) * (y1 - y0):.1f} um2)"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("work", type=Path, help="the flow's work folder (WORK_HOME)")
    arguments = parser.parse_args()

    reports = arguments.work / "reports" / PLATFORM / DESIGN / VARIANT
    logs = arguments.work / "logs" / PLATFORM / DESIGN / VARIANT
    try:
        figures = read_corners(reports / "6_corners.rpt")
        drc_count = read_drc_count(logs / "5_2_route.json")
    except ReportError as error:
        print(f"layout_report: {error}", file=sys.stderr)
        return 1

    rows = [
        ("Setup WNS at WC", f"{figures['setup_wns_WC']:.1f} ps"),
        ("Setup TNS at WC", f"{figures['setup_tns_WC']:.1f} ps"),
        ("Hold WNS at BC", f"{figures['hold_wns_BC']:.1f} ps"),
        ("Hold TNS at BC", f"{figures['hold_tns_BC']:.1f} ps"),
        ("Setup WNS at BC", f"{figures['setup_wns_BC']:.1f} ps"),
        ("Hold WNS at WC", f"{figures['hold_wns_WC']:.1f} ps"),
        ("Die", outline(figures["die_area"])),
        ("Core", outline(figures["core_area"])),
        ("Utilization", f"{figures['utilization']:.1f} %"),
        ("Standard cells", f"{int(figures['standard_cells'])}"),
        ("Macros", f"{int(figures['macros'])}"),
        ("Fillers and taps", f"{int(figures['physical_cells'])}"),
        ("Routing DRC violations", f"{drc_count}"),
    ]
    width = max(len(name) for name, _ in rows)
    for name, value in rows:
        print(f"{name:<{width}}  {value}")

    # Targets: clean route, setup met at WC and hold met at BC
    missed = []
    if drc_count != 0:
        missed.append(f"{drc_count} routing DRC violations")
    if figures["setup_wns_WC"] < 0:
        missed.append("setup at WC")
    if figures["hold_wns_BC"] < 0:
        missed.append("hold at BC")
    if missed:
        print("Layout targets missed: " + ", ".join(missed))
        return 1
    print("Layout targets met")
    return 0


if __name__ == "__main__":
    sys.exit(main())
