#!/usr/bin/env python3
"""Summarize the reports of make synth: gatesyn's results and netlist, laypnr's timing."""

import re
import sys
from collections import Counter
from pathlib import Path

CORNERS = ("WC", "BC")
PATH_COUNT = 10
WIRE_GROUP_COUNT = 15
MACRO = "fakeram_256x64"
FLOP_PREFIX = "DFF"
RESET_FLOP_PREFIX = "DFFASR"


class ReportError(Exception):
    pass


def read(folder, name):
    path = folder / name
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    text = path.read_text()
    if not text.strip():
        raise ReportError(f"empty report {path}")
    return path, text.splitlines()


def one_number(folder, name, pattern):
    path, lines = read(folder, name)
    found = [re.fullmatch(pattern, line.strip()) for line in lines if line.strip()]
    if len(found) != 1 or found[0] is None:
        raise ReportError(f"{path}: expected one line matching '{pattern}'")
    return float(found[0].group(1))


# SYNTHESIS RESULTS
def synth_results(folder):
    path, lines = read(folder, "results.rpt")
    fields = {}
    for line in lines:
        if line.startswith("#") or line.startswith("slacks are"):
            continue
        match = re.fullmatch(r"(cells|registers|area|worst slack|total negative slack|cpu|peak memory)"
                             r" (-?[0-9.]+|none)( s| MB)?", line.strip())
        if not match:
            raise ReportError(f"{path}: cannot parse '{line}'")
        fields[match.group(1)] = match.group(2)
    for key in ("cells", "registers", "area", "worst slack"):
        if key not in fields:
            raise ReportError(f"{path}: no '{key}' line")
    return fields


# NETLIST CENSUS
def census(folder):
    path, lines = read(folder, "lw_top.v")
    by_unit = Counter()
    flops = 0
    macros = 0
    unreset = Counter()
    in_module = False
    for line in lines:
        text = line.strip()
        if text.startswith("module "):
            if in_module:
                raise ReportError(f"{path}: more than one module, the netlist is not flat")
            in_module = True
            continue
        match = re.fullmatch(r"([A-Za-z_][A-Za-z0-9_]*) +(\\\S+|[A-Za-z_][A-Za-z0-9_$]*) +\(", text)
        if not match:
            continue
        cell, name = match.group(1), match.group(2).lstrip("\\")
        if cell in ("module", "input", "output", "wire", "assign"):
            raise ReportError(f"{path}: cannot parse '{text}'")
        unit = name.split(".", 1)[0] if "." in name else "lw_top"
        by_unit[unit] += 1
        if cell.startswith(FLOP_PREFIX):
            flops += 1
            if not cell.startswith(RESET_FLOP_PREFIX):
                unreset[register_name(name)] += 1
        if cell == MACRO:
            macros += 1
    if not by_unit:
        raise ReportError(f"{path}: no cell instances found")
    return by_unit, flops, macros, unreset


# TIMING
def corner_slacks(folder, corner):
    wns = one_number(folder, f"{corner}.wns.rpt", r"worst slack max (-?[0-9.]+)")
    tns = one_number(folder, f"{corner}.tns.rpt", r"tns max (-?[0-9.]+)")
    path, lines = read(folder, f"{corner}.hold.rpt")
    return (wns, tns) + hold_slacks(path, lines)


def hold_slacks(path, lines):
    hold = None
    hold_tns = None
    for line in lines:
        text = line.strip()
        if not text:
            continue
        match = re.fullmatch(r"worst slack min (-?[0-9.]+)", text)
        if match:
            hold = float(match.group(1))
            continue
        match = re.fullmatch(r"tns min (-?[0-9.]+)", text)
        if match:
            hold_tns = float(match.group(1))
            continue
        raise ReportError(f"{path}: cannot parse '{text}'")
    if hold is None or hold_tns is None:
        raise ReportError(f"{path}: no hold slack or hold TNS line")
    return hold, hold_tns


def unit_of(point):
    if "(input port" in point or "(output port" in point:
        return "port"
    name = point.split()[0].lstrip("\\")
    return name.split(".", 1)[0] if "." in name else "lw_top"


def worst_paths(folder, corner, name="setup_paths"):
    path, lines = read(folder, f"{corner}.{name}.rpt")
    paths = []
    start = end = None
    for line in lines:
        text = line.strip()
        if text.startswith("Startpoint:"):
            start = text.split(":", 1)[1].strip()
        elif text.startswith("Endpoint:"):
            end = text.split(":", 1)[1].strip()
        elif re.search(r"\bslack\b", text) and ("VIOLATED" in text or "MET" in text):
            match = re.fullmatch(r"(-?[0-9.]+) +slack \((VIOLATED|MET)\)", text)
            if not match or start is None or end is None:
                raise ReportError(f"{path}: cannot parse slack line '{text}'")
            paths.append((float(match.group(1)), start, end))
            start = end = None
    if not paths:
        raise ReportError(f"{path}: no paths found")
    # Each path group lists its own worst paths.
    return sorted(paths, key=lambda path: path[0])[:PATH_COUNT]


# Paths from an input port to an output port, summed up by the two ports' bus names.
def port_pairs(folder, corner):
    path, lines = read(folder, f"{corner}.in_out.rpt")
    pairs = {}
    listed = False
    for line in lines:
        text = line.strip()
        if not text or text.startswith("---") or text.startswith("Startpoint"):
            listed = listed or text.startswith("Startpoint")
            continue
        if text == "No paths found.":
            return {}
        match = re.fullmatch(r"(\S+) \(input\) +(\S+) \(output\) +(-?[0-9.]+)", text)
        if not match or not listed:
            raise ReportError(f"{path}: cannot parse line '{text}'")
        key = (match.group(1).split("[")[0], match.group(2).split("[")[0])
        slack = float(match.group(3))
        count, worst = pairs.get(key, (0, slack))
        pairs[key] = (count + 1, min(worst, slack))
    if not listed:
        raise ReportError(f"{path}: no path table found")
    return pairs


# Endpoints of synth_paths.rpt are bits of a few wide registers, so they are grouped by
# start and end register with the bit index and the cell suffix taken off.
def register_name(pin):
    name = pin.rsplit("/", 1)[0] if "/" in pin else pin
    name = re.sub(r"\$_[A-Za-z0-9_]+$", "", name)
    return re.sub(r"\[[0-9]+\]", "[]", name)


def wire_groups(folder):
    path, lines = read(folder, "synth_paths.rpt")
    groups = {}
    end = None
    endpoints = 0
    for line in lines:
        match = re.match(r"Endpoint (\S+), slack (-?[0-9.]+)$", line.strip())
        if match:
            if end is not None:
                raise ReportError(f"{path}: endpoint without a startpoint before '{line.strip()}'")
            end, slack = match.group(1), float(match.group(2))
            continue
        match = re.match(r"Startpoint (\S+), ", line.strip())
        if match:
            if end is None:
                raise ReportError(f"{path}: startpoint without an endpoint '{line.strip()}'")
            key = (register_name(match.group(1).rstrip(",")), register_name(end))
            worst, count = groups.get(key, (slack, 0))
            groups[key] = (min(worst, slack), count + 1)
            endpoints += 1
            end = None
    if end is not None:
        raise ReportError(f"{path}: last endpoint has no startpoint")
    if not groups:
        raise ReportError(f"{path}: no paths found")
    rows = sorted(((worst, count, start, stop) for (start, stop), (worst, count) in groups.items()))
    return endpoints, rows


def main():
    if len(sys.argv) != 2:
        print("usage: synth_report.py BUILD_FOLDER", file=sys.stderr)
        return 2
    folder = Path(sys.argv[1])
    try:
        results = synth_results(folder)
        by_unit, flops, macros, unreset = census(folder)
        corners = {}
        for corner in CORNERS:
            corners[corner] = corner_slacks(folder, corner)
            corners[f"{corner} (no reset)"] = corner_slacks(folder, f"{corner}.noreset")
        paths = worst_paths(folder, "WC")
        paths_noreset = worst_paths(folder, "WC.noreset")
        paths_s1 = worst_paths(folder, "WC.noreset", "s1_paths")
        pairs = port_pairs(folder, "WC")
        wire_endpoints, wire_rows = wire_groups(folder)
    except ReportError as error:
        print(f"error: {error}", file=sys.stderr)
        return 1

    total = sum(by_unit.values())
    if total != int(results["cells"]):
        print(f"error: netlist holds {total} cells, results.rpt says {results['cells']}", file=sys.stderr)
        return 1
    if flops != int(results["registers"]):
        print(f"error: netlist holds {flops} flops, results.rpt says {results['registers']} registers",
              file=sys.stderr)
        return 1

    print("Timing (ps, ideal clocks, pin loads only; no reset: without paths from the reset synchronizer)")
    print(f"  {'corner':<16}{'WNS':>10}{'TNS':>14}{'hold WNS':>10}{'hold TNS':>12}")
    for corner, (wns, tns, hold, hold_tns) in corners.items():
        print(f"  {corner:<16}{wns:>10.1f}{tns:>14.1f}{hold:>10.1f}{hold_tns:>12.1f}")
    if results["worst slack"] == "none":
        print("  synthesis estimate at WC with wires: no timed path")
    else:
        print(f"  synthesis estimate at WC with wires: worst slack {float(results['worst slack']):.1f}")
    for title, rows in (("", paths), (" without paths from the reset synchronizer", paths_noreset),
                        (" from the S1 inputs (iss_ld_base, iss_ld_offset, st_iss_base, st_iss_offset)", paths_s1)):
        print()
        print(f"Worst {len(rows)} setup paths at WC{title}")
        print(f"  {'slack':>9}  {'start unit':<12}{'end unit':<12}start -> end")
        for slack, start, end in rows:
            print(f"  {slack:>9.1f}  {unit_of(start):<12}{unit_of(end):<12}{start.split()[0]} -> {end.split()[0]}")
    print()
    print(f"Paths from an input port to an output port at WC, by bus ({len(pairs)} pairs)")
    print(f"  {'slack':>9}  {'paths':>5}  input -> output")
    for (start, end), (count, worst) in sorted(pairs.items(), key=lambda item: item[0]):
        print(f"  {worst:>9.1f}  {count:>5}  {start} -> {end}")
    print()
    print(f"Worst {min(WIRE_GROUP_COUNT, len(wire_rows))} register groups of the synthesis estimate with wires"
          f" ({wire_endpoints} worst endpoints read)")
    print(f"  {'slack':>9}  {'ends':>5}  start -> end")
    for worst, count, start, stop in wire_rows[:WIRE_GROUP_COUNT]:
        print(f"  {worst:>9.1f}  {count:>5}  {start} -> {stop}")
    by_start = {}
    for worst, count, start, stop in wire_rows:
        if start not in by_start:
            by_start[start] = [worst, 0, stop]
        by_start[start][1] += count
    print()
    print(f"Worst {min(WIRE_GROUP_COUNT, len(by_start))} start registers of the same endpoints,"
          " each with its worst end")
    print(f"  {'slack':>9}  {'ends':>5}  start -> end")
    for start, (worst, count, stop) in list(by_start.items())[:WIRE_GROUP_COUNT]:
        print(f"  {worst:>9.1f}  {count:>5}  {start} -> {stop}")
    print()
    print("Cells by unit")
    for unit, count in sorted(by_unit.items(), key=lambda item: -item[1]):
        print(f"  {unit:<16}{count:>9}")
    print(f"  {'total':<16}{total:>9}")
    print()
    print(f"Flops {flops}")
    print(f"Flops without reset {sum(unreset.values())} in {len(unreset)} registers (listed at the end)")
    print(f"Macros {macros} ({MACRO})")
    print(f"Area {results['area']} um2")
    print()
    print("Registers without reset (flops)")
    for name, count in sorted(unreset.items()):
        print(f"  {count:>6}  {name}")

    # Hold and the reset synchronizer's paths are mended in layout, so only setup of
    # the other paths can miss here.
    missed = [f"setup at {corner} ({wns:.1f} ps)" for corner, (wns, _, _, _) in corners.items()
              if corner.endswith("(no reset)") and wns < 0]
    print()
    if missed:
        print("MISSED: " + ", ".join(missed))
        return 1
    print("Setup met at both corners without the reset synchronizer's paths")
    return 0


if __name__ == "__main__":
    sys.exit(main())
