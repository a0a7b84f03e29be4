#!/usr/bin/env python3
"""Layout figures of each unit."""

import json
import re
import sys
from pathlib import Path

SECTIONS = ("design", "routing", "slack", "end")
CORNERS = ("WC", "BC")
DESIGN_KEYS = ("cells", "macros", "cell_area", "macro_area", "core_area", "utilization")


def fail(message):
    print(f"pnr report: FAILED, {message}")
    sys.exit(1)


def read_sections(path):
    if not path.is_file():
        fail(f"{path} not found")
    sections = {}
    current = None
    for line in path.read_text().splitlines():
        if line.startswith("== "):
            current = line[3:].strip()
            sections[current] = {}
        elif current is not None and line.strip():
            match = re.fullmatch(r"(\w+) (-?[0-9.]+(?:[eE][-+]?[0-9]+)?)", line.strip())
            if not match:
                fail(f"unparsed line in section '{current}' of {path}: {line}")
            sections[current][match.group(1)] = float(match.group(2))
    for name in SECTIONS:
        if name not in sections:
            fail(f"section '{name}' missing from {path}")
    return sections


def need(values, key, path):
    if key not in values:
        fail(f"'{key}' missing from {path}")
    return values[key]


def route_drc_count(path):
    """Router DRC violations after the last detailed route iteration."""
    if not path.is_file():
        fail(f"{path} not found")
    metrics = json.loads(path.read_text())
    for key in ("detailedroute__route__drc_errors", "route__drc_errors"):
        if key in metrics:
            return int(metrics[key])
    fail(f"no DRC count in {path}")
    return None


def main():
    if len(sys.argv) < 3:
        print("usage: read_pnr_reports.py WORK_HOME NICKNAME...")
        return 2
    work = Path(sys.argv[1])
    header = ("unit", "cells", "area_um2", "util_%", "macros", "WC_setup_ws", "WC_setup_tns",
              "WC_hold_ws", "WC_hold_tns", "BC_setup_ws", "BC_setup_tns", "BC_hold_ws",
              "BC_hold_tns", "drc", "unrouted")
    rows = []
    missed = 0
    for nickname in sys.argv[2:]:
        reports = work / "reports" / "asap7" / nickname / "base"
        logs = work / "logs" / "asap7" / nickname / "base"
        report = reports / "qps_pnr.rpt"
        sections = read_sections(report)
        design = sections["design"]
        for key in DESIGN_KEYS:
            need(design, key, report)
        unrouted = int(need(sections["routing"], "unrouted_nets", report))
        drc = route_drc_count(logs / "5_2_route.json")
        slack = sections["slack"]
        row = [nickname, int(design["cells"]), design["cell_area"] + design["macro_area"],
               design["utilization"], int(design["macros"])]
        met = drc == 0 and unrouted == 0
        for corner in CORNERS:
            for check in ("setup", "hold"):
                worst = need(slack, f"{corner}_{check}_worst", report)
                total = need(slack, f"{corner}_{check}_total", report)
                row += [worst, total]
                met = met and worst >= 0
        row += [drc, unrouted]
        rows.append(row)
        if not met:
            missed += 1
            print(f"pnr report: {nickname} misses sign-off (negative slack, DRC or unrouted nets)")

    print("  ".join(header))
    for row in rows:
        cells = [row[0], str(row[1]), f"{row[2]:.1f}", f"{row[3]:.1f}", str(row[4])]
        cells += [f"{value:.1f}" for value in row[5:13]]
        cells += [str(row[13]), str(row[14])]
        print("  ".join(cells))
    print(f"pnr report: {len(rows)} units read, {len(rows) - missed} met, {missed} missed")
    return 1 if missed else 0


if __name__ == "__main__":
    sys.exit(main())
