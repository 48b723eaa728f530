#!/usr/bin/env python3
"""Write one table of the finished layouts of the layout build."""

import argparse
import json
import pathlib
import re
import sys

PLATFORM = "asap7"
DESIGN = "gerygone_dba"
CORNERS = ("WC", "BC")

# Figures written by syn/pnr_corners.tcl
CORNER_KEYS = ["cells", "macros", "core_area_um2", "unrouted_nets", "time_unit"] + [
    f"{check}_{corner}" for corner in CORNERS for check in ("setup_ws", "setup_tns", "hold_ws", "hold_tns")
]

AREA_LINE = re.compile(r"^Design area ([0-9.]+) um\^2 ([0-9.]+)% utilization\.$")
DRC_LINE = re.compile(r"^\s*violation type:")

# Largest difference between the flow's worst slack and the corner script's, in ps
SLACK_TOLERANCE = 0.5


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    return path.read_text()


def read_corners(path, odb):
    """Return the corner script's figures, which must be newer than the final database."""
    text = read_text(path)
    if not odb.is_file():
        raise ReportError(f"{odb} is missing")
    if path.stat().st_mtime < odb.stat().st_mtime:
        raise ReportError(f"{path} is older than {odb}, so run make pnr-report again")
    figures = {}
    for number, line in enumerate(text.splitlines(), 1):
        parts = line.split()
        if len(parts) != 2 or parts[0] not in CORNER_KEYS:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
        figures[parts[0]] = parts[1]
    missing = [key for key in CORNER_KEYS if key not in figures]
    if missing:
        raise ReportError(f"{path} lacks {', '.join(missing)}")
    if figures["time_unit"] != "ps":
        raise ReportError(f"{path} gives times in {figures['time_unit']}, not ps")
    try:
        return {key: (value if key == "time_unit" else float(value)) for key, value in figures.items()}
    except ValueError as error:
        raise ReportError(f"{path}: {error}") from None


def read_area(path):
    """Return the design area and utilization of the flow's final report."""
    matches = [AREA_LINE.match(line.strip()) for line in read_text(path).splitlines()]
    matches = [match for match in matches if match]
    if not matches:
        raise ReportError(f"{path} has no 'Design area' line")
    return float(matches[-1].group(1)), float(matches[-1].group(2))


def read_metrics(path, keys):
    try:
        metrics = json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: {error}") from None
    missing = [key for key in keys if key not in metrics]
    if missing:
        raise ReportError(f"{path} lacks {', '.join(missing)}")
    return [float(metrics[key]) for key in keys]


def report_unit(work_home, unit):
    variant = f"pnr_{unit}"
    logs = work_home / "logs" / PLATFORM / DESIGN / variant
    reports = work_home / "reports" / PLATFORM / DESIGN / variant
    results = work_home / "results" / PLATFORM / DESIGN / variant

    corners = read_corners(reports / "gd_corners.txt", results / "6_final.odb")
    area, utilization = read_area(logs / "6_report.log")

    # Count the router's violations in its metrics and in its final report
    (drc_metric,) = read_metrics(logs / "5_2_route.json", ["detailedroute__route__drc_errors"])
    drc_lines = sum(1 for line in read_text(reports / "5_route_drc.rpt").splitlines() if DRC_LINE.match(line))
    if drc_lines != int(drc_metric):
        raise ReportError(f"{unit}: the route report lists {drc_lines} violations, its metrics {int(drc_metric)}")

    # Check the corner script against the flow's worst slack over both corners
    flow_setup, flow_hold = read_metrics(
        logs / "6_report.json", ["finish__timing__setup__ws", "finish__timing__hold__ws"]
    )
    for check, flow_value in (("setup", flow_setup), ("hold", flow_hold)):
        ours = min(corners[f"{check}_ws_{corner}"] for corner in CORNERS)
        if abs(ours - flow_value) > SLACK_TOLERANCE:
            raise ReportError(
                f"{unit}: worst {check} slack {ours} ps of the corner script differs from the flow's {flow_value}"
            )

    met = (
        all(corners[f"{check}_ws_{corner}"] >= 0 for check in ("setup", "hold") for corner in CORNERS)
        and drc_metric == 0
        and corners["unrouted_nets"] == 0
    )
    return {
        "unit": unit,
        "cells": int(corners["cells"]),
        "macros": int(corners["macros"]),
        "core": corners["core_area_um2"],
        "area": area,
        "utilization": utilization,
        "setup_wc": corners["setup_ws_WC"],
        "tns_wc": corners["setup_tns_WC"],
        "hold_bc": corners["hold_ws_BC"],
        "setup_bc": corners["setup_ws_BC"],
        "hold_wc": corners["hold_ws_WC"],
        "drc": int(drc_metric),
        "unrouted": int(corners["unrouted_nets"]),
        "met": met,
    }


def render(rows):
    header = (
        "| Unit | Cells | Macros | Core area (um^2) | Utilization | WC setup WNS (ps) | WC setup TNS (ps) "
        "| BC hold WNS (ps) | BC setup WNS (ps) | WC hold WNS (ps) | Router DRC | Unrouted nets | Met |"
    )
    lines = [header, "|" + "---|" * header.count(" | ") + "---|"]
    for row in rows:
        lines.append(
            f"| `{row['unit']}` | {row['cells']:,} | {row['macros']} | {row['core']:,.1f} | {row['utilization']:.1f}% "
            f"| {row['setup_wc']:+.1f} | {row['tns_wc']:.1f} | {row['hold_bc']:+.1f} | {row['setup_bc']:+.1f} "
            f"| {row['hold_wc']:+.1f} | {row['drc']} | {row['unrouted']} | {'yes' if row['met'] else 'no'} |"
        )
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work-home", type=pathlib.Path, required=True, help="ORFS WORK_HOME of the layouts")
    parser.add_argument("--out", type=pathlib.Path, required=True, help="table to write")
    parser.add_argument("units", nargs="+", help="units laid out")
    args = parser.parse_args()

    # Read every unit, and fail on the first report that cannot be read
    rows = []
    for unit in args.units:
        print(f"pnr-report: reading {unit}")
        try:
            rows.append(report_unit(args.work_home, unit))
        except ReportError as error:
            print(f"pnr-report: error: {error}", file=sys.stderr)
            return 1

    table = render(rows)
    args.out.parent.mkdir(parents=True, exist_ok=True)
    args.out.write_text(table)
    print(table, end="")
    missed = [row["unit"] for row in rows if not row["met"]]
    print(f"pnr-report: {len(rows) - len(missed)} of {len(rows)} units met timing and routing, table in {args.out}")
    if missed:
        print(f"pnr-report: missed: {' '.join(missed)}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
