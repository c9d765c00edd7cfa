#!/usr/bin/env python3
"""Summary of the make synth reports."""

import os
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
WORK = Path(os.environ.get("KF_SYNTH_DIR", ROOT / "build" / "synth"))
REPORTS = WORK / "reports" / "ihp-sg13g2" / "kf_tm" / "base"
CORNERS = ("slow", "fast")
PATHS_SHOWN = 15

DESIGN_LINE = re.compile(r"^instances (\d+) macros (\d+) area (\d+) macro_area (\d+)$")
SLACK_LINE = re.compile(r"^corner (\w+) setup (-?\d+\.\d+) hold (-?\d+\.\d+)$")

# Endpoint summary of report_checks -format end
END_SKIP = [
    re.compile(r"^\s*$"),
    re.compile(r"^max_delay/setup group \S+$"),
    re.compile(r"^\s*Required\s+Actual$"),
    re.compile(r"^Endpoint\s+Delay\s+Delay\s+Slack$"),
    re.compile(r"^-+$"),
    re.compile(r"^No paths found\.$"),
]
END_ROW = re.compile(r"^(\S+) \(([^)]+)\)\s+(-?[\d.]+)\s+(-?[\d.]+)\s+(-?[\d.]+) \(VIOLATED\)$")
END_NAME = re.compile(r"^(\S+) \(([^)]+)\)$")
END_VALUES = re.compile(r"^\s+(-?[\d.]+)\s+(-?[\d.]+)\s+(-?[\d.]+) \(VIOLATED\)$")
NO_PATHS = 1e20


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text().splitlines()


def one_line(path, pattern):
    """Fields of a report that holds exactly one line of the given form."""
    lines = [line for line in read(path) if line.strip()]
    if len(lines) != 1:
        raise ReportError(f"{path}: expected one line, found {len(lines)}")
    match = pattern.match(lines[0])
    if not match:
        raise ReportError(f"{path}: unparsed line: {lines[0]}")
    return match.groups()


def parse_design(path):
    return tuple(int(value) for value in one_line(path, DESIGN_LINE))


def parse_slack(path, corner):
    name, setup, hold = one_line(path, SLACK_LINE)
    if name != corner:
        raise ReportError(f"{path}: slack of corner {name}, expected {corner}")
    setup = float(setup)
    hold = float(hold)
    if abs(setup) > NO_PATHS or abs(hold) > NO_PATHS:
        raise ReportError(f"{path}: no constrained paths")
    return setup, hold


def parse_paths(path):
    """Start, end and slack of every path in an OpenSTA report_checks file."""
    paths = []
    start = end = None
    for line in read(path):
        text = line.strip()
        if text.startswith("Startpoint:"):
            start = text.split()[1]
        elif text.startswith("Endpoint:"):
            end = text.split()[1]
        elif text.endswith("slack (VIOLATED)") or text.endswith("slack (MET)"):
            if start is None or end is None:
                raise ReportError(f"{path}: slack line without a start or end point")
            paths.append((start, end, float(text.split()[0])))
            start = end = None
    if not paths:
        raise ReportError(f"{path}: no paths")
    return paths


def register_of(pin):
    """Register or port an endpoint pin belongs to, generate indices folded."""
    name = pin.rsplit("/", 1)[0] if "/" in pin else pin
    if re.fullmatch(r"_\d+_", name):
        return "(flops without a name)"
    name = re.sub(r"(\[\d+\])?\$_\w+$", "", name)
    name = re.sub(r"\.g_macros\.g_rows\[\d+\]\.g_tiles\[\d+\]\.g_\w+\.u_macro$", " (macro)", name)
    return re.sub(r"\[\d+\]", "[*]", name)


def parse_violators(path):
    """Failing endpoints grouped by register: count and worst slack."""
    groups = {}
    pending = None
    for number, line in enumerate(read(path), 1):
        if any(pattern.match(line) for pattern in END_SKIP):
            continue
        match = END_ROW.match(line)
        if match:
            pin, slack = match.group(1), float(match.group(5))
        elif END_NAME.match(line) and pending is None:
            pending = END_NAME.match(line).group(1)
            continue
        elif END_VALUES.match(line) and pending is not None:
            pin, slack = pending, float(END_VALUES.match(line).group(3))
            pending = None
        else:
            raise ReportError(f"{path}:{number}: unparsed line: {line.strip()}")
        register = register_of(pin)
        count, worst = groups.get(register, (0, 0.0))
        groups[register] = (count + 1, min(worst, slack))
    if pending is not None:
        raise ReportError(f"{path}: endpoint {pending} without values")
    return groups


def print_violators(groups, worst):
    """Failing endpoints grouped by register, worst first, and the worst path."""
    ranked = sorted(groups.items(), key=lambda item: item[1][1])
    for register, (count, slack) in ranked[:PATHS_SHOWN]:
        print(f"  {slack:8.3f} {count:6d}  {register}")
    start, end, slack = worst
    print(f"  worst path: {start} -> {end} ({slack:.3f})")


def summary(stage):
    """Print one stage's figures; True when its timing fails."""
    instances, macros, area, macro_area = parse_design(REPORTS / f"{stage}_design.txt")
    slacks = {corner: parse_slack(REPORTS / f"{stage}_slack_{corner}.txt", corner) for corner in CORNERS}
    worst = {corner: parse_paths(REPORTS / f"{stage}_setup_{corner}.rpt") for corner in CORNERS}
    violators = {corner: parse_violators(REPORTS / f"{stage}_violators_{corner}.rpt")
                 for corner in CORNERS}
    for corner in CORNERS:
        parse_paths(REPORTS / f"{stage}_hold_{corner}.rpt")

    print(f"== {stage}")
    print(f"{'instances':<28}{instances}")
    print(f"{'macros':<28}{macros}")
    print(f"{'area (um2)':<28}{area} (macros {macro_area})")
    for corner in CORNERS:
        print(f"{'worst setup slack ' + corner + ' (ns)':<28}{slacks[corner][0]:.3f}")
    hold_corner = min(CORNERS, key=lambda corner: slacks[corner][1])
    print(f"{'worst hold slack (ns)':<28}{slacks[hold_corner][1]:.3f} ({hold_corner})")

    failing = False
    for corner in CORNERS:
        groups = violators[corner]
        if slacks[corner][0] < 0 and not groups:
            raise ReportError(f"{stage}: negative setup slack at {corner} but no failing endpoints listed")
        if not groups:
            continue
        failing = True
        total = sum(count for count, _ in groups.values())
        print(f"failing setup endpoints, {corner} corner: {total} in {len(groups)} registers")
        print_violators(groups, worst[corner][0])
    if any(slacks[corner][1] < 0 for corner in CORNERS):
        # Hold is repaired after the clock tree is built, so make pnr judges it
        print("hold negative before the clock tree, see the hold reports")
    print()
    return failing


def main():
    # The raw netlist is printed for reference; the floorplan netlist,
    # after the flow's buffer removal and sizing, decides the exit code.
    summary("1_synth")
    if summary("2_1_floorplan"):
        print("timing not met at 80 MHz")
        return 2
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except ReportError as error:
        print(f"report.py: {error}", file=sys.stderr)
        sys.exit(1)
