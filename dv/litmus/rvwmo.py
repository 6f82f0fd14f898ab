#!/usr/bin/env python3
import argparse
import itertools
import pathlib
import sys

CASES = pathlib.Path("dv/tests/cases/litmus")
TABLE = pathlib.Path("dv/litmus/allowed.tbl")

LOAD_OPS = {"ld", "lr"}
STORE_OPS = {"st", "sc"}
AMO_OPS = {"amoswap", "amoadd"}
ATOMIC_OPS = {"lr", "sc"} | AMO_OPS
OP_CODES = {"ld": 0, "st": 1, "fence": 2, "amoswap": 3, "amoadd": 4, "lr": 5, "sc": 6}
SC_FAIL = 1


class Event:
    def __init__(self, hart, index, op, loc=None, reg=None, value=None):
        self.hart = hart
        self.index = index
        self.op = op
        self.loc = loc
        self.reg = reg
        self.value = value

    def reads(self):
        return self.op in LOAD_OPS or self.op in AMO_OPS

    def writes(self):
        return self.op in STORE_OPS or self.op in AMO_OPS


class Shape:
    def __init__(self, name):
        self.name = name
        self.locations = []
        self.threads = []
        self.registers = []


# PARSER
def parse(path):
    shape = None
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        words = raw.split("#", 1)[0].split()
        if not words:
            continue
        where = f"{path}:{number}"
        key = words[0]
        if key == "shape":
            shape = Shape(words[1])
            continue
        if shape is None:
            sys.exit(f"error: {where}: the file must start with a shape line")
        if key == "loc":
            shape.locations += words[1:]
        elif key == "thread":
            shape.threads.append([])
        elif key in OP_CODES:
            if not shape.threads:
                sys.exit(f"error: {where}: operation before the first thread line")
            thread = shape.threads[-1]
            hart, index = len(shape.threads) - 1, len(thread)
            try:
                if key == "fence":
                    event = Event(hart, index, key)
                elif key == "st":
                    event = Event(hart, index, key, loc=words[1], value=int(words[2]))
                elif key in ("ld", "lr"):
                    event = Event(hart, index, key, loc=words[2], reg=words[1])
                else:
                    event = Event(hart, index, key, loc=words[2], reg=words[1], value=int(words[3]))
            except (IndexError, ValueError):
                sys.exit(f"error: {where}: cannot read '{raw.strip()}'")
            if event.loc is not None and event.loc not in shape.locations:
                sys.exit(f"error: {where}: location {event.loc} is not declared")
            if event.reg is not None:
                if event.reg in shape.registers:
                    sys.exit(f"error: {where}: register {event.reg} is written twice")
                shape.registers.append(event.reg)
            thread.append(event)
        else:
            sys.exit(f"error: {where}: unknown word '{key}'")
    if shape is None or not shape.threads:
        sys.exit(f"error: {path}: no shape")
    return shape


# PRESERVED PROGRAM ORDER
# Static edges (a, b) with a before b in program order. Atomics carry aq and rl.
def preserved(thread):
    edges = set()
    for a, b in itertools.combinations(thread, 2):
        if a.op == "fence" or b.op == "fence":
            continue
        same = a.loc == b.loc
        fenced = any(f.op == "fence" for f in thread[a.index + 1:b.index])
        if b.writes() and same:
            edges.add((a.index, b.index))      # rule 1
        elif fenced:
            edges.add((a.index, b.index))      # rule 4, FENCE RW,RW
        elif a.op in ATOMIC_OPS or b.op in ATOMIC_OPS:
            edges.add((a.index, b.index))      # rules 5 to 8
    return edges


# Same-address loads with no store to that address between them (rule 2)
def load_pairs(thread):
    pairs = []
    for a, b in itertools.combinations(thread, 2):
        if a.reads() and b.reads() and a.loc == b.loc:
            between = thread[a.index + 1:b.index]
            if not any(e.op != "fence" and e.writes() and e.loc == a.loc for e in between):
                pairs.append((a.index, b.index))
    return pairs


# OPERATIONAL MACHINE
# One memory holds the global memory order, and an event joins it when it is performed. A
# hart may perform any event whose preserved-program-order predecessors are performed.
def outcomes(shape, sequential=False):
    harts = len(shape.threads)
    before = [{b: {a for a, c in preserved(t) if c == b} for b in range(len(t))} for t in shape.threads]
    if sequential:
        before = [{b: {e.index for e in t[:b] if e.op != "fence"} for b in range(len(t))} for t in shape.threads]
    pairs = [load_pairs(t) for t in shape.threads]
    found = set()
    seen = set()

    # A state is (done, memory, order, sources, registers, reservations). A store is named
    # (hart, index), and None names the initial value of a location, which is 0.
    def search(state):
        if state in seen:
            return
        seen.add(state)
        done = state[0]
        finished = True
        for thread in shape.threads:
            for event in thread:
                if event.op == "fence" or event.index in done[event.hart]:
                    continue
                finished = False
                if before[event.hart][event.index] <= done[event.hart]:
                    for following in perform(event, state):
                        search(following)
        if finished:
            registers, memory = dict(state[4]), dict(state[1])
            found.add(tuple(registers[r] for r in shape.registers) +
                      tuple(memory.get(l, (0, None))[0] for l in shape.locations))

    def perform(event, state):
        done, memory, order, sources, registers, reservations = state
        hart, thread = event.hart, shape.threads[event.hart]
        value, source = dict(memory).get(event.loc, (0, None))

        # Load value axiom: a load forwards from the youngest older store of its hart that is
        # not yet performed, else it reads memory.
        if event.op == "ld":
            older = [e for e in thread[:event.index] if e.op != "fence" and e.writes() and e.loc == event.loc]
            if older and older[-1].index not in done[hart]:
                value, source = older[-1].value, (hart, older[-1].index)
            # Rule 2: a younger load already performed must have read the same store.
            for a, b in pairs[hart]:
                if a == event.index and b in done[hart] and dict(sources)[(hart, b)] != source:
                    return

        done = tuple(d | {event.index} if h == hart else d for h, d in enumerate(done))
        registers = dict(registers)
        if event.reads():
            sources = sources + (((hart, event.index), source),)
            registers[event.reg] = value

        def replace(items, new):
            return tuple(new if h == hart else r for h, r in enumerate(items))

        def write(new_value):
            stored = dict(memory)
            stored[event.loc] = (new_value, (hart, event.index))
            return tuple(sorted(stored.items())), order + ((event.loc, (hart, event.index)),)

        if event.op == "lr":
            yield done, memory, order, sources, tuple(sorted(registers.items())), replace(reservations, (event.loc, source))
        elif event.op == "sc":
            registers[event.reg] = SC_FAIL
            yield done, memory, order, sources, tuple(sorted(registers.items())), replace(reservations, None)
            # Atomicity axiom: no store of another hart to the location between the paired
            # LR's source and the SC in memory order.
            held = reservations[hart]
            if held is not None and held[0] == event.loc:
                stores = [s for l, s in order if l == event.loc]
                later = stores[stores.index(held[1]) + 1:] if held[1] is not None else stores
                if all(s[0] == hart for s in later):
                    registers[event.reg] = 0
                    yield (done, *write(event.value), sources, tuple(sorted(registers.items())),
                           replace(reservations, None))
        elif event.writes():
            new_value = value + event.value if event.op == "amoadd" else event.value
            yield done, *write(new_value), sources, tuple(sorted(registers.items())), reservations
        else:
            yield done, memory, order, sources, tuple(sorted(registers.items())), reservations

    search((tuple(frozenset() for _ in range(harts)), (), (), (), (), tuple(None for _ in range(harts))))
    return found


# TABLE
def table_text(shapes):
    lines = ["# Generated by dv/litmus/rvwmo.py from dv/tests/cases/litmus. Do not edit.",
             "# shape <name> <threads> <locations> <registers>",
             "# op <thread> <code> <location> <register> <value>, codes " +
             " ".join(f"{k}={v}" for k, v in OP_CODES.items()),
             "# allow <registers in order> <final values in location order>"]
    for shape in shapes:
        lines.append(f"shape {shape.name} {len(shape.threads)} {len(shape.locations)} {len(shape.registers)}")
        lines.append("names " + " ".join(shape.registers + shape.locations))
        for thread in shape.threads:
            for event in thread:
                loc = shape.locations.index(event.loc) if event.loc else -1
                reg = shape.registers.index(event.reg) if event.reg else -1
                lines.append(f"op {event.hart} {OP_CODES[event.op]} {loc} {reg} {event.value or 0}")
        for outcome in sorted(outcomes(shape)):
            lines.append("allow " + " ".join(str(v) for v in outcome))
        lines.append("end")
    return "\n".join(lines) + "\n"


def load_shapes():
    paths = sorted(CASES.glob("*.lit"))
    if not paths:
        sys.exit(f"error: no shapes in {CASES}")
    return [parse(path) for path in paths]


# SELF-CHECK
# Textbook results of the memory model chapter's litmus tests, written out by hand.
KNOWN = [
    ("sb", {"r0": 0, "r1": 0}, True),
    ("sb_fence", {"r0": 0, "r1": 0}, False),
    ("mp", {"r0": 1, "r1": 0}, True),
    ("mp_fence", {"r0": 1, "r1": 0}, False),
    ("lb", {"r0": 1, "r1": 1}, True),
    ("lb_fence", {"r0": 1, "r1": 1}, False),
    ("corr", {"r0": 1, "r1": 0}, False),
    ("corr_fence", {"r0": 1, "r1": 0}, False),
    ("2p2w", {"x": 1, "y": 1}, True),
    ("2p2w_fence", {"x": 1, "y": 1}, False),
    ("iriw", {"r0": 1, "r1": 0, "r2": 1, "r3": 0}, True),
    ("iriw_fence", {"r0": 1, "r1": 0, "r2": 1, "r3": 0}, False),
    ("sb_amo", {"r0": 0, "r1": 0}, False),
    ("mp_amo", {"r0": 1, "r1": 0}, False),
    ("amoadd2", {"x": 1}, False),
    ("lrsc2", {"r0": 0, "r1": 0, "r2": 0, "r3": 0}, False),
    ("lrsc2", {"r1": 0, "r3": 0, "x": 2}, True),
]


def match(shape, outcome, wanted):
    names = shape.registers + shape.locations
    return all(outcome[names.index(k)] == v for k, v in wanted.items())


def check(shapes):
    by_name = {s.name: s for s in shapes}
    errors = []
    for name, wanted, allowed in KNOWN:
        if name not in by_name:
            errors.append(f"shape {name} is missing")
            continue
        got = any(match(by_name[name], o, wanted) for o in outcomes(by_name[name]))
        if got != allowed:
            errors.append(f"{name}: {wanted} {'forbidden' if allowed else 'allowed'}, expected the opposite")
    # Sequentially consistent outcomes are a subset
    for shape in shapes:
        allowed, sequential = outcomes(shape), outcomes(shape, sequential=True)
        if not sequential or not sequential <= allowed:
            errors.append(f"{shape.name}: a sequentially consistent outcome is not allowed")
    if TABLE.read_text() != table_text(shapes):
        errors.append(f"{TABLE} is out of date, run dv/litmus/rvwmo.py table")
    for error in errors:
        print(f"error: {error}")
    return not errors


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("command", choices=["table", "check", "show"])
    options = parser.parse_args()
    shapes = load_shapes()
    if options.command == "table":
        TABLE.write_text(table_text(shapes))
        print(f"{len(shapes)} shapes written to {TABLE}")
        return 0
    if options.command == "show":
        for shape in shapes:
            names = shape.registers + shape.locations
            print(f"{shape.name}: {' '.join(names)}")
            for outcome in sorted(outcomes(shape)):
                print("  " + " ".join(f"{n}={v}" for n, v in zip(names, outcome)))
        return 0
    if not check(shapes):
        return 1
    print("PASS litmus_model")
    return 0


if __name__ == "__main__":
    sys.exit(main())
