#!/usr/bin/env python3
"""Synthesis and timing summary of one build."""

import re
import sys
from pathlib import Path

SECTIONS = ("design", "flops", "slack", "reset", "reset_endpoints", "reset_ports", "units", "loops",
            "end")
LOOPS = ("scheduler", "bank_allocation", "free_bitmap")


def fail(message):
    print(f"report: FAILED, {message}")
    sys.exit(1)


def read_sections(path):
    sections = {}
    current = None
    for line in path.read_text().splitlines():
        if line.startswith("== "):
            current = line[3:].strip()
            sections[current] = []
        elif current is not None and line.strip():
            sections[current].append(line)
    for name in SECTIONS:
        if name not in sections:
            fail(f"section '{name}' missing from {path}")
    return sections


def key_values(lines, path, section):
    values = {}
    for line in lines:
        match = re.fullmatch(r"(\w+) (-?[0-9.]+)", line.strip())
        if not match:
            fail(f"unparsed line in section '{section}' of {path}: {line}")
        values[match.group(1)] = float(match.group(2))
    return values


def yosys_stat(path):
    text = path.read_text()
    cells = re.findall(r"^\s*(\d+)\s+[0-9.eE+-]*\s*cells\s*$", text, re.M)
    if not cells:
        cells = re.findall(r"Number of cells:\s+(\d+)", text)
    area = re.findall(r"Chip area for (?:top )?module .*?:\s+([0-9.]+)", text)
    if not cells or not area:
        fail(f"cell count or chip area missing from {path}")
    return int(cells[-1]), float(area[-1])


def unit_counts(lines, path, section):
    counts = {}
    total = None
    for line in lines:
        unit = re.fullmatch(r"unit (\S+) (\d+)", line.strip())
        whole = re.fullmatch(r"total (\d+)", line.strip())
        if unit:
            counts[unit.group(1)] = int(unit.group(2))
        elif whole:
            total = int(whole.group(1))
        else:
            fail(f"unparsed line in section '{section}' of {path}: {line}")
    if total is None or total != sum(counts.values()):
        fail(f"total of section '{section}' of {path} is missing or does not add up")
    return counts, total


def main():
    if len(sys.argv) != 3:
        print("usage: read_reports.py BUILD REPORTS_DIR")
        return 2
    build, reports = sys.argv[1], Path(sys.argv[2])
    stat_file = reports / "synth_stat.txt"
    timing_file = reports / "qps_timing.rpt"
    for path in (stat_file, timing_file):
        if not path.is_file():
            fail(f"{path} not found")

    cells, area = yosys_stat(stat_file)
    sections = read_sections(timing_file)
    design = key_values(sections["design"], timing_file, "design")
    slack = key_values(sections["slack"], timing_file, "slack")
    for key in ("cells", "macros"):
        if key not in design:
            fail(f"'{key}' missing from the design section of {timing_file}")
    for key in ("clock_period_ps", "worst_setup_slack_ps", "setup_violations",
                "reset_setup_slack_ps", "data_setup_slack_ps", "data_setup_violations",
                "worst_hold_slack_bc_ps"):
        if key not in slack:
            fail(f"'{key}' missing from the slack section of {timing_file}")
    if not sections["reset"]:
        fail(f"reset section of {timing_file} is empty")
    flops, flop_total = unit_counts(sections["flops"], timing_file, "flops")
    reset_ends, reset_total = unit_counts(sections["reset_endpoints"], timing_file,
                                          "reset_endpoints")

    loops = {}
    lines = sections["loops"]
    for index, line in enumerate(lines):
        match = re.fullmatch(r"loop (\w+) (-?[0-9.]+|absent)", line.strip())
        if match:
            path = lines[index + 1].strip() if match.group(2) != "absent" else ""
            loops[match.group(1)] = (match.group(2), path)

    print(f"report: {build} build")
    print(f"  cells                  {cells}")
    print(f"  area                   {area:.1f} um2")
    print(f"  macros                 {int(design['macros'])}")
    print(f"  clock period           {slack['clock_period_ps']:.0f} ps")
    print(f"  worst setup slack (WC) {slack['worst_setup_slack_ps']:.1f} ps, "
          f"{int(slack['setup_violations'])} endpoints failing")
    print(f"  from reset synchronizers {slack['reset_setup_slack_ps']:.1f} ps")
    print(f"       {sections['reset'][0].strip()}")
    reset_ports = []
    for line in sections["reset_ports"]:
        match = re.fullmatch(r"port (\S+)", line.strip())
        if not match:
            fail(f"unparsed line in section 'reset_ports' of {timing_file}: {line}")
        reset_ports.append(match.group(1))
    data_ports = [port for port in reset_ports if re.search(r"tx_data|tx_dwords|fc_adv", port)]
    print(f"  reset reaches          {reset_total} pins, {len(reset_ports)} of them output ports")
    for unit, count in sorted(reset_ends.items(), key=lambda item: -item[1]):
        print(f"       {count:7d}  {unit}")
    print(f"       ports: {' '.join(reset_ports) if reset_ports else 'none'}")
    print(f"  flip-flop bits         {flop_total}")
    for unit, count in sorted(flops.items(), key=lambda item: -item[1]):
        print(f"       {count:7d}  {unit}")
    print(f"  data paths             {slack['data_setup_slack_ps']:.1f} ps, "
          f"{int(slack['data_setup_violations'])} endpoints failing")
    print(f"  worst hold slack (BC)  {slack['worst_hold_slack_bc_ps']:.1f} ps")
    status = 0
    for loop in LOOPS:
        if loop not in loops:
            print(f"  loop {loop:17} missing")
            status = 1
            continue
        value, path = loops[loop]
        if value == "absent":
            print(f"  loop {loop:17} absent from the netlist")
            status = 1
        else:
            print(f"  loop {loop:17} {float(value):.1f} ps")
            print(f"       {path}")
    if data_ports:
        print(f"report: the reset reaches data outputs {' '.join(data_ports)}")
        status = 1
    if slack["worst_setup_slack_ps"] < 0:
        print("report: setup slack is negative at the slow corner")
        status = 1
    if status:
        print(f"report: {build} FAILED")
    else:
        print(f"report: {build} meets timing")
    return status


if __name__ == "__main__":
    sys.exit(main())
