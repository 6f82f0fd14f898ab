#!/usr/bin/env python3
import argparse
import concurrent.futures
import hashlib
import os
import pathlib
import re
import shutil
import subprocess
import sys

TABLE = pathlib.Path("dv/mutants/table.tsv")
RESOLVED = pathlib.Path("dv/mutants/resolved.tsv")
MAX_WAIVED = 2
WORK = pathlib.Path("build/mutants")
HEADER = ("# Deliberate test bugs. Each row is a one-line fault that make mutants applies to a copy of the\n"
          "# tree under build/mutants/<id>/. No row is ever applied to the product files.\n"
          "id\tfile\tline\told\tnew\ttest\tkind\toperator\n")
SEED = b"leeward-lsu mutants"

CONTROL_NAMES = re.compile(r"valid|vld|ready|rdy|state|sel|gnt|grant|req|busy|done|pend|hit|ack|stall|"
                           r"kill|flush|full|empty|alloc|free|lock|pin|fire|drain|start|last|first|need|"
                           r"sent|drop|match|wait|err|_en\b|^en\b", re.I)
ASSIGN = re.compile(r"^\s*(assign\s+)?([A-Za-z_]\w*(\s*\[[^\]]*\])*|\{[^}]*\})\s*(<=|=)(?!=)")
CONDITION = re.compile(r"^\s*(end\s+)?(else\s+)?(if|case[xz]?)\s*\(")
SKIP = re.compile(r"^\s*(//|input|output|inout|wire|reg|integer|localparam|parameter|`|\.|for\s*\(|"
                  r"generate|genvar|module|endmodule|function|task)|\$")

# FAULT OPERATORS
# Each is (name, pattern, replacement). The pattern is applied to the expression part only,
# so the non-blocking <= is never taken for a compare.
OPERATORS = [
    ("eq_to_ne", r"==", "!="),
    ("ne_to_eq", r"!=", "=="),
    ("land_to_lor", r"&&", "||"),
    ("lor_to_land", r"\|\|", "&&"),
    ("and_to_or", r"(?<![&|])&(?![&|])", "|"),
    ("or_to_and", r"(?<![&|])\|(?![&|])", "&"),
    ("lt_to_le", r"(?<![<>=!])<(?![<=])", "<="),
    ("le_to_lt", r"(?<![<>])<=", "<"),
    ("gt_to_ge", r"(?<![<>=-])>(?![>=])", ">="),
    ("ge_to_gt", r"(?<![<>])>=", ">"),
    ("plus_one_to_minus", r"\+\s*((\d+)?'[dDbBhH])?1\b", "- 1"),
    ("minus_one_to_plus", r"(?<![\[:])-\s*((\d+)?'[dDbBhH])?1\b", "+ 1"),
]


def expression_span(text, kind):
    condition = CONDITION.match(text)
    if condition:
        start = condition.end()
        depth = 1
        for position in range(start, len(text)):
            depth += {"(": 1, ")": -1}.get(text[position], 0)
            if depth == 0:
                return start, position
        return None
    assign = ASSIGN.match(text)
    if assign:
        end = text.rfind(";")
        return assign.end(), end if end > assign.end() else len(text)
    return None


def classify(text):
    # Reset branches are left out, because every test fails on them at once.
    if SKIP.match(text) or not text.strip() or "rst_n" in text:
        return None
    if CONDITION.match(text):
        return "control"
    assign = ASSIGN.match(text)
    if not assign:
        return None
    return "control" if CONTROL_NAMES.search(assign.group(2)) else "datapath"


def mutations(text, kind):
    span = expression_span(text, kind)
    if not span:
        return []
    start, end = span
    expression = text[start:end]
    found = []
    depth, outside = 0, []
    for character in expression:
        depth += {"[": 1, "]": -1}.get(character, 0)
        outside.append(depth == 0)
    for repeat in re.finditer(r"\{\s*\([^()]*\)\s*\{", expression):
        outside[repeat.start():repeat.end()] = [False] * (repeat.end() - repeat.start())
    for name, pattern, replacement in OPERATORS:
        # Leave selects alone, because a changed bound mostly fails to build.
        match = next((m for m in re.finditer(pattern, expression) if outside[m.start()]), None)
        if match:
            new = expression[:match.start()] + replacement + expression[match.end():]
            found.append((name, text[:start] + new + text[end:]))
    if CONDITION.match(text) and not text.lstrip().startswith("case"):
        found.append(("invert_condition", text[:start] + "!(" + expression + ")" + text[end:]))
    if kind == "control" and ASSIGN.match(text) and expression.strip() not in ("1'b0", "1'b1"):
        constant = "1'b0" if ("~" in expression or "!" in expression) else "1'b1"
        found.append(("stuck_" + constant[-1], text[:start] + " " + constant + text[end:]))
    return found


def random_source(path):
    with open(path, "wb") as out:
        for counter in range(1 << 14):
            out.write(hashlib.sha256(SEED + counter.to_bytes(4, "little")).digest())


def read_table():
    rows = []
    if TABLE.is_file():
        for line in TABLE.read_text().splitlines():
            if line and not line.startswith("#") and not line.startswith("id\t"):
                fields = line.split("\t")
                rows.append(dict(zip(["id", "file", "line", "old", "new", "test", "kind", "operator"], fields)))
    return rows


def draw(options):
    WORK.mkdir(parents=True, exist_ok=True)
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    tests = {}
    for unit in options.units:
        name, _, test = unit.partition(":")
        tests[name] = test or f"tb_{name}"

    # CANDIDATE LINES
    pools = {"control": [], "datapath": []}
    for unit in tests:
        for path in sorted(pathlib.Path("rtl", unit).glob("*.v")):
            for number, text in enumerate(path.read_text().splitlines(), 1):
                kind = classify(text)
                if kind and mutations(text, kind) and (str(path), str(number)) not in taken:
                    pools[kind].append(f"{path}\t{number}\t{unit}")

    # DRAW WITH SHUF
    source = WORK / "random.bin"
    random_source(source)
    halves = {"control": (options.count + 1) // 2, "datapath": options.count // 2}
    drawn = []
    for kind, lines in pools.items():
        if len(lines) < halves[kind]:
            sys.exit(f"error: only {len(lines)} {kind} lines for {halves[kind]} mutants")
        picked = subprocess.run(["shuf", f"--random-source={source}", "-n", str(halves[kind])],
                                input="\n".join(lines) + "\n", capture_output=True, text=True,
                                check=True).stdout.split("\n")
        drawn += [(kind, line.split("\t")) for line in picked if line]

    # PICK A FAULT PER LINE
    next_id = max([int(row["id"][1:]) for row in rows] + [0]) + 1
    for kind, (file, number, unit) in drawn:
        text = pathlib.Path(file).read_text().splitlines()[int(number) - 1]
        choices = mutations(text, kind)
        operator, new = choices[next_id % len(choices)]
        rows.append({"id": f"m{next_id:03d}", "file": file, "line": number, "old": text.strip(),
                     "new": new.strip(), "test": tests[unit], "kind": kind, "operator": operator})
        next_id += 1

    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with open(TABLE, "w") as out:
        out.write(HEADER)
        for row in rows:
            out.write("\t".join(row[key] for key in ["id", "file", "line", "old", "new", "test", "kind",
                                                     "operator"]) + "\n")
    print(f"{len(drawn)} rows added, {len(rows)} in {TABLE}")


def copy_tree(folder):
    if folder.exists():
        shutil.rmtree(folder)
    shutil.copytree(".", folder, ignore=shutil.ignore_patterns(".git", "build"), symlinks=True)


def run_test(folder, test):
    # A test named test@four-state runs on the four-state simulator, where an unknown value
    # stays unknown instead of taking a random two-state value.
    results = folder / "results.tsv"
    environment = dict(os.environ, JOBS="1")
    name, _, mode = test.partition("@")
    if mode == "four-state":
        command = ["make", "-s", "test", f"SIM={os.environ['FOUR_STATE_SIM']}", f"TESTS={name}",
                   "BUILD=build/four-state", "RESULTS=results.tsv"]
    else:
        command = [sys.executable, "scripts/run_tests.py", "--build", "build/test", "--only", name,
                   "--results", "results.tsv"]
    with open(folder / "mutant.log", "w") as log:
        subprocess.run(command, cwd=folder, env=environment, stdout=log, stderr=subprocess.STDOUT)
    if not results.is_file():
        return "error"
    return results.read_text().split("\t")[1]


def apply(row, folder):
    path = folder / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # The line moved: take the one exact match, else the row's line is gone.
        matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return False
        index = matches[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def read_resolved():
    resolved = {}
    if RESOLVED.is_file():
        for line in RESOLVED.read_text().splitlines():
            if line and not line.startswith("#"):
                fields = line.split("\t")
                resolved[fields[0]] = {"how": fields[1], "scope": fields[2], "reason": fields[3],
                                       "nomatch": fields[4].split() if len(fields) > 4 else []}
    return resolved


def prove_equivalent(row, folder, scope, nomatch):
    # The scope names the unit files read together, so a signal that only differs where
    # nothing reads it is judged at the unit's ports.
    units, top = scope.split(":")
    files = sorted(str(path.relative_to(folder)) for unit in units.split(",")
                   for path in (folder / "rtl" / unit).glob("*.v"))
    models = " ".join(str(path.resolve()) for path in sorted(pathlib.Path("dv/models").glob("*.v")))
    proof = folder / "eqy"
    proof.mkdir(exist_ok=True)
    sections = []
    for side, root in (("gold", pathlib.Path.cwd()), ("gate", folder.resolve())):
        paths = " ".join(str(root / name) for name in files)
        sections.append(f"[{side}]\nread_verilog -I{root / 'rtl/include'} {paths}\n"
                        f"read_verilog -lib {models}\nprep -top {top}\nflatten\nopt_clean\n")
    # Nets left unmatched join the partition that reads them, so a proof can see the logic
    # that drives them instead of taking them as free inputs.
    if nomatch:
        sections.append(f"[match {top}]\n" + "".join(f"gold-nomatch {name}\ngate-nomatch {name}\n"
                                                      for name in nomatch))
    sections.append("[strategy simple]\nuse sat\ndepth 5\n")
    (proof / "equivalence.eqy").write_text("\n".join(sections))
    with open(proof / "eqy.log", "w") as log:
        result = subprocess.run(["eqy", "-j", str(os.cpu_count()), "-f", "equivalence.eqy"], cwd=proof, stdout=log,
                                stderr=subprocess.STDOUT)
    return "equivalent" if result.returncode == 0 else "not proved equivalent"


def mutant(row, resolved):
    folder = WORK / row["id"]
    copy_tree(folder)
    if not apply(row, folder):
        return "gone"
    state = run_test(folder, row["test"])
    state = {"fail": "killed", "pass": "survived", "build": "no build", "timeout": "timed out"}.get(state, state)
    entry = resolved.get(row["id"])
    if state == "survived" and entry and entry["how"] == "equivalent":
        return prove_equivalent(row, folder, entry["scope"], entry["nomatch"])
    if state == "survived" and entry and entry["how"] == "waived":
        return "waived"
    return state


def run(options):
    if "SIM_BUILD" not in os.environ:
        sys.exit("error: run through make mutants, which sets the simulator commands")
    rows = [row for row in read_table() if not options.ids or row["id"] in options.ids]
    if not rows:
        sys.exit(f"error: no rows in {TABLE}")
    resolved = read_resolved()
    waived = [key for key, entry in resolved.items() if entry["how"] == "waived"]
    if len(waived) > MAX_WAIVED:
        sys.exit(f"error: {len(waived)} waived mutants, at most {MAX_WAIVED} allowed")
    jobs = int(os.environ.get("JOBS") or os.cpu_count())

    # BASELINE
    def base(test):
        folder = WORK / "base" / test
        copy_tree(folder)
        return run_test(folder, test)

    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        tests = sorted({row["test"] for row in rows})
        baseline = dict(zip(tests, pool.map(base, tests)))

    states = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        pending = {pool.submit(mutant, row, resolved): row["id"] for row in rows
                   if baseline[row["test"]] == "pass"}
        for future in concurrent.futures.as_completed(pending):
            states[pending[future]] = future.result()

    counts = {}
    for row in rows:
        state = states.get(row["id"], f"no baseline ({row['test']} {baseline[row['test']]})")
        counts[state.split(" (")[0]] = counts.get(state.split(" (")[0], 0) + 1
        print(f"{row['id']}\t{state}\t{row['test']}\t{row['file']}:{row['line']}\t{row['operator']}")
    print(", ".join(f"{value} {key}" for key, value in sorted(counts.items())))
    settled = counts.get("killed", 0) + counts.get("equivalent", 0) + counts.get("waived", 0)
    print(f"{settled} killed, proved equivalent or waived, {len(rows) - settled} open")
    return 0 if settled == len(rows) else 1


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    draw_command = commands.add_parser("draw")
    draw_command.add_argument("--count", type=int, required=True)
    draw_command.add_argument("units", nargs="+", help="unit folder under rtl/, optionally unit:test")
    run_command = commands.add_parser("run")
    run_command.add_argument("ids", nargs="*")
    options = parser.parse_args()
    if options.command == "draw":
        draw(options)
        return 0
    return run(options)


if __name__ == "__main__":
    sys.exit(main())
