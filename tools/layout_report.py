#!/usr/bin/env python3
"""Summarize make layout: timing by corner, the router's DRC and open nets, area and cells."""

import re
import sys
from collections import Counter
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold", "recovery", "removal")
MACRO = "fakeram_256x64"
MACRO_COUNT = 16
PATH_COUNT = 30
FLOW_PATH = Path("asap7") / "lw_top" / "base"


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    text = path.read_text(errors="replace")
    if not text.strip():
        raise ReportError(f"empty report {path}")
    return text.splitlines()


# TIMING BY CORNER
def corner_timing(reports, stage):
    path = reports / f"{stage}_corners.rpt"
    figures = {}
    for line in read(path):
        if not line.strip():
            continue
        match = re.fullmatch(r"(WC|BC) (setup|hold|recovery|removal) role (\S+) wns (-?[0-9.]+) "
                             r"tns (-?[0-9.]+) failing ([0-9]+)", line.strip())
        if not match:
            raise ReportError(f"{path}: cannot parse '{line}'")
        corner, check, role, wns, tns, failing = match.groups()
        figures[corner, check] = (float(wns), float(tns), int(failing), role)
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in figures:
                raise ReportError(f"{path}: no {check} figure at {corner}")
    return figures


def setup_paths(reports, stage):
    path = reports / f"{stage}_setup_wc.rpt"
    lines = read(path)
    paths = []
    start = end = None
    for line in lines:
        text = line.strip()
        if text.startswith("Startpoint:"):
            start = text.split(None, 1)[1]
        elif text.startswith("Endpoint:"):
            end = text.split(None, 1)[1]
        else:
            match = re.fullmatch(r"(-?[0-9.]+) +slack \((MET|VIOLATED)\)", text)
            if match:
                if start is None or end is None:
                    raise ReportError(f"{path}: a slack line without its start and end")
                paths.append((float(match.group(1)), start, end))
                start = end = None
    if not paths:
        raise ReportError(f"{path}: no paths")
    return paths


# ROUTER
def routing(logs, reports):
    path = logs / "5_2_route.log"
    lines = read(path)
    violations = None
    for line in lines:
        match = re.search(r"\[INFO DRT-0199\] +Number of violations = ([0-9]+)", line)
        if match:
            violations = int(match.group(1))
    if violations is None:
        raise ReportError(f"{path}: no count of violations from the router")
    drc = reports / "5_route_drc.rpt"
    listed = 0
    if drc.is_file():
        listed = sum(1 for line in drc.read_text(errors="replace").splitlines()
                     if line.startswith("violation type:"))
    elif violations:
        raise ReportError(f"missing report {drc}")
    return violations, listed


def nets(reports):
    path = reports / "6_finish_nets.rpt"
    figures = {}
    for line in read(path):
        if not line.strip():
            continue
        match = re.fullmatch(r"(signal nets|unrouted nets) ([0-9]+)", line.strip())
        if not match:
            raise ReportError(f"{path}: cannot parse '{line}'")
        figures[match.group(1)] = int(match.group(2))
    for name in ("signal nets", "unrouted nets"):
        if name not in figures:
            raise ReportError(f"{path}: no count of {name}")
    if not figures["signal nets"]:
        raise ReportError(f"{path}: no signal nets counted")
    return figures


# AREA AND CELLS
def area(logs):
    path = logs / "6_report.log"
    found = None
    for line in read(path):
        match = re.fullmatch(r"Design area ([0-9.]+) um\^2 ([0-9.]+)% utilization\.", line.strip())
        if match:
            found = float(match.group(1)), float(match.group(2))
    if found is None:
        raise ReportError(f"{path}: no design area line")
    return found


def census(results):
    path = results / "6_final.v"
    cells = Counter()
    in_module = False
    for line in read(path):
        text = line.strip()
        if text.startswith("module "):
            if in_module:
                raise ReportError(f"{path}: more than one module, the netlist is not flat")
            in_module = True
            continue
        match = re.match(r"([A-Za-z_][A-Za-z0-9_]*) +(\\\S+|[A-Za-z_][A-Za-z0-9_$]*) +\(", text)
        if not match:
            continue
        cell = match.group(1)
        if cell in ("module", "input", "output", "wire", "assign"):
            raise ReportError(f"{path}: cannot parse '{text}'")
        cells[cell] += 1
    if not cells:
        raise ReportError(f"{path}: no cells")
    return cells


def main():
    if len(sys.argv) != 2:
        print("usage: layout_report.py LAYOUT_DIR", file=sys.stderr)
        return 2
    folder = Path(sys.argv[1])
    reports = folder / "reports" / FLOW_PATH
    logs = folder / "logs" / FLOW_PATH
    results = folder / "results" / FLOW_PATH
    try:
        timing = corner_timing(reports, "6_finish")
        paths = setup_paths(reports, "6_finish")
        violations, listed = routing(logs, reports)
        census_nets = nets(reports)
        design_area, utilization = area(logs)
        cells = census(results)
    except ReportError as error:
        print(f"error: {error}", file=sys.stderr)
        return 2

    flops = sum(count for cell, count in cells.items() if cell.startswith("DFF"))
    macros = cells.get(MACRO, 0)
    missed = []

    print("Timing after detailed route (ps, extracted wires, propagated clocks)")
    print(f"  {'corner':<8}{'check':<10}{'WNS':>10}{'TNS':>14}{'failing':>9}")
    for corner in CORNERS:
        for check in CHECKS:
            wns, tns, failing, _ = timing[corner, check]
            print(f"  {corner:<8}{check:<10}{wns:>10.2f}{tns:>14.2f}{failing:>9}")
            if wns < 0:
                missed.append(f"{check} at {corner} ({wns:.2f} ps)")

    print()
    print(f"Router: {violations} DRC violations left ({listed} listed in 5_route_drc.rpt)")
    if violations or listed:
        missed.append(f"{max(violations, listed)} DRC violations")
    unrouted = census_nets["unrouted nets"]
    print(f"Nets: {census_nets['signal nets']} signal nets, {unrouted} unrouted")
    if unrouted:
        missed.append(f"{unrouted} unrouted nets")
    print(f"Design area {design_area:.0f} um2, utilization {utilization:.0f}%")
    print(f"Cells {sum(cells.values())}, flops {flops}, macros {macros} ({MACRO})")
    if macros != MACRO_COUNT:
        missed.append(f"{macros} macros, not {MACRO_COUNT}")

    print()
    print(f"Worst {min(PATH_COUNT, len(paths))} setup paths at WC")
    for slack, start, end in paths[:PATH_COUNT]:
        print(f"  {slack:>9.1f}  {start} -> {end}")

    print()
    if missed:
        print("MISSED: " + ", ".join(missed))
        return 1
    print("All layout targets met")
    return 0


if __name__ == "__main__":
    sys.exit(main())
