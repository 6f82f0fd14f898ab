#!/usr/bin/env python3
import argparse
import pathlib
import re
import struct
import subprocess
import sys

CASES = pathlib.Path("dv/tests/cases/spike")
MARCH = "rv64ima_zicsr_zifencei"
# Zicclsm makes Spike perform misaligned accesses instead of trapping on them.
ISA = "rv64ima_zicclsm"
CFLAGS = ["-march=" + MARCH, "-mabi=lp64", "-mcmodel=medany", "-O2", "-ffreestanding", "-fno-builtin",
          "-nostdlib", "-nostartfiles", "-static", "-Wl,--no-warn-rwx-segments"]
SPIKE_TIMEOUT = 300

# funct5 of an AMO to the function code of the dispatch port
AMO_FUNC = {0b00001: 0, 0b00000: 1, 0b00100: 2, 0b01100: 3, 0b01000: 4,
            0b10000: 5, 0b10100: 6, 0b11000: 7, 0b11100: 8}
LR, SC = 0b00010, 0b00011

COMMIT = re.compile(r"^core\s+(\d+): (\d) 0x([0-9a-f]+) \(0x([0-9a-f]+)\)(.*)$")
EXCEPTION = re.compile(r"^core\s+\d+: exception (\S+), epc 0x([0-9a-f]+)")
TVAL = re.compile(r"^core\s+\d+:\s+tval 0x[0-9a-f]+$")


class TraceError(Exception):
    pass


# ELF
def read_elf(path):
    data = path.read_bytes()
    if data[:4] != b"\x7fELF" or data[4] != 2 or data[5] != 1:
        raise TraceError(f"{path}: not a little-endian ELF64 file")
    (_, _, _, _, _, phoff, shoff, _, _, phentsize, phnum, shentsize, shnum, _) = \
        struct.unpack_from("<16sHHIQQQIHHHHHH", data, 0)

    image = {}
    for i in range(phnum):
        p_type, _, offset, vaddr, _, filesz, memsz, _ = struct.unpack_from("<IIQQQQQQ", data, phoff + i * phentsize)
        if p_type != 1:
            continue
        body = data[offset:offset + filesz] + bytes(memsz - filesz)
        for k, byte in enumerate(body):
            image[vaddr + k] = byte

    sections = [struct.unpack_from("<IIQQQQIIQQ", data, shoff + i * shentsize) for i in range(shnum)]
    code = [(s[3], s[3] + s[5]) for s in sections if s[2] & 4 and s[5]]
    symbols = {}
    for s in sections:
        if s[1] != 2:
            continue
        strtab = sections[s[6]]
        for k in range(s[5] // 24):
            name_off, _, _, _, value, _ = struct.unpack_from("<IBBHQQ", data, s[4] + k * 24)
            start = strtab[4] + name_off
            name = data[start:data.index(b"\0", start)].decode()
            if name:
                symbols[name] = value
    return image, code, symbols


# DECODE
def decode(insn):
    if insn & 3 != 3:
        return ("?", "compressed instruction")
    opcode = insn & 0x7f
    funct3 = (insn >> 12) & 7
    if opcode == 0x03:
        if funct3 == 7:
            return ("?", "reserved load")
        return ("L", funct3 & 3, 1 if funct3 < 4 else 0)
    if opcode == 0x23:
        if funct3 > 3:
            return ("?", "reserved store")
        return ("S", funct3)
    if opcode == 0x0f:
        return ("F",) if funct3 == 0 else None
    if opcode == 0x2f:
        funct5 = insn >> 27
        if funct3 not in (2, 3):
            return ("?", "AMO width")
        if funct5 == LR:
            return ("R", funct3)
        if funct5 == SC:
            return ("C", funct3)
        if funct5 in AMO_FUNC:
            return ("A", funct3, AMO_FUNC[funct5])
        return ("?", "AMO function")
    if opcode in (0x07, 0x27):
        return ("?", "floating-point memory access")
    return None


def fields(rest):
    words = rest.split()
    regs = {}
    mems = []
    k = 0
    while k < len(words):
        word = words[k]
        if word == "mem":
            address = int(words[k + 1], 16)
            value = None
            if k + 2 < len(words) and words[k + 2].startswith("0x"):
                value = int(words[k + 2], 16)
                k += 1
            mems.append((address, value))
            k += 2
        else:
            if k + 1 >= len(words) or not words[k + 1].startswith("0x"):
                raise TraceError(f"unexpected field {word!r}")
            regs[word] = int(words[k + 1], 16)
            k += 2
    return regs, mems


def sign_extend(value, size):
    bits = 8 << size
    value &= (1 << bits) - 1
    if value >> (bits - 1):
        value -= 1 << bits
    return value & ((1 << 64) - 1)


# COMMIT LOG TO OPERATIONS
# The log shows register writes but no source operands, so the register file is followed
# from reset (Spike starts it at zero) to give the data of an AMO and the operands of an
# SC that failed.
def parse_log(log, code, tohost):
    def in_code(pc):
        return any(lo <= pc < hi for lo, hi in code)

    xreg = [0] * 32
    ops = []
    for number, line in enumerate(log.splitlines(), 1):
        match = COMMIT.match(line)
        if not match:
            exception = EXCEPTION.match(line)
            if exception:
                if in_code(int(exception.group(2), 16)):
                    raise TraceError(f"log line {number}: {exception.group(1)} in the program")
                continue
            if TVAL.match(line) or not line.strip():
                continue
            raise TraceError(f"log line {number}: unparsed: {line}")
        if match.group(1) != "0":
            raise TraceError(f"log line {number}: a second hart")
        pc = int(match.group(3), 16)
        insn = int(match.group(4), 16)
        try:
            regs, mems = fields(match.group(5))
        except (TraceError, IndexError, ValueError) as error:
            raise TraceError(f"log line {number}: {error}")
        rs1 = xreg[(insn >> 15) & 31]
        rs2 = xreg[(insn >> 20) & 31]
        rd = f"x{(insn >> 7) & 31}"
        for reg, value in regs.items():
            if re.fullmatch(r"x([1-9]|[12][0-9]|3[01])", reg):
                xreg[int(reg[1:])] = value
        if not in_code(pc):
            continue
        kind = decode(insn)
        if kind is None:
            continue
        if kind[0] == "?":
            raise TraceError(f"log line {number}: pc {pc:x}: {kind[1]} is not replayed")
        where = f"log line {number}, pc {pc:x}"

        if kind[0] == "F":
            ops.append({"kind": "F", "where": where})
            continue
        size = kind[1]
        mask = (1 << (8 << size)) - 1
        if kind[0] == "C" and not mems:
            address = rs1
        elif not mems:
            raise TraceError(f"{where}: no memory access logged")
        else:
            address = mems[0][0]
        if kind[0] == "S" and tohost <= address < tohost + 8:
            return ops
        op = {"kind": kind[0], "size": size, "addr": address, "where": where}
        if kind[0] in "LRAC" and rd not in regs:
            raise TraceError(f"{where}: no value written to {rd}")
        if kind[0] == "L":
            op.update(signed=kind[2], value=regs[rd])
        elif kind[0] == "S":
            if len(mems) != 1 or mems[0][1] is None or mems[0][1] != rs2 & mask:
                raise TraceError(f"{where}: store data missing or not the source register")
            op["data"] = mems[0][1]
        elif kind[0] == "R":
            op["value"] = regs[rd]
        elif kind[0] == "A":
            writes = [m for m in mems if m[1] is not None]
            if len(writes) != 1 or writes[0][0] != address:
                raise TraceError(f"{where}: AMO write missing")
            op.update(func=kind[2], value=regs[rd], new=writes[0][1], data=rs2 & mask)
        else:
            op.update(value=regs[rd], data=rs2 & mask)
            if op["value"] == 0 and (len(mems) != 1 or mems[0][1] != rs2 & mask):
                raise TraceError(f"{where}: successful SC without its write")
        ops.append(op)
    raise TraceError("the program never wrote tohost")


# SEQUENTIAL CHECK
def check_ops(ops, image):
    memory = {}

    def read(address, size):
        return sum(memory.get(address + k, image.get(address + k, 0)) << (8 * k) for k in range(1 << size))

    def write(address, size, value):
        for k in range(1 << size):
            memory[address + k] = (value >> (8 * k)) & 0xff

    for op in ops:
        if op["kind"] == "F":
            continue
        address, size = op["addr"], op["size"]
        if (address & 63) + (1 << size) > 64:
            raise TraceError(f"{op['where']}: access at {address:x} crosses a 64-byte line")
        if op["kind"] in "RAC" and address & ((1 << size) - 1):
            raise TraceError(f"{op['where']}: misaligned atomic")
        if op["kind"] in "LRA":
            raw = read(address, size)
            expect = raw if op["kind"] == "L" and not op["signed"] else sign_extend(raw, size)
            if op["value"] != expect:
                raise TraceError(f"{op['where']}: Spike returned {op['value']:x}, the ELF image and earlier "
                                 f"stores give {expect:x}")
        if op["kind"] == "S" or (op["kind"] == "C" and op["value"] == 0):
            write(address, size, op["data"])
        elif op["kind"] == "A":
            write(address, size, op["new"])


# OUTPUT
def initial_records(ops, image):
    lines = sorted({op["addr"] >> 6 for op in ops if op["kind"] != "F"})
    records = []
    for line in lines:
        for dword in range(8):
            address = (line << 6) + dword * 8
            value = sum(image.get(address + k, 0) << (8 * k) for k in range(8))
            if value:
                records.append(f"I {address:x} {value:x}")
    return records, len(lines)


def op_record(op):
    kind = op["kind"]
    if kind == "F":
        return "F"
    if kind == "L":
        return f"L {op['size']:x} {op['signed']:x} {op['addr']:x} {op['value']:x}"
    if kind == "S":
        return f"S {op['size']:x} {op['addr']:x} {op['data']:x}"
    if kind == "A":
        return f"A {op['func']:x} {op['size']:x} {op['addr']:x} {op['data']:x} {op['value']:x}"
    if kind == "R":
        return f"R {op['size']:x} {op['addr']:x} {op['value']:x}"
    return f"C {op['size']:x} {op['addr']:x} {op['data']:x} {op['value']:x}"


def first_line(command):
    result = subprocess.run(command, capture_output=True, text=True, timeout=60)
    text = (result.stdout + result.stderr).strip().splitlines()
    if not text:
        raise TraceError(f"{' '.join(command)} printed nothing")
    return text[0].strip()


def spike_version(spike):
    result = subprocess.run([spike, "--help"], capture_output=True, text=True, timeout=60)
    for line in (result.stdout + result.stderr).splitlines():
        if "Spike" in line:
            return line.strip()
    raise TraceError(f"{spike} --help names no Spike version")


def generate(name, source, options, versions):
    build = pathlib.Path(options.build)
    build.mkdir(parents=True, exist_ok=True)
    elf = build / f"{name}.elf"
    compile_command = [options.cc, *CFLAGS, "-T", str(CASES / "link.ld"), str(CASES / "crt0.S"), str(source),
                       "-o", str(elf)]
    result = subprocess.run(compile_command, capture_output=True, text=True)
    if result.returncode != 0:
        raise TraceError(f"{name}: compile failed\n{result.stderr}")

    image, code, symbols = read_elf(elf)
    if "tohost" not in symbols:
        raise TraceError(f"{name}: no tohost symbol")
    try:
        run = subprocess.run([options.spike, f"--isa={ISA}", "--log-commits", str(elf)],
                             capture_output=True, text=True, timeout=SPIKE_TIMEOUT)
    except subprocess.TimeoutExpired:
        raise TraceError(f"{name}: Spike did not finish in {SPIKE_TIMEOUT} s")
    (build / f"{name}.log").write_text(run.stderr)
    if run.returncode != 0:
        raise TraceError(f"{name}: Spike exited with {run.returncode}")

    ops = parse_log(run.stderr, code, symbols["tohost"])
    check_ops(ops, image)
    initial, lines = initial_records(ops, image)

    counts = {}
    for op in ops:
        counts[op["kind"]] = counts.get(op["kind"], 0) + 1
    out = CASES / f"{name}.trace"
    with open(out, "w") as trace:
        trace.write(f"# Generated by scripts/spike_trace.py from {source.name} (make spike). Do not edit.\n")
        trace.write(f"# {versions['cc']}\n# {versions['spike']} --isa={ISA}\n")
        trace.write("# Numbers are hex. I addr dword: initial memory, every other byte of a touched line is zero.\n")
        trace.write("# L size signed addr value, S size addr data, F fence, A func size addr data old,\n")
        trace.write("# R size addr value (LR), C size addr data result (SC). Values are as Spike wrote rd.\n")
        for record in initial:
            trace.write(record + "\n")
        for op in ops:
            trace.write(op_record(op) + "\n")
    summary = " ".join(f"{k}:{counts[k]}" for k in sorted(counts))
    print(f"{out}: {len(ops)} operations ({summary}) on {lines} lines, {out.stat().st_size} bytes")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/spike")
    parser.add_argument("--spike", default="spike")
    parser.add_argument("--cc", default="riscv64-unknown-elf-gcc")
    parser.add_argument("programs", nargs="*")
    options = parser.parse_args()

    sources = {p.stem: p for p in sorted(CASES.glob("*.[Sc]")) if p.name != "crt0.S"}
    names = options.programs or list(sources)
    unknown = [n for n in names if n not in sources]
    if unknown:
        print(f"error: no program {' '.join(unknown)} in {CASES}")
        return 1
    try:
        versions = {"cc": first_line([options.cc, "--version"]), "spike": spike_version(options.spike)}
        for name in names:
            generate(name, sources[name], options, versions)
    except (TraceError, OSError, subprocess.SubprocessError) as error:
        print(f"error: {error}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
