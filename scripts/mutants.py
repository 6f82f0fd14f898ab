#!/usr/bin/env python3
import argparse
import concurrent.futures
import hashlib
import os
import pathlib
import re
import shlex
import shutil
import subprocess
import sys
import time

import run_tests as runner
from run_tests import read_list

TABLE = pathlib.Path("dv/mutants/table.tsv")
RESOLVED = pathlib.Path("dv/mutants/resolved.tsv")
MAX_WAIVED = 2
KILL_SHARE = 0.9
PROOF_TIMEOUT = 1200
HEADER = ("# Deliberate test bugs. Each row is a one-line fault that make mutants applies to a copy of the\n"
          "# tree under $(BUILD)/mutants/. No row is ever applied to the product files.\n"
          "id\tfile\tline\told\tnew\ttest\tkind\toperator\n")
SEED = b"leeward-lsu mutants"

# Handshake and ordering words, matched against the parts of a snake_case name.
HANDSHAKE_WORDS = {"valid", "vld", "ready", "rdy", "gnt", "grant", "req", "ack", "fire", "take", "accept",
                   "older", "younger", "oldest", "age", "order", "ordv", "ptr", "head", "tail", "prio", "arb",
                   "pick", "turn", "rr", "before", "after"}
AGE_WORDS = {"age", "older", "younger", "oldest", "order", "ptr", "head", "tail", "rob", "first", "last", "before",
             "after"}
RELATION = re.compile(r"(?<![<>=!])(<=|>=|<|>)(?![<>])")
CONTROL_NAMES = re.compile(r"valid|vld|ready|rdy|state|sel|gnt|grant|req|busy|done|pend|hit|ack|stall|"
                           r"kill|flush|full|empty|alloc|free|lock|pin|fire|drain|start|last|first|need|"
                           r"sent|drop|match|wait|err|_en\b|^en\b", re.I)
ASSIGN = re.compile(r"^\s*(assign\s+|wire\s+(\[[^\]]*\]\s*)?|\w+\s*:\s*)?"
                    r"(?P<target>[A-Za-z_]\w*(\s*\[[^\]]*\])*|\{[^}]*\})\s*(<=|=)(?!=)")
CONDITION = re.compile(r"^\s*(end\s+)?(else\s+)?(if|case[xz]?)\s*\(")
SKIP = re.compile(r"^\s*(//|input|output|inout|wire(?![^=;]*=[^=])|reg|integer|localparam|parameter|`|\.|"
                  r"for\s*\(|generate|genvar|module|endmodule|function|task)|\$(?!signed|unsigned)")
PORT = re.compile(r"^\s*(?P<direction>input|output)\s+(wire\s+|reg\s+)?(?P<range>\[[^\]]*\])?\s*(?P<name>\w+)")
CONNECTION = re.compile(r"^\s*\.(?P<port>\w+)\s*\((?P<signal>[A-Za-z_]\w*(\[[^\]]*\])?)\s*\)\s*,?\s*$")
INSTANCE = re.compile(r"^\s*(\)\s*)?(?P<name>u_\w+)\s*\(\s*$")
MODULE_USE = re.compile(r"^\s*(?P<module>lw_\w+)\s*(#\s*\(|u_\w+\s*\()")
ERROR_LINE = re.compile(r"%(error|fatal)|\b(error|fatal):|assertion failed", re.I)
# Port connections of these files are mutated instead of their expressions.
STRUCTURAL = {"rtl/lw_top.v", "rtl/lsq/lw_lsq.v"}
EXEMPT = {"rtl/common/lw_rst_sync.v", "rtl/common/lw_sram_1p.v"}
KINDS = ("control", "datapath", "handshake")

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
    ("plus_to_minus", r"(?<![+])\+(?![+:])", "-"),
    ("xor_to_or", r"\^(?!~)", "|"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("drop_not", r"(?<![!=<>])!(?!=)|~(?![&|^])", ""),
]


def expression_span(text):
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


def words(text):
    return {word.lower() for name in re.findall(r"[A-Za-z_]\w*", text) for word in re.split(r"[_\d]+", name)}


def last_words(target):
    # The last word of each name, past stage and register suffixes (ready_s2, ptr_q).
    found = set()
    for name in re.findall(r"[A-Za-z_]\w*", re.sub(r"\[[^\]]*\]", "", target)):
        parts = [part for part in name.lower().split("_") if part]
        while len(parts) > 1 and re.fullmatch(r"q|d|n|nxt|next|now|s\d|t\d|\d+", parts[-1]):
            parts.pop()
        found.add(parts[-1] if parts else "")
    return found


def classify(text):
    # Reset branches are left out, because every test fails on them at once.
    if SKIP.match(text) or not text.strip() or "rst_n" in text:
        return None
    span = expression_span(text)
    if CONDITION.match(text):
        return "handshake" if span and words(text[span[0]:span[1]]) & HANDSHAKE_WORDS else "control"
    assign = ASSIGN.match(text)
    if not assign:
        return None
    expression = text[span[0]:span[1]]
    target = last_words(assign.group("target"))
    if target & HANDSHAKE_WORDS or (RELATION.search(expression) and words(expression) & AGE_WORDS):
        return "handshake"
    return "control" if any(CONTROL_NAMES.search(word) for word in target) else "datapath"


# PORT CONNECTIONS
def ports(module):
    found = {}
    for path in pathlib.Path("rtl").rglob(f"{module}.v"):
        for text in path.read_text().splitlines():
            port = PORT.match(text)
            if port:
                found[port.group("name")] = (port.group("direction"), re.sub(r"\s", "", port.group("range") or ""))
    return found


def connections(lines):
    # Input ports of every instance, as (line number, port, signal, instance, range).
    found, module, instance, declared = [], None, None, {}
    for number, text in enumerate(lines, 1):
        use = MODULE_USE.match(text)
        if use:
            module, declared = use.group("module"), ports(use.group("module"))
        start = INSTANCE.match(text)
        if start and module:
            instance = start.group("name")
            continue
        if text.strip() == ");":
            instance = None
        connection = CONNECTION.match(text)
        if instance and connection and connection.group("port") not in ("clk", "rst_n"):
            direction, width = declared.get(connection.group("port"), ("", ""))
            if direction == "input":
                found.append((number, connection.group("port"), connection.group("signal"), instance, width))
    return found


def classify_connection(port):
    if last_words(port) & HANDSHAKE_WORDS:
        return "handshake"
    return "control" if any(CONTROL_NAMES.search(word) for word in last_words(port)) else "datapath"


def connection_mutations(text, number, lines, key):
    # Drop ties the input to zero. Swap takes the signal of another input of the same
    # instance and declared width, picked by a hash of the seed and the row.
    table = connections(lines)
    this = next(entry for entry in table if entry[0] == number)
    partners = sorted({entry[2] for entry in table if entry[3] == this[3] and entry[4] == this[4]
                       and entry[2] != this[2]})
    position = text.index("(") + 1
    end = text.rindex(")")
    found = [("drop_connection", text[:position] + "1'b0" + text[end:])]
    if partners:
        choice = int.from_bytes(hashlib.sha256(SEED + key.encode()).digest()[:4], "little") % len(partners)
        found.append(("swap_connection", text[:position] + partners[choice] + text[end:]))
    return found


def mutations(text, kind):
    span = expression_span(text)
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
    # A stuck value needs the whole statement on the line.
    if kind in ("control", "handshake") and ASSIGN.match(text) and ";" in text[end:] and \
            expression.strip() not in ("1'b0", "1'b1"):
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


def rtl_files(unit):
    folder = pathlib.Path("rtl", unit)
    paths = sorted(folder.glob("*.v")) if folder.is_dir() else [pathlib.Path("rtl", unit + ".v")]
    return [path for path in paths if str(path) not in EXEMPT]


def pools(path, taken):
    # A kind with no expression line in the file falls back to port connections of its instances.
    lines = path.read_text().splitlines()
    found = {kind: [] for kind in KINDS}
    wired = {kind: [] for kind in KINDS}
    for number, text in enumerate(lines, 1):
        kind = classify(text)
        if kind and mutations(text, kind):
            found[kind].append(number)
    for number, port, *_ in connections(lines):
        wired[classify_connection(port)].append(number)
    if str(path) in STRUCTURAL:
        found = wired
    found = {kind: numbers or wired[kind] for kind, numbers in found.items()}
    return {kind: [number for number in numbers if (str(path), str(number)) not in taken]
            for kind, numbers in found.items()}


def line_mutations(path, number, kind, key):
    lines = path.read_text().splitlines()
    text = lines[number - 1]
    if CONNECTION.match(text):
        return connection_mutations(text, number, lines, key)
    return mutations(text, kind)


def write_table(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with open(TABLE, "w") as out:
        out.write(HEADER)
        for row in rows:
            out.write("\t".join(row[key] for key in ["id", "file", "line", "old", "new", "test", "kind",
                                                     "operator"]) + "\n")


def add(rows, path, number, kind, next_id, test):
    key = f"m{next_id:03d}"
    choices = line_mutations(path, number, kind, key)
    operator, new = choices[next_id % len(choices)]
    text = path.read_text().splitlines()[number - 1]
    rows.append({"id": key, "file": str(path), "line": str(number), "old": text.strip(), "new": new.strip(),
                 "test": test, "kind": kind, "operator": operator})


def changed_lines(path, revision):
    # Line numbers of the file's current text that differ from the given revision.
    diff = subprocess.run(["git", "diff", "-U0", revision, "--", str(path)], capture_output=True, text=True,
                          check=True).stdout
    numbers = set()
    for start, length in re.findall(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        numbers.update(range(int(start), int(start) + int(length or 1)))
    return numbers


def shuffled(source, items, count):
    picked = subprocess.run(["shuf", f"--random-source={source}", "-n", str(count)], input="\n".join(items) + "\n",
                            capture_output=True, text=True, check=True).stdout
    return [line for line in picked.split("\n") if line]


def relocate(rows):
    # Each row is set to the line that holds its text now. Returns the rows that moved, with
    # their old line, and the rows whose line is gone.
    moved, gone, texts = [], [], {}
    for row in rows:
        if row["file"] not in texts:
            path = pathlib.Path(row["file"])
            texts[row["file"]] = path.read_text().splitlines() if path.is_file() else []
        index = locate(row, texts[row["file"]])
        if index is None:
            gone.append(row)
        elif index + 1 != int(row["line"]):
            moved.append((row, row["line"]))
            row["line"] = str(index + 1)
    return moved, gone


def draw(options):
    # Rows that moved take their new line, and a row whose line is gone leaves the table.
    # Then every file of the named units is brought to at least one row of each kind. Lines
    # are drawn with shuf from the fixed random source, so the same table and tree give the
    # same draw.
    WORK.mkdir(parents=True, exist_ok=True)
    rows = read_table()
    next_id = max([int(row["id"][1:]) for row in rows] + [0]) + 1
    moved, gone = relocate(rows)
    resolved = read_resolved()
    for row, old in moved:
        print(f"{row['id']} moved from line {old} to {row['line']} of {row['file']}")
    for row in gone:
        rows.remove(row)
        print(f"{row['id']} left the table, its line {row['line']} of {row['file']} is gone"
              + (f", and its entry in {RESOLVED} no longer applies" if row["id"] in resolved else ""))
    taken = {(row["file"], row["line"]) for row in rows}
    source = WORK / "random.bin"
    random_source(source)
    added = 0

    # REDRAWN ROWS
    # A row whose line is gone is replaced by one of the same kind in the same file, with
    # the same test. With --changed it is drawn from the changed lines when they hold one
    # of its kind.
    for old in gone:
        path = pathlib.Path(old["file"])
        pool = pools(path, taken)[old["kind"]] if path.is_file() and str(path) not in EXEMPT else []
        if options.changed and pool:
            changed = changed_lines(path, options.changed)
            pool = [number for number in pool if number in changed] or pool
        if not pool:
            print(f"warning: {path} has no {old['kind']} lines to redraw {old['id']} on")
            continue
        number = shuffled(source, map(str, pool), 1)[0]
        add(rows, path, int(number), old["kind"], next_id, old["test"])
        print(f"{rows[-1]['id']} redrawn for {old['id']} at line {number} of {path}")
        taken.add((str(path), number))
        next_id += 1
        added += 1

    for unit in options.units:
        name, _, test = unit.partition(":")
        for path in rtl_files(name):
            picks = []
            pool = pools(path, taken)
            changed = changed_lines(path, options.changed) if options.changed else None
            if changed is not None:
                if not changed:
                    continue
                pool = {kind: [number for number in numbers if number in changed] for kind, numbers in pool.items()}
            for kind in KINDS:
                if any(row["file"] == str(path) and row["kind"] == kind
                       and (changed is None or int(row["line"]) in changed) for row in rows):
                    continue
                if not pool[kind]:
                    print(f"warning: {path} has no {kind} lines for a row")
                    continue
                picks += [(number, kind) for number in shuffled(source, map(str, pool[kind]), 1)]

            # A file short of a kind still gets three rows, drawn from its other lines.
            total = sum(1 for row in rows if row["file"] == str(path)) + len(picks)
            if total < 3 and changed is None:
                taken |= {(str(path), number) for number, _ in picks}
                pool = pools(path, taken)
                lines = [f"{number}\t{kind}" for kind in KINDS for number in pool[kind]]
                picks += [tuple(line.split("\t")) for line in shuffled(source, lines, 3 - total)]

            for number, kind in picks:
                add(rows, path, int(number), kind, next_id, test or f"tb_{name}")
                taken.add((str(path), number))
                next_id += 1
                added += 1
    write_table(rows)
    print(f"{len(moved)} rows moved, {len(gone)} left, {added} added, {len(rows)} in {TABLE}")
    return 0


def count(options):
    # Rows are judged at the line that holds their text now, and a row whose line is gone
    # counts for no kind.
    rows = read_table()
    moved, gone = relocate(rows)
    for row, old in moved:
        print(f"{row['id']}\tmoved from line {old} to {row['line']} of {row['file']}")
    for row in gone:
        print(f"{row['id']}\tline {row['line']} of {row['file']} is gone")
    rows = [row for row in rows if row not in gone]
    short = 0
    files = sorted(str(path) for path in pathlib.Path("rtl").rglob("*.v") if str(path) not in EXEMPT)
    print("file\t" + "\t".join(KINDS))
    for file in files:
        have = [sum(1 for row in rows if row["file"] == file and row["kind"] == kind) for kind in KINDS]
        pool = pools(pathlib.Path(file), set())
        # A kind the file has no line of cannot be drawn, and is reported as none.
        missing = [kind for kind, value in zip(KINDS, have) if value < 1 and pool[kind]]
        absent = [kind for kind, value in zip(KINDS, have) if value < 1 and not pool[kind]]
        note = "".join(f"\tshort of {kind}" for kind in missing) + "".join(f"\tno {kind} line" for kind in absent)
        if sum(have) < 3:
            note += "\tfewer than three rows"
        short += bool(missing) or sum(have) < 3
        print(file + "\t" + "\t".join(map(str, have)) + note)
    print(f"{len(rows)} rows apply, {len(moved)} of them moved, {len(gone)} gone, {short} of {len(files)} files short")
    return 1 if short or gone else 0


def set_work(folder):
    global WORK, TIMES, SHARED
    WORK = pathlib.Path(folder)
    TIMES, SHARED = WORK / "times.tsv", WORK / "shared"


def copy_tree(folder):
    # The build folder that holds the work folder is left out under any name, so a copy
    # never holds itself.
    if folder.exists():
        shutil.rmtree(folder)
    work = WORK.resolve()
    shutil.copytree(".", folder, symlinks=True, ignore=lambda path, names: [
        name for name in names if name == ".git" or re.fullmatch(r"build(-.*)?", name)
        or pathlib.Path(path, name).resolve() in (work, work.parent)])


def locate(row, lines):
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # The line moved: take the one exact match, else the row's line is gone.
        matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return None
        index = matches[0]
    return index


def mutated_copy(row, folder):
    # A copy of the tree with the row applied, or False when the row's line is gone.
    copy_tree(folder)
    path = folder / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = locate(row, lines)
    if index is None:
        return False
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
                                       "nomatch": fields[4].split() if len(fields) > 4 else [],
                                       "prover": fields[5] if len(fields) > 5 and fields[5] else "equiv"}
    return resolved


def scope_sources(folder, scope):
    # The scope's unit files inside the tree, and the macro models with the modules they
    # define. Every prover reads the models as black boxes.
    units, top = scope.split(":")
    files = sorted(str(path.relative_to(folder)) for unit in units.split(",")
                   for path in (folder / "rtl" / unit).glob("*.v"))
    models = sorted(pathlib.Path("dv/models").resolve().glob("*.v"))
    macros = sorted({name for path in models
                     for name in re.findall(r"^\s*module\s+(\w+)", path.read_text(), re.M)})
    return top, files, [str(path) for path in models], macros


def yosys(proof, name, script):
    # Returns the exit status, or "timeout".
    (proof / f"{name}.ys").write_text(script)
    command = f"cd {shlex.quote(str(proof))} && yosys -q -l {name}.log -s {name}.ys"
    return runner.shell(command, proof / f"{name}.out", PROOF_TIMEOUT)


def read_sides(folder, proof, scope, steps):
    # Each side is read from its own tree, flattened under the scope's top and taken through
    # the prover's steps in a Yosys run of its own, both at once.
    top, files, models, _ = scope_sources(folder, scope)

    def side(name, root):
        paths = " ".join(str(root / file) for file in files)
        return yosys(proof, name, f"read_verilog -I{root / 'rtl/include'} {paths}\n"
                                  f"read_verilog -lib {' '.join(models)}\n"
                                  f"prep -top {top}\nflatten\n{steps}write_rtlil {name}.il\n")

    with concurrent.futures.ThreadPoolExecutor(max_workers=2) as pool:
        states = list(pool.map(side, ("gold", "gate"), (pathlib.Path.cwd(), folder.resolve())))
    if "timeout" in states:
        return "not proved equivalent (time-out reading the design)"
    if any(states):
        return "not proved equivalent (read failed)"
    return None


def both_sides(top):
    return (f"read_rtlil gold.il\ndesign -stash gold\nread_rtlil gate.il\ndesign -stash gate\n"
            f"design -copy-from gold -as gold {top}\ndesign -copy-from gate -as gate {top}\n")


def prove_equivalent(folder, scope, nomatch):
    # Yosys's equivalence commands pair the nets of equal name on both sides and prove each
    # pair with SAT over five cycles.
    proof = (folder / "equiv").resolve()
    proof.mkdir(exist_ok=True)
    top = scope.split(":")[1]

    # READ BOTH SIDES
    # Nets left unmatched are renamed to hidden names, so the logic that reads them is proved
    # together with their drivers instead of taking them as free inputs. Ports keep their
    # names, so every output of the unit is always compared.
    # The asynchronous reset becomes a synchronous free input, so a changed reset value is
    # judged too.
    failed = read_sides(folder, proof, scope, "async2sync\nopt_clean\n"
                        + "".join(f"rename -hide w:{name} x:* %d\n" for name in nomatch))
    if failed:
        return failed

    # PROOF
    # equiv_struct merges cells of the same type whose inputs are paired and pairs their
    # outputs, so the unchanged logic is shared by both sides and its pairs hold at once.
    # equiv_simple proves most of the other pairs from their input cones. equiv_induct takes
    # the rest, each pair on the assumption that all pairs held in the cycles before.
    state = yosys(proof, "equiv", both_sides(top) + "equiv_make gold gate equiv\nhierarchy -top equiv\nequiv_struct\n"
                                                    "equiv_simple -seq 5\nequiv_induct -seq 5\nequiv_status -assert\n")
    if state == "timeout":
        return "not proved equivalent (time-out)"
    return "equivalent" if state == 0 and proved(proof / "equiv.log") else "not proved equivalent"


def prove_sequential(folder, scope, nomatch):
    # Only the scope's ports are compared, so the row's unmatched nets play no part.
    proof = (folder / "sec").resolve()
    proof.mkdir(exist_ok=True)
    top, _, _, macros = scope_sources(folder, scope)

    # READ BOTH SIDES
    # Each macro is cut out. Its outputs become inputs that the miter shares between the
    # sides, and its inputs become outputs that it compares, so equal macro inputs stand for
    # equal contents. The asynchronous reset becomes a synchronous input. Every register
    # starts at zero, and x constants and undriven nets are tied to zero on both sides alike
    # before the logic is mapped to gates.
    failed = read_sides(folder, proof, scope,
                        "".join(f"expose -evert t:{macro}\n" for macro in macros)
                        + "async2sync\nmemory_map\nsetundef -zero -undriven -init\n"
                          "opt -full\nwreduce\npeepopt\nopt_clean\nalumacc\nopt\ntechmap\nopt -fast\ndffunmap\n")
    if failed:
        return failed

    # MITER
    # The miter's one output is high in a cycle in which any output pair differs. Registers
    # that both sides hold alike are merged by opt, which leaves the changed logic to ABC.
    state = yosys(proof, "miter", both_sides(top) + "miter -equiv -flatten gold gate miter\nhierarchy -top miter\n"
                                                    "techmap\nopt -fast\ndffunmap\nsetundef -zero -init\naigmap\n"
                                                    "write_aiger miter.aig\n")
    if state == "timeout":
        return "not proved equivalent (time-out building the miter)"
    header = (proof / "miter.aig").read_bytes().split(b"\n", 1)[0].split() if state == 0 else []
    if len(header) != 6 or header[0] != b"aig" or header[4] != b"1":
        return "not proved equivalent (no miter)"

    # PROOF
    # dprove proves that the output is never high from the zero state, with the reset free
    # in every cycle, so a changed reset value is judged. Only its line for a full proof is
    # a pass. A counterexample, a bounded result or an undecided run is not. Its forward
    # retiming is turned off (-r), because retimed registers no longer pair with their
    # partners in the latch correspondence, which then leaves the store buffer's miter to
    # fraiging for about 20 minutes instead of merging it whole in 30 seconds.
    command = (f"cd {shlex.quote(str(proof))} && "
               f"yosys-abc -c 'read miter.aig; print_stats; dprove -v -r'")
    state = runner.shell(command, proof / "abc.log", PROOF_TIMEOUT)
    if state == "timeout":
        return "not proved equivalent (time-out)"
    lines = (proof / "abc.log").read_text(errors="replace").splitlines()
    verdicts = [line for line in lines if line.startswith("Networks are ")]
    if state == 0 and len(verdicts) == 1 and verdicts[0].startswith("Networks are equivalent."):
        return "equivalent"
    if any(line.lower().startswith("networks are not equivalent") for line in verdicts):
        return "not equivalent"
    return "not proved equivalent"


PROVERS = {"equiv": prove_equivalent, "abc": prove_sequential}


def proved(log):
    # The last status must name at least one pair and leave none unproven.
    status = re.findall(r"Of those cells (\d+) are proven and (\d+) are unproven", log.read_text(errors="replace"))
    return bool(status) and int(status[-1][0]) > 0 and status[-1][1] == "0"


def judge(row, state, log, resolved, top_level):
    # Returns the state and, for a kill, what killed it: a top-level test, a unit bench or a
    # bound checker's assertion. A survivor listed as equivalent is proved on a copy that
    # holds only its own row.
    state = {"fail": "killed", "pass": "survived", "build": "no build", "timeout": "timed out"}.get(state, state)
    entry = resolved.get(row["id"])
    if state == "killed":
        if killer(log) == "checker":
            return state, "checker"
        return state, "top-level" if row["test"].partition("@")[0] in top_level else "unit bench"
    if state == "survived" and entry and entry["how"] == "equivalent":
        return prove_row(row, entry["scope"], entry["prover"], entry["nomatch"]), ""
    if state == "survived" and entry and entry["how"] in ("waived", "weakness"):
        return entry["how"], ""
    return state, ""


def prove_row(row, scope, prover, nomatch):
    folder = WORK / row["id"] / "proof"
    if not mutated_copy(row, folder):
        return "gone"
    if prover not in PROVERS:
        return f"not proved equivalent (no prover {prover})"
    return PROVERS[prover](folder, scope, nomatch)


def prove(options):
    # One row's proof outside the run, at its resolved scope and prover or at others given.
    row = next((row for row in read_table() if row["id"] == options.id), None)
    if not row:
        sys.exit(f"error: no row {options.id} in {TABLE}")
    entry = read_resolved().get(row["id"], {})
    scope = options.scope or entry.get("scope")
    prover = options.prover or entry.get("prover") or "abc"
    if not scope or ":" not in scope:
        sys.exit(f"error: no scope for {row['id']}, give one as units:module")
    nomatch = entry.get("nomatch", []) if scope == entry.get("scope") else []
    start = time.monotonic()
    verdict = prove_row(row, scope, prover, nomatch)
    print(f"{row['id']}\t{verdict}\t{prover}\t{scope}\t{time.monotonic() - start:.0f} s")
    return 0 if verdict == "equivalent" else 1


def killer(log):
    # A kill whose first error is an assertion of a bound checker is counted as a checker kill.
    # The simulator may print a file's name without its folder. The four-state simulator
    # writes its error lines in capitals, so the match ignores case.
    checkers = [path.name for path in pathlib.Path("dv/checkers").glob("*.sv")]
    for line in pathlib.Path(log).read_text(errors="replace").splitlines():
        if ERROR_LINE.search(line):
            return "checker" if any(name in line for name in checkers) else "test"
    return "test"


def try_row(row, tests, folder, templates, runtime, jobs):
    # The row in a copy of its own with one build per testbench, then each test in turn up to
    # the first that does not pass. Returns that test's state and log, and the test.
    folder = folder.resolve()
    if not mutated_copy(row, folder):
        return "gone", None, ""
    commands = {mode: in_copy(found, folder) for mode, found in templates.items()}
    tops, litmus = test_lists()
    built = {}
    for test in tests:
        top, files, place, args, name = bench_of(test, tops, litmus) or (None,) * 5
        if not top:
            return "no such test", None, test
        mode = test.partition("@")[2]
        root = folder / "build" / (mode or "two-state") / place
        if (top, mode) not in built:
            built[(top, mode)] = (runner.build if mode else runtime.build)(top, files, root, jobs,
                                                                           commands=commands[mode])
        state, log = built[(top, mode)]
        if state == "ok":
            state, log = runner.run(name, top, files, root / "obj", root / test.replace("@", "_"), args, commands[mode])
        print(f"{row['id']}\t{test}\t{state}", flush=True)
        if state != "pass":
            return state, log, test
    return "pass", None, ""


def hunt(options):
    # A time-out or a build error ends a row's hunt unkilled.
    templates = simulators(options.tests, "hunt")
    tops, litmus = test_lists()
    rows = [row for row in read_table() if row["id"] in options.ids]
    unknown = [test for test in options.tests if not bench_of(test, tops, litmus)]
    unknown += sorted(set(options.ids) - {row["id"] for row in rows})
    if unknown:
        sys.exit(f"error: no such test or row: {' '.join(unknown)}")

    # Rows already proved equivalent, waived or listed as weaknesses are not hunted.
    resolved = read_resolved()
    for row in rows:
        if row["id"] in resolved:
            print(f"{row['id']}\t{resolved[row['id']]['how']} in {RESOLVED}, not hunted")
    rows = [row for row in rows if row["id"] not in resolved]
    if not rows:
        print("no row left to kill")
        return 0

    runtime = runner.Runtime((WORK / "hunt" / "runtime").resolve())
    jobs, killed = int(os.environ.get("JOBS") or os.cpu_count()), 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        pending = {pool.submit(try_row, row, options.tests, WORK / "hunt" / row["id"], templates, runtime, jobs): row
                   for row in rows}
        for future in concurrent.futures.as_completed(pending):
            row = pending[future]
            state, log, test = future.result()
            state, how = judge(dict(row, test=test), state, log, {}, set(tops) | set(litmus))
            killed += state == "killed"
            print(f"{row['id']}\t{state}{how and ' (' + how + ')'}\t{test}\t{row['file']}:{row['line']}", flush=True)
    print(f"{killed} of {len(rows)} rows killed")
    return 0 if killed == len(rows) else 1


# SHARED BUILDS
# Every row that can sit behind a select goes into one copy, where the module reads the
# select from +mutant=N and 0 leaves the product unchanged. The rest build alone.
SELECT = "mutant_select"
SELECT_DECLARATION = (f" integer {SELECT} = 0; initial if (!$value$plusargs(\"mutant=%d\", {SELECT})) "
                      f"{SELECT} = 0;")
# Operators whose low bits change when a wider or unsigned context reaches them. A
# continuous assignment with one of these builds alone, because the shared select would
# widen both arms to the wider of the two.
CONTEXT_SENSITIVE = re.compile(r"\$signed|'s|>>|<<<|/|%|\*\*")


def split_comment(text):
    position = text.find("//")
    return (text, "") if position < 0 else (text[:position].rstrip(), " " + text[position:])


def statement(lines, index):
    # The statement that starts at the line, joined onto one line, and the index of its last line.
    parts = []
    for last in range(index, min(index + 8, len(lines))):
        code, _ = split_comment(lines[last])
        parts.append(code.strip())
        if ";" in code:
            return " ".join(parts), last
        if last > index and re.search(r"\b(begin|end|if|else|case|assign|wire)\b", code):
            return None, index
    return None, index


def select_of(row):
    return f"({SELECT} == {int(row['id'][1:])})"


def shared_form(rows, lines, index):
    # Returns the text for the line and the last line it takes the place of, or the reason
    # the rows cannot share a build.
    old = lines[index]
    indent = old[:len(old) - len(old.lstrip())]
    news = [(row, row["new"]) for row in rows]
    connection = CONNECTION.match(old)
    if connection:
        inner = old.index("(") + 1, old.rindex(")")
        arms = []
        for row, new in news:
            new = indent + new
            if "(" not in new or new[:new.index("(") + 1] != old[:inner[0]] or \
                    new[new.rindex(")"):] != old[inner[1]:]:
                return None, "change outside the connected signal"
            arms.append(f"{select_of(row)} ? ({new[new.index('(') + 1:new.rindex(')')]}) : ")
        return old[:inner[0]] + "".join(arms) + f"({old[inner[0]:inner[1]]})" + old[inner[1]:], index
    if CONDITION.match(old):
        if old.lstrip().startswith("case"):
            return None, "case select"
        start, end = expression_span(old)
        arms = []
        for row, new in news:
            span = expression_span(indent + new)
            new = indent + new
            if not span or new[:span[0]] != old[:start] or new[span[1]:] != old[end:]:
                return None, "change outside the condition"
            # Each arm is reduced to one bit, so it is judged at its own width as before.
            arms.append(f"{select_of(row)} ? |({new[span[0]:span[1]]}) : ")
        return old[:start] + "".join(arms) + f"|({old[start:end]})" + old[end:], index
    assign = ASSIGN.match(old)
    if not assign:
        return None, "not an expression line"
    whole, last = statement(lines, index)
    if whole is None or not whole.endswith(";"):
        return None, "statement not closed at its line end"
    _, comment = split_comment(lines[last])
    rest = whole[len(split_comment(old)[0].strip()):]
    continuous = bool(re.match(r"\s*(assign|wire)\b", old))
    prefix = old[:assign.start("target")]
    if continuous:
        head = old[:assign.end()]
        arms = []
        for row, new in news:
            new_whole = (split_comment(new)[0].strip() + rest).strip()
            new_assign = ASSIGN.match(indent + new_whole)
            if not new_assign or (indent + new_whole)[:new_assign.end()] != head or not new_whole.endswith(";"):
                return None, "change outside the right-hand side"
            arms.append((row, (indent + new_whole)[new_assign.end():-1].strip()))
        old_expression = (indent + whole)[assign.end():-1].strip()
        if any(CONTEXT_SENSITIVE.search(text) for text in [old_expression] + [text for _, text in arms]):
            return None, "signed or width-sensitive expression"
        text = head + " " + "".join(f"{select_of(row)} ? ({new}) : " for row, new in arms) + f"({old_expression});"
        return text + comment, last
    # A procedural assignment is written out whole for each select value, so each arm is
    # the exact statement.
    old_statement = whole[len(prefix.strip()):].strip() if prefix.strip() else whole
    if old_statement.count(";") != 1 or re.search(r"\b(begin|end)\b", whole):
        return None, "more than one statement"
    text = prefix
    for row, new in news:
        new_whole = (split_comment(new)[0].strip() + rest).strip()
        new_statement = new_whole[len(prefix.strip()):].strip() if prefix.strip() else new_whole
        if prefix.strip() and not new_whole.startswith(prefix.strip()):
            return None, "change in the label"
        if new_statement.count(";") != 1:
            return None, "more than one statement"
        text += f"if {select_of(row)} {new_statement} else "
    return text + old_statement + comment, last


def module_headers(lines):
    # Index of the line that ends each module's port list.
    found, inside, depth = [], False, 0
    for index, text in enumerate(lines):
        code, _ = split_comment(text)
        if not inside and re.match(r"\s*module\b", code):
            inside, depth = True, 0
        if inside:
            for character in code:
                depth += {"(": 1, ")": -1}.get(character, 0)
                if character == ";" and depth == 0:
                    found.append(index)
                    inside = False
                    break
    return found


def plan(rows, alone):
    # Returns the rows that share the build, and the reason of each row that builds alone.
    shared, reasons, by_file = [], {}, {}
    for row in rows:
        if row["id"] in alone:
            reasons[row["id"]] = "asked to build alone"
        else:
            by_file.setdefault(row["file"], []).append(row)
    edits = {}
    for file, file_rows in by_file.items():
        lines = pathlib.Path(file).read_text().splitlines()
        by_line = {}
        for row in file_rows:
            index = locate(row, lines)
            if index is None:
                reasons[row["id"]] = "line gone"
            else:
                by_line.setdefault(index, []).append(row)
        taken = set()
        for index, line_rows in sorted(by_line.items()):
            text, last = shared_form(line_rows, lines, index)
            span = set(range(index, last + 1)) if text is not None else set()
            if span & taken or any(other in span for other in by_line if other != index):
                text, last = None, "statement shared with another row"
            if text is None:
                for row in line_rows:
                    reasons[row["id"]] = last
                continue
            taken |= span
            edits.setdefault(file, []).append((index, last, text))
            shared.extend(line_rows)
    return shared, reasons, edits


def shared_tree(edits):
    # The lines a joined statement took are left blank, and the select is declared on the
    # line that closes the port list, so the copy keeps the product's line numbers.
    copy_tree(SHARED)
    for file, file_edits in edits.items():
        path = SHARED / file
        lines = path.read_text().splitlines()
        for index, last, text in file_edits:
            lines[index] = text
            for blank in range(index + 1, last + 1):
                lines[blank] = ""
        for index in module_headers(lines):
            lines[index] += SELECT_DECLARATION
        path.write_text("\n".join(lines) + "\n")


def test_lists():
    return read_list(pathlib.Path("dv/tests/list.txt")), read_list(pathlib.Path("dv/tests/litmus.txt"))


def bench_of(test, tops, litmus):
    # The testbench that runs a test, as (top, file list, build folder, arguments, name).
    name = test.partition("@")[0]
    if name in tops:
        return "tb_top", "dv/tb/files.f", "top", tops[name], name
    if name in litmus:
        return "tb_litmus", "dv/litmus/files.f", "litmus", litmus[name], name
    unit = name[3:]
    if name.startswith("tb_") and pathlib.Path("dv/unit", unit, f"{name}.sv").is_file():
        return name, f"dv/unit/{unit}/files.f", f"unit/{unit}", "", name
    return None


def make_templates(simulator):
    # The build and run commands make would give the simulator, read from make itself.
    rule = "templates:\n\t@printf '%s\\n' \"$$SIM_BUILD\" \"$$SIM_RUN\"\n"
    result = subprocess.run(["make", "-s", "--no-print-directory", "-f", "Makefile", "-f", "-", f"SIM={simulator}",
                             "COVERAGE=0", "templates"], input=rule, capture_output=True, text=True)
    lines = result.stdout.splitlines()
    if result.returncode or len(lines) != 2 or not all(lines):
        sys.exit(f"error: no simulator commands from make for {simulator}: {result.stderr.strip()}")
    return {"SIM_BUILD": lines[0], "SIM_RUN": lines[1]}


def simulators(tests, target):
    # The build and run commands of each simulator the tests name, as make gave them. A test
    # named test@four-state runs on the four-state simulator, where an unknown value stays
    # unknown instead of taking a random two-state value.
    if not os.environ.get("SIM_BUILD") or not os.environ.get("SIM_RUN"):
        sys.exit(f"error: SIM_BUILD and SIM_RUN are not set, run through make {target}, which sets them")
    found = {"": {key: os.environ[key] for key in ("SIM_BUILD", "SIM_RUN")}}
    for mode in {test.partition("@")[2] for test in tests} - {""}:
        if not os.environ.get("FOUR_STATE_SIM"):
            sys.exit(f"error: FOUR_STATE_SIM is not set for {mode}, run through make {target}, which sets it")
        found[mode] = make_templates(os.environ["FOUR_STATE_SIM"])
    return found


def in_copy(templates, folder):
    # The test binaries and file lists are read from the copy.
    folder = shlex.quote(str(folder.resolve()))
    return {key: f"cd {folder} && {value}" for key, value in templates.items()}


def run(options):
    table = read_table()
    unknown = sorted(set(options.ids or ()) - {row["id"] for row in table})
    if unknown:
        sys.exit(f"error: no such row in {TABLE}: {' '.join(unknown)}")
    rows = [row for row in table if not options.ids or row["id"] in options.ids]
    if not rows:
        sys.exit(f"error: no rows in {TABLE}")
    templates = simulators([row["test"] for row in rows], "mutants")
    commands = {mode: in_copy(found, SHARED) for mode, found in templates.items()}
    resolved = read_resolved()
    # A survivor listed as a weakness is waived all the same, so it counts against the limit.
    waived = [key for key, entry in resolved.items() if entry["how"] in ("waived", "weakness")]
    if len(waived) > MAX_WAIVED:
        sys.exit(f"error: {len(waived)} waived mutants, at most {MAX_WAIVED} allowed")
    jobs = int(os.environ.get("JOBS") or os.cpu_count())

    # SHARED COPY
    started = time.monotonic()
    tops, litmus = test_lists()
    top_level = set(tops) | set(litmus)
    alone = {row["id"] for row in rows} if options.alone else set()
    alone |= {row["id"] for row in rows if not bench_of(row["test"], tops, litmus)}
    shared, reasons, edits = plan(rows, alone)
    for key, reason in sorted(reasons.items()):
        print(f"{key} builds alone: {reason}")
    shared_tree(edits)

    # BUILDS
    # One build per testbench and simulator, without coverage.
    tests = sorted({row["test"] for row in rows})
    benches = {}
    for test in tests:
        top, files, place, _, _ = bench_of(test, tops, litmus) or (None,) * 5
        mode = test.partition("@")[2]
        if top:
            benches[(top, mode)] = (files, SHARED.resolve() / "build" / (mode or "two-state") / place)
    build_times = {}
    runtime = runner.Runtime(SHARED.resolve() / "build" / "runtime")

    def build(key):
        start = time.monotonic()
        files, folder = benches[key]
        state, _ = (runner.build if key[1] else runtime.build)(key[0], files, folder, jobs, commands=commands[key[1]])
        build_times[key] = time.monotonic() - start
        return state

    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        order = sorted((key for key in benches if not key[1]), key=lambda key: key[0] != "tb_top")
        built = dict(zip(order, pool.map(build, order)))
    # The four-state benches build one at a time afterwards.
    built.update({key: build(key) for key in benches if key[1]})
    for key, seconds in sorted(build_times.items(), key=lambda item: -item[1]):
        print(f"{key[0]}{key[1] and '@' + key[1]} shared build {built[key]} in {seconds:.0f} s")
    print(f"shared builds {sum(build_times.values()):.0f} s of build time, "
          f"{time.monotonic() - started:.0f} s since the start")

    def simulate(test, number, folder):
        bench = bench_of(test, tops, litmus)
        if not bench:
            return "no such test", None
        top, files, _, args, name = bench
        key = (top, test.partition("@")[2])
        if built[key] != "ok":
            return built[key], benches[key][1] / "build.log"
        return runner.run(name, top, files, benches[key][1] / "obj", SHARED.resolve() / "build" / folder,
                          f"{args} +mutant={number}", commands[key[1]])

    def each(jobs_given, tasks):
        # Two-state tasks run JOBS at a time, and four-state tasks one at a time afterwards.
        results = {}
        with concurrent.futures.ThreadPoolExecutor(max_workers=jobs_given) as pool:
            pending = {pool.submit(task): key for key, test, task in tasks if "@" not in test}
            for future in concurrent.futures.as_completed(pending):
                results[pending[future]] = future.result()
        results.update({key: task() for key, test, task in tasks if "@" in test})
        return results

    # BASELINE
    # Every named test runs with select 0, which is the unmutated design.
    phase = time.monotonic()
    baseline = each(jobs, [(test, test, lambda test=test: simulate(test, 0, f"base/{test}")[0]) for test in tests])
    print(f"baseline {len(tests)} tests in {time.monotonic() - phase:.0f} s")

    # MUTANTS
    # Rows that build alone go first, then the longest by the last run's times, then rows
    # without a time.
    times = {}
    if TIMES.is_file():
        times = {key: float(value) for key, value in (line.split("\t") for line in TIMES.read_text().splitlines())}
    order = sorted(rows, key=lambda row: (row["id"] not in reasons, row["id"] in times, -times.get(row["id"], 0.0),
                                           row["test"] not in top_level))

    def timed(row):
        # A row that crashes the runner is open. The built objects of a row built alone are
        # removed afterwards, because copies of the top-level build do not fit on a CI disk.
        start = time.monotonic()
        try:
            if row["id"] in reasons:
                state, log, _ = try_row(row, [row["test"]], WORK / row["id"], templates, runtime, 1)
            else:
                state, log = simulate(row["test"], int(row["id"][1:]), f"rows/{row['id']}")
            result = judge(row, state, log, resolved, top_level)
        except OSError as error:
            result = (f"error ({error})", "")
        for folder in sorted((WORK / row["id"]).rglob("obj"), reverse=True):
            shutil.rmtree(folder, ignore_errors=True)
        return result, time.monotonic() - start

    phase = time.monotonic()
    results = each(jobs, [(row["id"], "" if row["id"] in reasons else row["test"], lambda row=row: timed(row))
                          for row in order if baseline[row["test"]] == "pass"])
    states = {key: result for key, (result, _) in results.items()}
    times.update({key: seconds for key, (_, seconds) in results.items()})
    TIMES.write_text("".join(f"{key}\t{value:.0f}\n" for key, value in sorted(times.items())))
    print(f"rows {len(results)} in {time.monotonic() - phase:.0f} s, {len(reasons)} of them built alone, "
          f"{time.monotonic() - started:.0f} s in all\n")

    # REPORT
    counts, units = {}, {}
    columns = ["rows", "top-level", "unit bench", "checker", "equivalent", "waived", "weakness", "open"]
    for row in rows:
        state, how = states.get(row["id"], (f"no baseline ({row['test']} {baseline[row['test']]})", ""))
        counts[state.split(" (")[0]] = counts.get(state.split(" (")[0], 0) + 1
        print(f"{row['id']}\t{state}{how and ' (' + how + ')'}\t{row['test']}\t{row['file']}:{row['line']}\t"
              f"{row['operator']}")
        unit = pathlib.Path(row["file"]).parent.name if row["file"].count("/") > 1 else "top"
        tally = units.setdefault(unit, dict.fromkeys(columns, 0))
        tally["rows"] += 1
        tally[how or (state if state in ("equivalent", "waived", "weakness") else "open")] += 1
    print("\nunit\t" + "\t".join(columns))
    for unit, tally in sorted(units.items()):
        print(unit + "\t" + "\t".join(str(tally[column]) for column in columns))
    print("all\t" + "\t".join(str(sum(tally[column] for tally in units.values())) for column in columns))
    print(", ".join(f"{value} {key}" for key, value in sorted(counts.items())))
    # A survivor listed as a weakness of the testbench is not open, but counts against the
    # share of killed rows, which must reach KILL_SHARE of the rows not proved equivalent.
    # A list of equivalent rows alone leaves no row to kill and meets the share.
    killed, equivalent = counts.get("killed", 0), counts.get("equivalent", 0)
    listed = counts.get("waived", 0) + counts.get("weakness", 0)
    open_rows, left = len(rows) - killed - equivalent - listed, len(rows) - equivalent
    share = killed / left if left else 1.0
    print(f"{killed} killed, {equivalent} proved equivalent, {listed} waived or listed as weaknesses, "
          f"{open_rows} open, " + (f"{100 * share:.1f}% of the rows not proved equivalent killed" if left
                                   else "no row left to kill"))
    return 0 if open_rows == 0 and share >= KILL_SHARE else 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", default="build/mutants", help="folder for the copies and their builds")
    commands = parser.add_subparsers(dest="command", required=True)
    draw_command = commands.add_parser("draw", help="add rows until every file has one of each kind")
    draw_command.add_argument("--changed", metavar="REV", help="draw only on lines changed since the revision")
    draw_command.add_argument("units", nargs="*", help="unit folder or top file under rtl/, optionally unit:test. "
                                                        "Without one, rows are only moved and redrawn")
    draw_command.set_defaults(handler=draw)
    commands.add_parser("count", help="rows of each file by kind").set_defaults(handler=count)
    hunt_command = commands.add_parser("hunt", help="find the first of the tests that kills each row, "
                                                     "run as make hunt MUTANTS=IDS TESTS=TESTS")
    hunt_command.add_argument("ids", nargs="+")
    hunt_command.add_argument("--tests", nargs="+", required=True)
    hunt_command.set_defaults(handler=hunt)
    prove_command = commands.add_parser("prove", help="prove one row on a copy, outside the run")
    prove_command.add_argument("id")
    prove_command.add_argument("--scope", help="unit folders:module, else the row's resolved scope")
    prove_command.add_argument("--prover", choices=sorted(PROVERS), help="else the row's resolved prover")
    prove_command.set_defaults(handler=prove)
    run_command = commands.add_parser("run", help="run the rows, or the rows named, and judge them")
    run_command.add_argument("--alone", action="store_true", help="build each row in a copy of its own")
    run_command.add_argument("ids", nargs="*")
    run_command.set_defaults(handler=run)
    options = parser.parse_args()
    set_work(options.work)
    return options.handler(options)


if __name__ == "__main__":
    sys.exit(main())
