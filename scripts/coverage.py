#!/usr/bin/env python3
import argparse
import collections
import pathlib
import re
import sys

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
FILE_TARGET = 85.0
POINTS = pathlib.Path("dv/coverage/points.txt")
EXCLUSIONS = pathlib.Path("dv/coverage/exclusions.txt")
RTL_LIST = pathlib.Path("rtl/lw.f")
SIMULATED = {"top", "litmus", "unit"}
RECORD = re.compile(r"^C '(.*)' (\d+)$")


class Error(Exception):
    pass


# READING
def read_coverage(path):
    try:
        text = path.read_text()
    except (OSError, UnicodeDecodeError) as error:
        raise Error(f"cannot read {path}: {error}")
    lines = text.splitlines()
    if not lines or lines[0] != "# SystemC::Coverage-3":
        raise Error(f"{path}: not a Verilator coverage file")
    points = collections.Counter()
    for number, line in enumerate(lines[1:], 2):
        if not line or line.startswith("#"):
            continue
        match = RECORD.match(line)
        if not match:
            raise Error(f"{path}:{number}: cannot parse: {line[:80]!r}")
        points[match.group(1)] += int(match.group(2))
    return points


def fields(key, origin):
    parts = key.split("\x01")
    if parts[0] != "":
        raise Error(f"{origin}: cannot parse key {key[:80]!r}")
    result = {}
    for part in parts[1:]:
        name, separator, value = part.partition("\x02")
        if not separator:
            raise Error(f"{origin}: cannot parse key field {part!r}")
        result[name] = value
    for name in ("t", "h") if result.get("t") in ("user", "covergroup") else ("t", "f", "l"):
        if name not in result:
            raise Error(f"{origin}: point without {name!r}: {key[:80]!r}")
    return result


def read_results(path):
    runs = {}
    try:
        text = pathlib.Path(path).read_text()
    except OSError as error:
        raise Error(f"cannot read the results file: {error}")
    for number, line in enumerate(text.splitlines(), 1):
        words = line.split("\t")
        if len(words) != 3:
            raise Error(f"{path}:{number}: cannot parse: {line!r}")
        runs[words[0]] = (words[1], pathlib.Path(words[2]))
    return runs


def read_table(path, columns, origin):
    rows = []
    try:
        text = path.read_text()
    except OSError as error:
        raise Error(f"cannot read {origin}: {error}")
    for number, line in enumerate(text.splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        words = line.split(None, columns - 1)
        if len(words) != columns:
            raise Error(f"{origin}:{number}: cannot parse: {line!r}")
        rows.append((number, words))
    return rows


def span(text, origin):
    lines = set()
    for part in text.split(","):
        low, _, high = part.partition("-")
        if not low.isdigit() or (high and not high.isdigit()):
            raise Error(f"{origin}: cannot parse line span {text!r}")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def rtl_path(name):
    path = pathlib.Path(name)
    if path.is_absolute():
        try:
            path = path.resolve().relative_to(pathlib.Path.cwd().resolve())
        except ValueError:
            return None
    return str(path) if path.parts and path.parts[0] == "rtl" else None


# LINE AND BRANCH COVERAGE
def code_coverage(merged):
    # Points are summed over instances and benches first. A source line then counts as hit
    # only when every line point that spans it was hit.
    points = collections.Counter()
    for key, count in merged.items():
        point = fields(key, "merged coverage")
        name = rtl_path(point.get("f", ""))
        if name is not None and point["t"] in ("line", "branch"):
            points[(name, point["t"], int(point["l"]), point.get("n", ""), point.get("o", ""),
                    point.get("S", point["l"]))] += count
    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(collections.Counter)
    for (name, kind, line, column, comment, spanned), count in points.items():
        if kind == "branch":
            branches[name][(line, column, comment)] += count
            continue
        for number in span(spanned, name):
            lines[name][number] = min(lines[name].get(number, count), count)
    return lines, branches


def apply_exclusions(lines, branches, strict):
    # A subset run may not reach the file an exclusion names, so only a full run insists.
    excluded_lines = excluded_branches = 0
    for number, (name, line, kind, reason) in read_table(EXCLUSIONS, 4, EXCLUSIONS):
        where = f"{EXCLUSIONS}:{number}"
        if not line.isdigit() or not reason.strip():
            raise Error(f"{where}: expected file, line, kind and reason")
        line = int(line)
        if not strict and name not in lines and name not in branches:
            continue
        if kind == "line":
            if line not in lines.get(name, {}):
                raise Error(f"{where}: {name}:{line} has no line point")
            if lines[name][line]:
                raise Error(f"{where}: {name}:{line} is excluded but was hit")
            del lines[name][line]
            excluded_lines += 1
            continue
        matches = [key for key in branches.get(name, {}) if key[0] == line and key[2] == kind]
        if not matches:
            raise Error(f"{where}: {name}:{line} has no {kind} branch")
        for key in matches:
            if branches[name][key]:
                raise Error(f"{where}: {name}:{line} {kind} is excluded but was hit")
            del branches[name][key]
            excluded_branches += 1
    return excluded_lines, excluded_branches


def percent(hit, total):
    return 100.0 * hit / total if total else None


def cell(hit, total):
    value = percent(hit, total)
    return f"{hit:>5}/{total:<5} " + (f"{value:5.1f}%" if value is not None else "   n/a")


def below(hit, total, target):
    value = percent(hit, total)
    return value is not None and value < target


def report_code(lines, branches, uncovered):
    # A file with no procedural code has no line points (continuous assignments get none).
    expected = [line.strip() for line in RTL_LIST.read_text().splitlines() if line.strip().endswith(".v")]
    failures = []
    print(f"{'file':32} {'lines':>18} {'branches':>18}")
    totals = [0, 0, 0, 0]
    for name in sorted(set(expected) | set(lines) | set(branches)):
        counts = (sum(1 for count in lines[name].values() if count), len(lines[name]),
                  sum(1 for count in branches[name].values() if count), len(branches[name]))
        totals = [a + b for a, b in zip(totals, counts)]
        print(f"{name:32} {cell(*counts[:2])} {cell(*counts[2:])}")
        for hit, total, what in ((*counts[:2], "lines"), (*counts[2:], "branches")):
            if below(hit, total, FILE_TARGET):
                failures.append(f"{name} {what} {percent(hit, total):.1f}% below {FILE_TARGET:.0f}%")
        if uncovered:
            missed = sorted(line for line, count in lines[name].items() if not count)
            if missed:
                print(f"    missed lines {' '.join(map(str, missed))}")
            for (line, column, kind), count in sorted(branches[name].items()):
                if not count:
                    print(f"    missed branch {line}:{column} {kind}")
    print(f"{'total':32} {cell(*totals[:2])} {cell(*totals[2:])}")
    if not totals[1] or not totals[3]:
        failures.append("no line or branch points under rtl/, coverage was not recorded")
    if below(*totals[:2], LINE_TARGET):
        failures.append(f"total lines {percent(*totals[:2]):.1f}% below {LINE_TARGET:.0f}%")
    if below(*totals[2:], BRANCH_TARGET):
        failures.append(f"total branches {percent(*totals[2:]):.1f}% below {BRANCH_TARGET:.0f}%")
    return failures


# FUNCTIONAL COVER POINTS
def user_points(coverage, origin):
    points = collections.Counter()
    for key, count in coverage.items():
        point = fields(key, origin)
        if point["t"] in ("user", "covergroup"):
            points[point["h"]] += count
    return points


def matches(hier, name):
    # Verilator spells a generate index g[0] as g__BRA__0__KET__ and names a covergroup
    # declared in a class __vlAnonCG_<name>. Either spelling matches.
    plain = hier.replace("__BRA__", "[").replace("__KET__", "]")
    plain = re.sub(r"(^|\.)__vlAnonCG_", r"\1", plain)
    return any(full == name or full.endswith("." + name) for full in {hier, plain})


def report_points(coverage, merged, failed, subset):
    failures = []
    cache = {}
    for number, (test, name) in read_table(POINTS, 2, POINTS):
        where = f"{POINTS}:{number}"
        if test == "*":
            if subset:
                print(f"SKIP {test} {name}: merged points are checked only in a full run")
                continue
            source = merged
        elif test in coverage:
            source = coverage[test]
        elif test in failed:
            failures.append(f"{where}: {test} did not pass, {name} not checked")
            continue
        elif subset:
            print(f"SKIP {test} {name}: test not run")
            continue
        else:
            failures.append(f"{where}: {test} is not a simulation run of make test")
            continue
        if test not in cache:
            cache[test] = user_points(source, test)
        counts = [count for hier, count in cache[test].items() if matches(hier, name)]
        if not counts:
            print(f"ERROR {test} {name}: matches no cover point")
            failures.append(f"{where}: {name} matches no cover point of {test}")
            continue
        total = sum(counts)
        print(f"{'PASS' if total else 'FAIL'} {test} {name} {total}")
        if not total:
            failures.append(f"{where}: {name} never hit in {test}")
    return failures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--results", required=True, help="results file written by run_tests.py")
    parser.add_argument("--merged", required=True, help="merged coverage file to write")
    parser.add_argument("--subset", action="store_true", help="a named subset ran, skip the targets")
    parser.add_argument("--uncovered", action="store_true", help="list the missed lines and branches")
    options = parser.parse_args()

    coverage = {}
    skipped = []
    for test, (state, log) in read_results(options.results).items():
        if log.parent.parent.name == "scripts":
            continue
        if log.parent.parent.name not in SIMULATED:
            raise Error(f"{test}: unknown run folder {log.parent}")
        if state != "pass":
            skipped.append(test)
            continue
        coverage[test] = read_coverage(log.parent / "coverage.dat")
    if not coverage:
        raise Error("no passing simulation run, nothing to merge")

    merged = collections.Counter()
    for points in coverage.values():
        merged.update(points)
    pathlib.Path(options.merged).write_text(
        "# SystemC::Coverage-3\n" + "".join(f"C '{key}' {count}\n" for key, count in sorted(merged.items())))

    print(f"coverage of {len(coverage)} runs merged into {options.merged}")
    if skipped:
        print(f"not merged, run did not pass: {' '.join(sorted(skipped))}")
    lines, branches = code_coverage(merged)
    excluded_lines, excluded_branches = apply_exclusions(lines, branches, not options.subset)
    print(f"excluded: {excluded_lines} lines, {excluded_branches} branches ({EXCLUSIONS})")
    failures = report_code(lines, branches, options.uncovered)
    if options.subset:
        failures = []
        print("SKIP line and branch targets: a subset of the tests ran")
    failures += report_points(coverage, merged, skipped, options.subset)

    for failure in failures:
        print(f"FAIL coverage: {failure}")
    print("coverage check " + ("failed" if failures else "passed"))
    return 1 if failures else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except Error as error:
        print(f"error: {error}")
        sys.exit(1)
