#!/usr/bin/env python3
"""Unit-by-unit equivalence for make eqcheck: units, inputs, job files and the results table."""

import argparse
import json
import re
import sys
from collections import Counter
from pathlib import Path

TOP_JOB = "top"
WHOLE_JOB = "routed"


class UnitError(Exception):
    pass


def read_text(path):
    path = Path(path)
    if not path.is_file():
        raise UnitError(f"missing file {path}")
    text = path.read_text(errors="replace")
    if not text.strip():
        raise UnitError(f"empty file {path}")
    return text


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    return re.sub(r"//[^\n]*", " ", text)


# UNITS OF THE TOP
def source_files(list_file):
    files = []
    for line in read_text(list_file).splitlines():
        line = re.sub(r"//.*$", "", line).strip()
        if line and not line.startswith("+"):
            files.append(Path(line))
    if not files:
        raise UnitError(f"{list_file}: no sources")
    return files


def rtl_units(list_file, top):
    defined = {}
    for path in source_files(list_file):
        for name in re.findall(r"^\s*module\s+([A-Za-z_]\w*)", strip_comments(read_text(path)), re.M):
            defined[name] = path
    if top not in defined:
        raise UnitError(f"no module {top} in {list_file}")
    body = strip_comments(read_text(defined[top]))
    body = body[re.search(rf"\bmodule\s+{top}\b", body).start():]
    units = []
    pattern = re.compile(r"(?<![\w$.])([A-Za-z_]\w*)\s*(?:#\s*\((?:[^()]|\([^()]*\))*\))?\s*([A-Za-z_]\w*)\s*\(")
    for match in pattern.finditer(body):
        module, instance = match.groups()
        if module in defined and module != top:
            units.append((module, instance))
    if not units:
        raise UnitError(f"{defined[top]}: no unit instances found")
    instances = [instance for _, instance in units]
    if len(set(instances)) != len(instances):
        raise UnitError(f"{defined[top]}: an instance name is read twice")
    return units


def unit_modules(units):
    modules = []
    for module, _ in units:
        if module not in modules:
            modules.append(module)
    return modules


# Every unit instance but those that stay in the top is proved alone, in a job named after
# the instance. The top's own logic and the units that stay in it are proved in the top
# job, where every other unit is a black box.
def plan_jobs(units, always_in):
    modules = unit_modules(units)
    for module in always_in:
        if module not in modules:
            raise UnitError(f"{module} is not a unit of the top")
    jobs = [(TOP_JOB, list(always_in))]
    for module, instance in units:
        if module not in always_in:
            if instance in (TOP_JOB, WHOLE_JOB):
                raise UnitError(f"the instance {instance} has the name of a job")
            jobs.append((instance, [module]))
    return jobs


# A split unit is proved one level down: its own logic in the unit's job, with its
# sub-modules as black boxes, and each sub-module instance alone in a job named
# unit.instance. Synthesis keeps the sub-modules too.
def split_units(args, units):
    placed = {instance: module for module, instance in units}
    found = {}
    for instance in args.split:
        if instance not in placed or placed[instance] in args.always_in:
            raise UnitError(f"{instance} is no unit job that can be split")
        found[instance] = rtl_units(args.list, placed[instance])
    return found


def container(args, job):
    # The RTL module and the unit instances whose boxes the job's reference holds.
    units = rtl_units(args.list, args.top)
    if "." not in job:
        return args.top, units, None
    parent, _ = job.split(".", 1)
    split = split_units(args, units)
    if parent not in split:
        raise UnitError(f"{parent} is not split")
    return dict((instance, module) for module, instance in units)[parent], split[parent], parent


def all_jobs(args, units):
    split = split_units(args, units)
    jobs = []
    for job, modules in plan_jobs(units, args.always_in):
        jobs.append((job, modules))
        for module, instance in split.get(job, []):
            jobs.append((f"{job}.{instance}", [module]))
    return jobs


def command_units(args):
    units = rtl_units(args.list, args.top)
    if args.modules:
        names = unit_modules(units + [unit for inner in split_units(args, units).values() for unit in inner])
    elif args.jobs:
        names = [job for job, _ in all_jobs(args, units)]
    else:
        plan_jobs(units, args.always_in)
        names = [module for module in unit_modules(units) if module not in args.always_in]
    print(" ".join(names))
    return 0


# NETLIST MODULES
MODULE_START = re.compile(r"^\s*module\s+(\\\S+|[A-Za-z_][\w$]*)")
INSTANCE = re.compile(r"^(\s*)(\\\S+|[A-Za-z_][\w$]*)(\s+)(\\\S+|[A-Za-z_][\w$]*)(\s*\()")
KEYWORDS = {"module", "endmodule", "input", "output", "inout", "wire", "reg", "assign", "supply0", "supply1"}


# An attribute line such as (* blackbox *) belongs to the module that follows it.
def split_modules(path):
    header = []
    attributes = []
    modules = {}
    order = []
    current = None
    for line in read_text(path).splitlines(keepends=True):
        if current is None:
            match = MODULE_START.match(line)
            if match:
                current = match.group(1)
                if current in modules:
                    raise UnitError(f"{path}: module {current} is written twice")
                modules[current] = attributes + [line]
                attributes = []
                order.append(current)
            elif line.strip().startswith("(*"):
                attributes.append(line)
            elif line.strip():
                if attributes:
                    raise UnitError(f"{path}: an attribute stands before '{line.strip()}'")
                header.append(line)
            continue
        modules[current].append(line)
        if re.match(r"^\s*endmodule\b", line):
            current = None
    if current is not None:
        raise UnitError(f"{path}: module {current} has no endmodule")
    if attributes:
        raise UnitError(f"{path}: an attribute stands after the last module")
    if not modules:
        raise UnitError(f"{path}: no modules")
    return header, modules, order


def instances(lines, names):
    found = []
    for number, line in enumerate(lines):
        match = INSTANCE.match(line)
        if match and match.group(2) not in KEYWORDS and match.group(2) in names:
            found.append((number, match.group(2), match.group(4).lstrip("\\")))
    return found


def reachable(module, modules):
    seen = []
    stack = [module]
    while stack:
        name = stack.pop()
        if name in seen:
            continue
        seen.append(name)
        stack += [child for _, child, _ in instances(modules[name], modules)]
    return seen


def top_units(modules, top, units):
    if top not in modules:
        raise UnitError(f"the netlist has no module {top}")
    placed = {instance: module for _, module, instance in instances(modules[top], modules)}
    expected = {instance for _, instance in units}
    missing = sorted(expected - set(placed))
    if missing:
        raise UnitError(f"the netlist's top lacks the units {', '.join(missing)}")
    extra = sorted(set(placed) - expected)
    if extra:
        raise UnitError(f"the netlist's top holds modules that are no units: {', '.join(extra)}")
    return placed


def ports(lines):
    found = set()
    for line in lines:
        match = re.match(r"^\s*(input|output|inout)\s+(\[[^]]*\]\s*)?(\\\S+|[A-Za-z_][\w$]*)\s*;", line)
        if match:
            found.add((match.group(1), (match.group(2) or "").replace(" ", ""), match.group(3)))
    return found


def ref_boxes(path, top):
    header, modules, _ = split_modules(path)
    if top not in modules:
        raise UnitError(f"{path}: no module {top}")
    boxes = {}
    for line in modules[top]:
        match = INSTANCE.match(line)
        if match and match.group(2) not in KEYWORDS and not match.group(2).startswith("\\$"):
            boxes[match.group(4).lstrip("\\")] = match.group(2)
    return boxes


def rename_module(lines, name):
    for number, line in enumerate(lines):
        match = MODULE_START.match(line)
        if match:
            return lines[:number] + [line[:match.start(1)] + name + line[match.end(1):]] + lines[number + 1:]
    raise UnitError(f"no module header in '{lines[0].strip()}'")


def write_netlist(path, header, top_lines, bodies):
    with open(path, "w") as out:
        out.writelines(header)
        out.writelines(top_lines)
        for lines in bodies:
            out.writelines(lines)


# INPUTS OF THE TOP JOB
def command_inputs(args):
    units = rtl_units(args.list, args.top)
    plan_jobs(units, args.always_in)
    proved = set(args.always_in)
    boxed = {instance: module for module, instance in units if module not in proved}
    top, built, job = args.top, args.top, TOP_JOB

    header, modules, order = split_modules(args.netlist)
    placed = top_units(modules, args.top, units)
    if args.unit:
        job = args.unit
        inner = split_units(args, units).get(args.unit)
        if inner is None:
            raise UnitError(f"{args.unit} is not split")
        top, built = dict((instance, module) for module, instance in units)[args.unit], placed[args.unit]
        units, proved = inner, set()
        boxed = {instance: module for module, instance in units}
        placed = top_units(modules, built, units)
    box_names = ref_boxes(args.ref, top)

    # The boxed units keep their instances and pins, under the reference's box names.
    top_lines = rename_module(list(modules[built]), top)
    renamed = set()
    for number, module, instance in instances(top_lines, modules):
        if instance in boxed:
            renamed.add(instance)
            if instance not in box_names:
                raise UnitError(f"{args.ref}: no box for {instance}")
            match = INSTANCE.match(top_lines[number])
            top_lines[number] = (match.group(1) + box_names[instance] + match.group(3) + match.group(4)
                                 + match.group(5) + top_lines[number][match.end():])

    if renamed != set(boxed):
        raise UnitError(f"the netlist's top lacks the boxed units {', '.join(sorted(set(boxed) - renamed))}")

    kept = {name for instance, module in placed.items() if instance not in boxed for name in reachable(module, modules)}
    write_netlist(args.output, header, top_lines, [modules[name] for name in order if name in kept])

    # The macro comes from its Liberty file, which a box of the same name would shadow.
    box_header, box_modules, box_order = split_modules(args.boxes)
    written = 0
    with open(args.boxes_output, "w") as out:
        out.writelines(box_header)
        for name in box_order:
            if name.lstrip("\\") in args.liberty_cells:
                continue
            out.writelines(box_modules[name])
            written += 1
    wanted = {box_names[instance] for instance in boxed}
    for instance in boxed:
        netlist_ports = ports(modules[placed[instance]])
        box_ports = ports(box_modules.get(box_names[instance], []))
        if not netlist_ports or netlist_ports != box_ports:
            differ = sorted(netlist_ports ^ box_ports)[:4]
            raise UnitError(f"{instance}: the ports of {placed[instance]} differ from those of box"
                            f" {box_names[instance]}, for example {differ}")
    if written != len(wanted) or not wanted <= set(box_order):
        raise UnitError(f"{args.boxes}: boxes {sorted(set(box_order))} do not fit the units boxed here"
                        f" ({sorted(wanted)})")

    # The clock and reset pins of each box are recorded. Jobs do not name them, because the
    # checker takes only pins of library cells as box controls.
    # A unit without registers has neither.
    controls = set()
    for instance in boxed:
        name = box_names[instance]
        declared = "".join(box_modules[name])
        for pin in args.box_pins:
            if re.search(rf"^\s*input\s+(\[[^]]*\]\s*)?{re.escape(pin)}\s*;", declared, re.M):
                controls.add(f"{name}/{pin}")
    for pin in args.box_pins:
        if boxed and not any(control.endswith(f"/{pin}") for control in controls):
            raise UnitError(f"{args.boxes}: no box has an input {pin}")
    print(json.dumps({"job": job, "proved": sorted(proved), "boxed": sorted(boxed),
                      "controls": sorted(set(controls))}))
    return 0


# INPUTS OF A UNIT JOB
# A parameter of a box is written as a sized constant, such as 32'sh00000026.
def box_parameters(path):
    found = {}
    pattern = re.compile(r"^//\s*(\S+):\s*([A-Za-z_]\w*)\s*#\((.*)\)\s*$")
    for line in read_text(path).splitlines():
        match = pattern.match(line)
        if not match:
            continue
        values = []
        for name, value in re.findall(r"\.([A-Za-z_]\w*)\(([^()]*)\)", match.group(3)):
            number = re.fullmatch(r"(\d+)'(s?)([hdb])([0-9a-fA-F_]+)", value.strip())
            if not number:
                raise UnitError(f"{path}: parameter {name} of {match.group(1)} is no sized number: {value}")
            width, signed, base, digits = number.groups()
            parsed = int(digits.replace("_", ""), {"h": 16, "d": 10, "b": 2}[base])
            if signed and parsed >= 1 << (int(width) - 1):
                parsed -= 1 << int(width)
            values.append(f"{name}={parsed}")
        found[match.group(1)] = (match.group(2), values)
    return found


def command_unit(args):
    top_level = rtl_units(args.list, args.top)
    jobs = dict(all_jobs(args, top_level))
    if args.job not in jobs or args.job == TOP_JOB:
        raise UnitError(f"no unit job {args.job}")
    module = jobs[args.job][0]
    holder, units, parent = container(args, args.job)
    instance = args.job.split(".", 1)[1] if parent else args.job

    # Parameters of the instance, from the reference of the job that boxes it, whose boxes
    # are named by them.
    box_names = ref_boxes(args.ref, holder)
    if instance not in box_names:
        raise UnitError(f"{args.ref}: no box for {instance}")
    parameters = box_parameters(args.boxes)
    box = box_names[instance]
    if box in parameters:
        if parameters[box][0] != module:
            raise UnitError(f"{args.boxes}: box {box} is a {parameters[box][0]}, not a {module}")
        values = parameters[box][1]
    elif box == module:
        values = []
    else:
        raise UnitError(f"{args.boxes}: no parameters for box {box}")

    # The instance's module of the netlist, under the name of the RTL's module.
    header, modules, order = split_modules(args.netlist)
    placed = top_units(modules, args.top, top_level)
    if parent:
        placed = top_units(modules, placed[parent], units)
    built = placed[instance]
    kept = reachable(built, modules)
    if module in kept and module != built:
        raise UnitError(f"{args.netlist}: {module} lies below {built}")
    lines = rename_module(list(modules[built]), module)
    bodies = [lines if name == built else modules[name] for name in order if name in kept]
    write_netlist(args.output, header, [], bodies)

    # A unit without registers has no clock and no reset.
    declared = {name for _, _, name in ports(modules[built])}
    clocked = all(pin in declared for pin in args.clock_pins)
    if not clocked and any(pin in declared for pin in args.clock_pins):
        raise UnitError(f"{built} has some of the pins {' '.join(args.clock_pins)} but not all")
    print(" ".join([module, "1" if clocked else "0"] + [f"-G{value}" for value in values]))
    return 0


# A unit job takes its macros from their Liberty files, and every other module of the unit
# is built in its netlist, so the reference may hold no other box.
def command_unit_boxes(args):
    names = [match.group(1) for match in map(MODULE_START.match, strip_comments(read_text(args.boxes)).splitlines())
             if match]
    others = [name for name in names if name.lstrip("\\") not in args.liberty_cells]
    if others:
        raise UnitError(f"{args.boxes}: boxes other than macros: {' '.join(others)}")
    return 0


# FLAT AND HIERARCHICAL NETLISTS OF ONE RUN
def cell_count(lines, modules):
    count = 0
    for line in lines:
        match = INSTANCE.match(line)
        if match and match.group(2) not in KEYWORDS and match.group(2) not in modules:
            count += 1
    return count


def command_census(args):
    units = rtl_units(args.list, args.top)
    _, modules, _ = split_modules(args.hier)
    placed = top_units(modules, args.top, units)
    expected = Counter()
    expected[args.top] = cell_count(modules[args.top], modules)
    for instance, module in placed.items():
        expected[instance] = sum(cell_count(modules[name], modules) for name in reachable(module, modules))

    found = Counter()
    in_module = False
    for line in read_text(args.flat).splitlines():
        if MODULE_START.match(line):
            if in_module:
                raise UnitError(f"{args.flat}: more than one module, the netlist is not flat")
            in_module = True
            continue
        match = INSTANCE.match(line)
        if not match or match.group(2) in KEYWORDS:
            continue
        name = match.group(4).lstrip("\\")
        unit = name.split(".", 1)[0] if "." in name else args.top
        found[unit if unit in placed else args.top] += 1
    if found != expected:
        rows = [f"{unit} {expected[unit]} {found[unit]}" for unit in sorted(set(expected) | set(found))
                if expected[unit] != found[unit]]
        raise UnitError(f"cells by unit differ between {args.hier} and {args.flat} (unit, hierarchical,"
                        f" flat): {'; '.join(rows)}")
    print(f"{sum(found.values())} cells in {len(placed)} units and the top agree between the two netlists")
    return 0


# JOB FILE
def yaml_list(items):
    return "[" + ", ".join(f"'{item}'" for item in items) + "]"


def command_job(args):
    lines = ["input_paths:"]
    for design in args.design:
        lines.append(f"  - {yaml_list(design.split(','))}")
    lines += [f"verilog_design1_top: {args.top}", f"verilog_design2_top: {args.top}",
              f"liberty_files: {yaml_list(args.liberty)}", f"mode: {args.mode}"]
    lines += [f"{key}: {value}" for key, value in (item.split("=", 1) for item in args.key)]
    if args.clock:
        lines.append(f"clock: {yaml_list(args.clock)}")
    elif args.reset:
        raise UnitError("a reset needs a clock")
    if args.reset:
        lines.append("reset: {" + ", ".join(f"{name}: {level}" for name, level in
                                             (item.split("=", 1) for item in args.reset)) + "}")
        lines.append(f"reset_cycles: {args.reset_cycles}")
    if args.hints:
        lines.append(f"hints: {yaml_list(args.hints)}")
    lines += [f"threads: {args.threads}", f"budget_wall_s: {args.wall}", "report_json: report.json",
              "log_file: eqcheck.log"]
    Path(args.output).write_text("\n".join(lines) + "\n")
    return 0


# RESULTS TABLE
def command_table(args):
    units = rtl_units(args.list, args.top)
    jobs = all_jobs(args, units)
    split = split_units(args, units)
    rows = []
    for job, modules in jobs:
        if job == TOP_JOB:
            parts = [args.top] + [instance for module, instance in units if module in modules]
        elif job in split:
            parts = [f"{job} ({modules[0]}) with its sub-modules boxed"]
        else:
            parts = [f"{job} ({modules[0]})"]
        rows.append((job, ", ".join(parts)))
    rows.append((WHOLE_JOB, "routed netlist against the synthesized netlist"))

    failed = []
    print(f"{'job':<18}{'result':<10}{'seconds':>9}  proves")
    for job, proves in rows:
        folder = Path(args.folder) / job
        result, seconds = job_result(folder)
        print(f"{job:<18}{result:<10}{seconds:>9}  {proves}")
        if result != "pass":
            failed.append(job)
    if failed:
        print(f"not proved: {' '.join(failed)}")
        return 1
    print(f"all {len(rows)} jobs passed")
    return 0


# Only eqcheck's exit code 0, with a report that parses, is a pass. 1 is a difference,
# 2 no answer within the budget, and 3 to 5 a job that did not run.
def job_result(folder):
    record = folder / "result.tsv"
    if not record.is_file():
        return "missing", "-"
    fields = record.read_text().split()
    if len(fields) != 2 or not all(field.isdigit() for field in fields):
        return "unparsed", "-"
    status, seconds = int(fields[0]), fields[1]
    if status != 0:
        return {1: "differs", 2: "open"}.get(status, f"exit {status}"), seconds
    try:
        json.loads((folder / "report.json").read_text())
    except (OSError, ValueError):
        return "no report", seconds
    return "pass", seconds


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)

    def design_options(command):
        command.add_argument("--list", required=True)
        command.add_argument("--top", required=True)
        command.add_argument("--always-in", nargs="*", default=[])
        command.add_argument("--split", nargs="*", default=[], help="units proved one level down")

    units = commands.add_parser("units", help="list the top's unit modules or the jobs, on one line")
    design_options(units)
    listed = units.add_mutually_exclusive_group(required=True)
    listed.add_argument("--modules", action="store_true", help="every unit module")
    listed.add_argument("--jobs", action="store_true", help="the job names")
    listed.add_argument("--boxed", action="store_true", help="the unit modules that the top job boxes")
    units.set_defaults(run=command_units)

    inputs = commands.add_parser("inputs", help="write the netlist and boxes of the top job")
    design_options(inputs)
    inputs.add_argument("--netlist", required=True, help="the hierarchical netlist")
    inputs.add_argument("--ref", required=True, help="the reference, for its box names")
    inputs.add_argument("--boxes", required=True, help="the reference's box file")
    inputs.add_argument("--liberty-cells", nargs="*", default=[])
    inputs.add_argument("--box-pins", nargs="*", default=[])
    inputs.add_argument("--output", required=True)
    inputs.add_argument("--boxes-output", required=True)
    inputs.add_argument("--unit", help="a split unit, whose sub-modules the job boxes, instead of the top")
    inputs.set_defaults(run=command_inputs)

    unit = commands.add_parser("unit", help="write the netlist of one unit job and print its module,"
                                " whether it is clocked and its parameters")
    design_options(unit)
    unit.add_argument("--job", required=True)
    unit.add_argument("--netlist", required=True, help="the hierarchical netlist")
    unit.add_argument("--ref", required=True, help="the reference that boxes the unit, for its box names")
    unit.add_argument("--boxes", required=True, help="that reference's box file, with the boxes' parameters")
    unit.add_argument("--clock-pins", nargs="+", required=True)
    unit.add_argument("--output", required=True)
    unit.set_defaults(run=command_unit)

    unit_boxes = commands.add_parser("unit-boxes", help="check that a unit's reference boxes only macros")
    unit_boxes.add_argument("--boxes", required=True)
    unit_boxes.add_argument("--liberty-cells", nargs="*", default=[])
    unit_boxes.set_defaults(run=command_unit_boxes)

    census = commands.add_parser("census", help="compare cells by unit in the flat and hierarchical netlists")
    design_options(census)
    census.add_argument("--hier", required=True)
    census.add_argument("--flat", required=True)
    census.set_defaults(run=command_census)

    job = commands.add_parser("job", help="write a job file")
    job.add_argument("--output", required=True)
    job.add_argument("--design", action="append", required=True, help="files of one design, parted by commas")
    job.add_argument("--top", required=True)
    job.add_argument("--liberty", nargs="+", required=True)
    job.add_argument("--mode", required=True)
    job.add_argument("--key", action="append", default=[], help="another key as KEY=VALUE")
    job.add_argument("--clock", nargs="*", default=[], help="none for a unit without registers")
    job.add_argument("--reset", nargs="*", default=[], help="NAME=LEVEL")
    job.add_argument("--reset-cycles", type=int, default=0)
    job.add_argument("--hints", nargs="*", default=[])
    job.add_argument("--threads", type=int, required=True)
    job.add_argument("--wall", type=int, required=True)
    job.set_defaults(run=command_job)

    table = commands.add_parser("table", help="print the results of every job")
    design_options(table)
    table.add_argument("--folder", required=True)
    table.set_defaults(run=command_table)

    args = parser.parse_args()
    try:
        return args.run(args)
    except UnitError as error:
        print(f"error: {error}", file=sys.stderr)
        return 2


if __name__ == "__main__":
    sys.exit(main())
