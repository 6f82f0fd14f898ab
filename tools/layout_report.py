#!/usr/bin/env python3
"""Summarize make layout: timing, clock insertion delay and the port offsets by corner, the router's DRC
and open nets, area and cells."""

import argparse
import re
import sys
from collections import Counter
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold", "recovery", "removal")
MACRO = "fakeram_256x64"
MACRO_COUNT = 16
PATH_COUNT = 30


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


# CLOCK INSERTION DELAY
# The hooks write one block per corner: "CORNER WC", then the clock latency report of clk,
# whose "rise -> rise" part lists the earliest and the latest network latency at a
# register clock pin under the columns min and max.
def clock_latency(reports, stage):
    path = reports / f"{stage}_clock_latency.rpt"
    lines = read(path)
    blocks = {}
    corner = None
    for line in lines:
        match = re.fullmatch(r"CORNER (\S+)", line.strip())
        if match:
            corner = match.group(1)
            if corner in blocks:
                raise ReportError(f"{path}: corner {corner} is reported twice")
            blocks[corner] = []
        elif corner is not None:
            blocks[corner].append(line)
    figures = {}
    for corner in CORNERS:
        if corner not in blocks:
            raise ReportError(f"{path}: no clock latency at {corner}")
        figures[corner] = rising_latency(path, corner, blocks[corner])
    return figures


def rising_latency(path, corner, lines):
    where = f"{path}, {corner}"
    texts = [line.rstrip() for line in lines]
    if "Clock clk" not in [text.strip() for text in texts]:
        raise ReportError(f"{where}: no report of clock clk")
    start = texts.index(next(text for text in texts if text.strip() == "Clock clk"))
    try:
        edge = start + [text.strip() for text in texts[start:]].index("rise -> rise")
    except ValueError:
        raise ReportError(f"{where}: no rise -> rise part") from None
    header = texts[edge + 1] if edge + 1 < len(texts) else ""
    if header.split() != ["min", "max"]:
        raise ReportError(f"{where}: no min and max columns after rise -> rise")
    min_end = header.index("min") + 3
    max_end = header.index("max") + 3
    network = {}
    latency = skew = None
    for text in texts[edge + 2:]:
        if not text.strip():
            break
        if set(text.strip()) == {"-"}:
            continue
        match = re.fullmatch(r"( *)(-?[0-9.]+) +network latency (\S+)", text)
        if match:
            column = len(match.group(1)) + len(match.group(2))
            side = {min_end: "min", max_end: "max"}.get(column)
            if side is None or side in network:
                raise ReportError(f"{where}: cannot place '{text.strip()}' under min or max")
            network[side] = (float(match.group(2)), match.group(3))
            continue
        match = re.fullmatch(r" *(-?[0-9.]+) +(-?[0-9.]+) (source latency|latency)", text)
        if match:
            if match.group(3) == "latency":
                latency = float(match.group(1)), float(match.group(2))
            continue
        match = re.fullmatch(r" *(-?[0-9.]+) skew", text)
        if match:
            skew = float(match.group(1))
            continue
        raise ReportError(f"{where}: cannot parse '{text.strip()}'")
    if set(network) != {"min", "max"} or latency is None or skew is None:
        raise ReportError(f"{where}: the rise -> rise part lacks a network latency, the latency or the skew")
    if network["min"][0] > network["max"][0]:
        raise ReportError(f"{where}: the earliest network latency is later than the latest")
    return network["min"], network["max"], latency, skew


# REFERENCE PIN
# The hooks write one block per corner and pin: "CORNER WC PIN <pin>", then the arrival
# report of that pin, whose line for the rising clock edge gives the early and the late
# arrival of a rising clk as "r EARLY:LATE".
def reference_arrival(reports, stage):
    path = reports / f"{stage}_reference_pin.rpt"
    arrivals = {}
    pins = set()
    corner = None
    for line in read(path):
        text = line.strip()
        if not text:
            continue
        match = re.fullmatch(r"CORNER (\S+) PIN (\S+)", text)
        if match:
            corner, pin = match.groups()
            if corner in arrivals:
                raise ReportError(f"{path}: corner {corner} is reported twice")
            pins.add(pin)
            arrivals[corner] = None
            continue
        if corner is None:
            raise ReportError(f"{path}: cannot parse '{text}' before a CORNER line")
        match = re.fullmatch(r"\(clk \^\) r (-?[0-9.]+):(-?[0-9.]+) f ---:---", text)
        if match:
            if arrivals[corner] is not None:
                raise ReportError(f"{path}: two rising arrivals at {corner}")
            arrivals[corner] = float(match.group(1)), float(match.group(2))
            continue
        if re.fullmatch(r"\(clk v\) r ---:--- f (-?[0-9.]+):(-?[0-9.]+)", text):
            continue
        raise ReportError(f"{path}: cannot parse '{text}'")
    if len(pins) != 1:
        raise ReportError(f"{path}: {len(pins)} reference pins, not one")
    for corner in CORNERS:
        if arrivals.get(corner) is None:
            raise ReportError(f"{path}: no rising arrival of clk at {corner}")
    return pins.pop(), arrivals


# The two offsets come from the layout's own copy of the constraints.
def port_offsets(results):
    path = results / "1_2_yosys.sdc"
    offsets = {}
    for line in read(path):
        text = line.split("#", 1)[0].strip()
        match = re.fullmatch(r"set port_offset_(late|early) (-?[0-9.]+)", text)
        if match:
            if match.group(1) in offsets:
                raise ReportError(f"{path}: port_offset_{match.group(1)} is set twice")
            offsets[match.group(1)] = float(match.group(2))
    for side in ("late", "early"):
        if side not in offsets:
            raise ReportError(f"{path}: no port_offset_{side}")
    return offsets


# Every port delay of the final constraints must still count from the reported pin.
def final_port_delays(results, pin):
    path = results / "6_final.sdc"
    delays = 0
    for line in read(path):
        text = line.strip()
        if not re.match(r"set_(input|output)_delay ", text):
            continue
        delays += 1
        match = re.search(r"-reference_pin \[get_pins \{([^}]+)\}\]", text)
        if not match:
            raise ReportError(f"{path}: a port delay without a reference pin: '{text}'")
        if match.group(1) != pin:
            raise ReportError(f"{path}: a port delay counts from {match.group(1)}, not {pin}")
    if not delays:
        raise ReportError(f"{path}: no port delays")
    return delays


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
    parser = argparse.ArgumentParser(description="Summarize make layout and check it against its targets.")
    parser.add_argument("folder", type=Path, help="the layout's WORK_HOME")
    parser.add_argument("--design", default="lw_top", help="the flow's design name")
    parser.add_argument("--macros", type=int, default=MACRO_COUNT, help=f"how many {MACRO} the design holds")
    args = parser.parse_args()
    flow_path = Path("asap7") / args.design / "base"
    reports = args.folder / "reports" / flow_path
    logs = args.folder / "logs" / flow_path
    results = args.folder / "results" / flow_path
    try:
        timing = corner_timing(reports, "6_finish")
        paths = setup_paths(reports, "6_finish")
        insertion = clock_latency(reports, "6_finish")
        reference, arrival = reference_arrival(reports, "6_finish")
        offsets = port_offsets(results)
        port_delays = final_port_delays(results, reference)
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
    print("Clock of clk after detailed route (ps, rising edge, register clock pins)")
    print(f"  {'corner':<8}{'earliest':>10}{'latest':>10}{'skew':>8}{'pin early':>11}{'pin late':>10}"
          f"{'late need':>11}{'early need':>12}")
    for corner in CORNERS:
        _, _, (earliest, latest), skew = insertion[corner]
        pin_early, pin_late = arrival[corner]
        late_need = round(latest - pin_late, 1)
        early_need = round(pin_early - earliest, 1)
        print(f"  {corner:<8}{earliest:>10.1f}{latest:>10.1f}{skew:>8.1f}{pin_early:>11.1f}{pin_late:>10.1f}"
              f"{late_need:>11.1f}{early_need:>12.1f}")
        if late_need > offsets["late"]:
            missed.append(f"port_offset_late {offsets['late']:.1f} ps is under the latest insertion delay less the "
                          f"reference pin's arrival at {corner} ({late_need:.1f} ps)")
        if early_need > offsets["early"]:
            missed.append(f"port_offset_early {offsets['early']:.1f} ps is under the reference pin's arrival less the "
                          f"earliest insertion delay at {corner} ({early_need:.1f} ps)")
    print(f"  reference pin {reference}, port offsets late {offsets['late']:.1f} and early {offsets['early']:.1f},"
          f" {port_delays} port delays of 6_final.sdc count from the pin")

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
    if macros != args.macros:
        missed.append(f"{macros} macros, not {args.macros}")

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
