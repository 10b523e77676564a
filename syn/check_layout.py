#!/usr/bin/env python3
import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
SIGNOFF_LINE = re.compile(r"^(setup_slack|hold_slack) (\w+) (-?\d+(?:\.\d+)?)$|^unrouted_nets (\d+)$")
SUMMARY_LINE = re.compile(r"^\S+: worst setup slack -?\d+(?:\.\d+)? ps, (\d+) cells, area \d+(?:\.\d+)?$")


class ReportError(Exception):
    pass


def read_json(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    return json.loads(path.read_text())


def metric(metrics, path, key):
    if key not in metrics:
        raise ReportError(f"{path} has no {key}")
    return metrics[key]


def read_signoff(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    figures = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        match = SIGNOFF_LINE.match(line.strip())
        if not match:
            raise ReportError(f"{path}:{number}: unparsed line {line!r}")
        if match.group(4) is not None:
            key, value = "unrouted", int(match.group(4))
        else:
            key, value = (match.group(1), match.group(2)), float(match.group(3))
        if key in figures:
            raise ReportError(f"{path}:{number}: repeated figure {line!r}")
        figures[key] = value
    for corner in CORNERS:
        for kind in ("setup_slack", "hold_slack"):
            if (kind, corner) not in figures:
                raise ReportError(f"{path} has no {kind} at {corner}")
    if "unrouted" not in figures:
        raise ReportError(f"{path} has no unrouted_nets")
    return figures


def read_synth_cells(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    lines = path.read_text().splitlines()
    match = SUMMARY_LINE.match(lines[0].strip()) if len(lines) == 1 else None
    if not match:
        raise ReportError(f"{path}: unparsed summary {path.read_text()!r}")
    return int(match.group(1))


def wall_minutes(base):
    # Informational only: a unit whose run stopped early has no end time.
    try:
        start = int((base / "start.time").read_text())
        end = int((base / "end.time").read_text())
    except (OSError, ValueError):
        return "-"
    return f"{(end - start) / 60:.1f}"


def read_drc(path, drc_errors):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    # The router writes the file empty when the last iteration is clean.
    if drc_errors == 0 and path.read_text().strip():
        raise ReportError(f"{path} lists violations, but the route counts none")


def route_drc(flow_dir, unit):
    path = Path(flow_dir) / unit / "flow" / "logs" / "asap7" / unit / "base" / "5_2_route.json"
    try:
        return int(read_json(path).get("detailedroute__route__drc_errors", 0))
    except (ReportError, ValueError):
        return 0


def check_unit(flow_dir, unit):
    base = Path(flow_dir) / unit
    reports = base / "flow" / "reports" / "asap7" / unit / "base"
    logs = base / "flow" / "logs" / "asap7" / unit / "base"

    route_path = logs / "5_2_route.json"
    route = read_json(route_path)
    drc_errors = int(metric(route, route_path, "detailedroute__route__drc_errors"))
    read_drc(reports / "5_route_drc.rpt", drc_errors)

    final_path = logs / "6_report.json"
    final = read_json(final_path)
    cells = int(metric(final, final_path, "finish__design__instance__count__stdcell"))
    macros = int(metric(final, final_path, "finish__design__instance__count__macros"))

    figures = read_signoff(reports / "6_signoff.rpt")
    synth_cells = read_synth_cells(base / "synth" / "summary.txt")

    status_path = base / "equiv.status"
    if not status_path.is_file():
        raise ReportError(f"{status_path} is missing")
    status = status_path.read_text().strip()
    if not status.isdigit():
        raise ReportError(f"{status_path}: unparsed status {status!r}")
    equivalent = int(status) == 0

    failures = []
    for (kind, corner), slack in ((k, v) for k, v in figures.items() if k != "unrouted"):
        if slack < 0:
            failures.append(f"{kind.split('_')[0]} at {corner}")
    if drc_errors:
        failures.append(f"{drc_errors} DRC")
    if figures["unrouted"]:
        failures.append(f"{figures['unrouted']} unrouted")
    if not equivalent:
        failures.append("not proved equal")

    row = [unit, str(synth_cells), str(cells), str(macros)]
    for corner in CORNERS:
        row += [f"{figures[('setup_slack', corner)]:.1f}", f"{figures[('hold_slack', corner)]:.1f}"]
    row += [str(drc_errors), str(figures["unrouted"]), "pass" if equivalent else "FAIL",
            wall_minutes(base)]
    return row, failures


def main():
    parser = argparse.ArgumentParser(description="Checks the layout reports of each unit.")
    parser.add_argument("--flow-dir", required=True)
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    header = ["unit", "synth cells", "cells", "macros", "setup WC", "hold WC", "setup BC",
              "hold BC", "DRC", "unrouted", "equivalence", "minutes"]
    rows = [header]
    failed = []
    for unit in args.units:
        try:
            row, failures = check_unit(args.flow_dir, unit)
        except (ReportError, ValueError) as error:
            rows.append([unit] + ["-"] * (len(header) - 3) + ["ERROR", "-"])
            failed.append(f"{unit}: {error}")
            drc_errors = route_drc(args.flow_dir, unit)
            if drc_errors:
                failed.append(f"{unit}: the route left {drc_errors} DRC violations")
            continue
        rows.append(row)
        failed += [f"{unit}: {failure}" for failure in failures]

    widths = [max(len(row[column]) for row in rows) for column in range(len(header))]
    for row in rows:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)))
    print("Slack in ps, setup and hold at the slow (WC) and fast (BC) corners. Cells after")
    print("synthesis and after routing (tap cells counted, fill and decap cells not), and")
    print("wall minutes of each unit.")
    for failure in failed:
        print(f"FAIL {failure}")
    print("PASS" if not failed else f"FAIL: {len(failed)} problems")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
