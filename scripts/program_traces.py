#!/usr/bin/env python3
"""Build the test programs, run them in Spike (or QEMU where noted) and write their memory-operation traces."""

import argparse
import concurrent.futures
import os
import re
import shutil
import struct
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
SOURCES = ROOT / "dv" / "tests" / "cases" / "programs"
OUTPUT = ROOT / "build" / "programs"
SHARED = ["start.S", "programs.ld", "programs.h"]
GCC = "riscv64-unknown-elf-gcc"
QEMU = "qemu-riscv64"
SPIKE_HOME = ROOT / "build" / "spike" / "riscv" / "data"
SPIKE_VERSION = "0.0.5.dev20"
# Stop a program that never writes tohost
SPIKE_INSTRUCTION_LIMIT = 20_000_000

# Programs that Spike cannot run, each with its reason; they are traced in QEMU's user-mode emulator
QEMU_PROGRAMS = {
    "misaligned": "misaligned loads and stores, which the Spike build of the Python package traps on",
}
CFLAGS = [
    "-march=rv64gc", "-mabi=lp64d", "-mcmodel=medany", "-O2", "-g0",
    "-nostdlib", "-nostartfiles", "-ffreestanding", "-fno-builtin",
    "-fno-tree-loop-distribute-patterns", "-fno-asynchronous-unwind-tables",
    "-fno-unwind-tables", "-static", "-Wall", "-Werror",
]
LINE = 64
MASK64 = (1 << 64) - 1

# Operation kinds and AMO codes of the block's dispatch port
KIND_LOAD, KIND_STORE, KIND_LR, KIND_SC, KIND_AMO, KIND_FENCE = 0, 1, 2, 3, 4, 5
AMO_CODES = {0b00001: 0, 0b00000: 1, 0b00100: 2, 0b01100: 3, 0b01000: 4,
             0b10000: 5, 0b10100: 6, 0b11000: 7, 0b11100: 8}

# Mnemonics of memory instructions in objdump's listing, which cross-checks the decoder
MEMORY_MNEMONIC = re.compile(r"^(c\.)?([ls][bhwd]u?|[ls][wd]sp|f[ls][wd](sp)?|lr\.[wd]|sc\.[wd]|amo\w+\.[wd]|"
                             r"fence(\.tso|\.i)?)(\.aq|\.rl|\.aqrl)?$")


class TraceError(Exception):
    pass


def field(value, high, low):
    return (value >> low) & ((1 << (high - low + 1)) - 1)


def sext(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def decode(word):
    """Return the memory operation an instruction performs, or None."""
    if word & 3 != 3:
        op, funct3 = word & 3, field(word, 15, 13)
        rs1c, rdc = field(word, 9, 7) + 8, field(word, 4, 2) + 8
        if op == 0 and funct3 in (2, 3, 6, 7):
            if funct3 in (2, 6):
                imm = field(word, 12, 10) << 3 | field(word, 6, 6) << 2 | field(word, 5, 5) << 6
                size = 2
            else:
                imm = field(word, 12, 10) << 3 | field(word, 6, 5) << 6
                size = 3
            if funct3 < 4:
                return dict(kind=KIND_LOAD, size=size, unsigned=False, rs1=rs1c, rd=rdc, imm=imm)
            return dict(kind=KIND_STORE, size=size, rs1=rs1c, rs2=rdc, imm=imm)
        if op == 2 and funct3 in (2, 3, 6, 7):
            rd, rs2 = field(word, 11, 7), field(word, 6, 2)
            if funct3 == 2:
                imm = field(word, 12, 12) << 5 | field(word, 6, 4) << 2 | field(word, 3, 2) << 6
                return dict(kind=KIND_LOAD, size=2, unsigned=False, rs1=2, rd=rd, imm=imm)
            if funct3 == 3:
                imm = field(word, 12, 12) << 5 | field(word, 6, 5) << 3 | field(word, 4, 2) << 6
                return dict(kind=KIND_LOAD, size=3, unsigned=False, rs1=2, rd=rd, imm=imm)
            if funct3 == 6:
                imm = field(word, 12, 9) << 2 | field(word, 8, 7) << 6
                return dict(kind=KIND_STORE, size=2, rs1=2, rs2=rs2, imm=imm)
            imm = field(word, 12, 10) << 3 | field(word, 9, 7) << 6
            return dict(kind=KIND_STORE, size=3, rs1=2, rs2=rs2, imm=imm)
        if (op == 0 and funct3 in (1, 5)) or (op == 2 and funct3 in (1, 5)):
            raise TraceError(f"compressed floating-point access {word:04x} is not traced")
        return None

    opcode, funct3 = word & 0x7F, field(word, 14, 12)
    rd, rs1, rs2 = field(word, 11, 7), field(word, 19, 15), field(word, 24, 20)
    if opcode == 0x03:
        if funct3 == 7:
            raise TraceError(f"unknown load {word:08x}")
        return dict(kind=KIND_LOAD, size=funct3 & 3, unsigned=funct3 >= 4, rs1=rs1, rd=rd,
                    imm=sext(word >> 20, 12))
    if opcode == 0x23:
        if funct3 > 3:
            raise TraceError(f"unknown store {word:08x}")
        imm = sext(field(word, 31, 25) << 5 | field(word, 11, 7), 12)
        return dict(kind=KIND_STORE, size=funct3, rs1=rs1, rs2=rs2, imm=imm)
    if opcode in (0x07, 0x27):
        raise TraceError(f"floating-point or vector access {word:08x} is not traced")
    if opcode == 0x2F:
        if funct3 not in (2, 3):
            raise TraceError(f"unknown atomic {word:08x}")
        funct5 = field(word, 31, 27)
        common = dict(size=funct3, rs1=rs1, rs2=rs2, rd=rd, imm=0,
                      aq=field(word, 26, 26), rl=field(word, 25, 25))
        if funct5 == 0b00010:
            return dict(common, kind=KIND_LR)
        if funct5 == 0b00011:
            return dict(common, kind=KIND_SC)
        if funct5 in AMO_CODES:
            return dict(common, kind=KIND_AMO, amo=AMO_CODES[funct5])
        raise TraceError(f"unknown atomic {word:08x}")
    if opcode == 0x0F:
        if funct3 == 0:
            fm = field(word, 31, 28)
            pred, succ = field(word, 27, 24), field(word, 23, 20)
            # The block numbers the sets I, O, R, W from bit 3 down to bit 0, as the instruction does
            return dict(kind=KIND_FENCE, pred=pred, succ=succ, tso=int(fm == 8))
        raise TraceError(f"FENCE.I or cache-block operation {word:08x} is not traced")
    return None


def amo_result(code, old, operand, bits):
    mask = (1 << bits) - 1
    old_u, operand_u = old & mask, operand & mask
    old_s, operand_s = sext(old, bits), sext(operand, bits)
    result = {
        0: operand_u,
        1: old_u + operand_u,
        2: old_u ^ operand_u,
        3: old_u & operand_u,
        4: old_u | operand_u,
        5: old_u if old_s < operand_s else operand_u,
        6: old_u if old_s > operand_s else operand_u,
        7: min(old_u, operand_u),
        8: max(old_u, operand_u),
    }[code]
    return result & mask


class Memory:
    """Byte image of the data region, kept in program order."""

    def __init__(self, base, image):
        self.base = base
        self.bytes = bytearray(image)

    def offset(self, addr, size):
        start = addr - self.base
        if start < 0 or start + size > len(self.bytes):
            raise TraceError(f"access at {addr:x} of {size} bytes leaves the data region")
        return start

    def read(self, addr, size):
        start = self.offset(addr, size)
        return int.from_bytes(self.bytes[start:start + size], "little")

    def write(self, addr, size, value):
        start = self.offset(addr, size)
        self.bytes[start:start + size] = (value & ((1 << (8 * size)) - 1)).to_bytes(size, "little")


def read_elf(path):
    """Return the loadable segments and the symbol table of a static ELF64."""
    data = path.read_bytes()
    if data[:4] != b"\x7fELF" or data[4] != 2 or data[5] != 1:
        raise TraceError(f"{path} is not a little-endian ELF64 file")
    phoff, = struct.unpack_from("<Q", data, 0x20)
    phentsize, phnum = struct.unpack_from("<HH", data, 0x36)
    segments = []
    for i in range(phnum):
        kind, _, offset, vaddr, _, filesz, memsz, _ = struct.unpack_from("<IIQQQQQQ", data, phoff + i * phentsize)
        if kind == 1:
            segments.append((vaddr, data[offset:offset + filesz] + bytes(memsz - filesz)))
    symbols = {}
    listing = subprocess.run(["riscv64-unknown-elf-nm", str(path)], capture_output=True, text=True, check=True)
    for line in listing.stdout.splitlines():
        parts = line.split()
        if len(parts) == 3:
            symbols[parts[2]] = int(parts[0], 16)
    return segments, symbols


def read_listing(path):
    """Return the mnemonic at each instruction address, from objdump."""
    listing = subprocess.run(["riscv64-unknown-elf-objdump", "-d", "-M", "no-aliases", str(path)],
                             capture_output=True, text=True, check=True)
    mnemonics = {}
    for line in listing.stdout.splitlines():
        match = re.match(r"^\s+([0-9a-f]+):\s+[0-9a-f]+\s+(\S+)", line)
        if match:
            mnemonics[int(match.group(1), 16)] = match.group(2)
    return mnemonics


def fetch(segments, pc):
    for vaddr, image in segments:
        if vaddr <= pc < vaddr + len(image) - 1:
            low = int.from_bytes(image[pc - vaddr:pc - vaddr + 2], "little")
            if low & 3 != 3:
                return low
            return int.from_bytes(image[pc - vaddr:pc - vaddr + 4], "little")
    raise TraceError(f"pc {pc:x} is outside the program")


def read_states(log):
    """Yield (pc, registers) for each instruction in the QEMU CPU log."""
    register = re.compile(r"x(\d+)/\S+\s+([0-9a-f]{16})")
    pc = None
    regs = [0] * 32
    seen = 0
    with open(log) as lines:
        for line in lines:
            if line.startswith(" pc "):
                if pc is not None:
                    if seen != 32:
                        raise TraceError(f"state at pc {pc:x} lists {seen} registers")
                    yield pc, list(regs)
                pc = int(line.split()[1], 16)
                seen = 0
                continue
            for number, value in register.findall(line):
                regs[int(number)] = int(value, 16)
                seen += 1
    if pc is not None:
        yield pc, list(regs)


def trace_program(source, versions):
    """Compile, run and trace one program, then write its trace file."""
    name = source.stem
    with tempfile.TemporaryDirectory(dir=OUTPUT) as scratch:
        elf = Path(scratch) / f"{name}.elf"
        summary = trace_in(source, Path(scratch), elf, versions)

        # Replace the old files at once, because parallel test runs may read them
        os.replace(elf, OUTPUT / elf.name)
        os.replace(Path(scratch) / f"{name}.trace", OUTPUT / f"{name}.trace")
    return summary


def trace_in(source, scratch, elf, versions):
    name = source.stem
    use_qemu = name in QEMU_PROGRAMS
    defines = ["-DQEMU_USER"] if use_qemu else []
    compile_command = [GCC, *CFLAGS, *defines, "-I", str(SOURCES), "-T", str(SOURCES / "programs.ld"),
                       str(SOURCES / "start.S"), str(source), "-o", str(elf)]
    result = subprocess.run(compile_command, capture_output=True, text=True)
    if result.returncode != 0:
        raise TraceError("compile failed:\n" + result.stderr.strip())

    segments, symbols = read_elf(elf)
    mnemonics = read_listing(elf)
    base, end = symbols.get("__data_start"), symbols.get("__data_end")
    if base is None or end is None or base % LINE or end % LINE:
        raise TraceError("the data region symbols are missing or not line-aligned")
    image = bytearray(end - base)
    for vaddr, content in segments:
        if vaddr >= base:
            if vaddr + len(content) > end:
                raise TraceError(f"segment at {vaddr:x} leaves the data region")
            image[vaddr - base:vaddr - base + len(content)] = content
    memory = Memory(base, image)

    if use_qemu:
        operations, instructions = run_qemu(elf, scratch, segments, memory, mnemonics, end - base)
        simulator = f"{versions['qemu']}, because the program has {QEMU_PROGRAMS[name]}"
    else:
        operations, instructions = run_spike(elf, scratch, segments, symbols, memory, mnemonics)
        simulator = versions["spike"]
    if not operations:
        raise TraceError("the trace holds no memory operation")

    # Write the trace
    lines = [
        f"# Generated by scripts/program_traces.py from {source.relative_to(ROOT)}, do not edit.",
        f"# Compiler: {versions['gcc']}. Simulator: {simulator}.",
        "# op kind size unsigned address data value amo aq rl pred succ tso pc",
        f"program {name} {len(operations)} {instructions}",
        f"region {base:x} {end - base:x}",
    ]
    for addr in range(base, end, LINE):
        lines.append(f"init {addr:x} {image[addr - base:addr - base + LINE][::-1].hex()}")
    for op in operations:
        lines.append("op {kind} {size} {unsigned} {addr:x} {data:x} {value:x} {amo} {aq} {rl} "
                     "{pred:x} {succ:x} {tso} {pc:x}".format(**op))
    for addr in range(base, end, LINE):
        lines.append(f"final {addr:x} {memory.bytes[addr - base:addr - base + LINE][::-1].hex()}")
    lines.append("end")
    (scratch / f"{name}.trace").write_text("\n".join(lines) + "\n")
    kinds = [sum(op["kind"] == k for op in operations) for k in range(6)]
    return (f"{len(operations)} operations ({kinds[0]} loads, {kinds[1]} stores, {kinds[2]} LR, "
            f"{kinds[3]} SC, {kinds[4]} AMO, {kinds[5]} fences) in {instructions} instructions"
            f"{' (QEMU)' if use_qemu else ''}")


def run_qemu(elf, scratch, segments, memory, mnemonics, region_bytes):
    """Trace a program in QEMU's user-mode emulator from its per-instruction register log."""
    # Run with one instruction per block so that every instruction logs its registers
    log = scratch / "cpu.log"
    run = subprocess.run([QEMU, "-one-insn-per-tb", "-d", "cpu,nochain", "-D", str(log), str(elf)],
                         capture_output=True, timeout=300)
    if run.returncode != 0:
        raise TraceError(f"the program exited with {run.returncode}: {run.stderr.decode(errors='replace')}")
    if len(run.stdout) != region_bytes:
        raise TraceError(f"the program wrote {len(run.stdout)} bytes of its data region, not {region_bytes}")

    operations = []
    decoded = {}
    previous = None
    instructions = 0
    for pc, regs in read_states(log):
        instructions += 1
        if previous is not None:
            operations += step(previous, regs, segments, decoded, memory, mnemonics)
        previous = (pc, regs)
    if previous is None:
        raise TraceError("the CPU log is empty")
    operations += step(previous, None, segments, decoded, memory, mnemonics)

    if bytes(memory.bytes) != run.stdout:
        first = next(i for i in range(len(run.stdout)) if run.stdout[i] != memory.bytes[i])
        raise TraceError(f"replayed memory differs from the program's own at {memory.base + first:x}")
    return operations, instructions


COMMIT_LINE = re.compile(r"^core\s+0: (\d) 0x([0-9a-f]+) \(0x([0-9a-f]+)\)(.*)$")
HEX = re.compile(r"^0x[0-9a-f]+$")


def parse_commit(line):
    """Split one --log-commits line into pc, instruction, register writes, reads and writes."""
    match = COMMIT_LINE.match(line)
    if match is None:
        raise TraceError(f"commit log line not understood: {line.strip()}")
    pc, word = int(match.group(2), 16), int(match.group(3), 16)
    tokens = match.group(4).split()
    registers, reads, writes = {}, [], []
    index = 0
    while index < len(tokens):
        token = tokens[index]
        if index + 1 >= len(tokens) or not HEX.match(tokens[index + 1]):
            raise TraceError(f"commit log line not understood: {line.strip()}")
        value = int(tokens[index + 1], 16)
        if token == "mem":
            if index + 2 < len(tokens) and HEX.match(tokens[index + 2]):
                writes.append((value, int(tokens[index + 2], 16)))
                index += 3
            else:
                reads.append(value)
                index += 2
            continue
        if re.match(r"^x\d+$", token):
            registers[int(token[1:])] = value
        elif not re.match(r"^(f\d+|c\d+_\w+)$", token):
            raise TraceError(f"commit log line not understood: {line.strip()}")
        index += 2
    return pc, word, registers, reads, writes


def run_spike(elf, scratch, segments, symbols, memory, mnemonics):
    """Trace a bare-metal program from Spike's commit log, which must end with the write of 1 to tohost."""
    tohost = symbols.get("tohost")
    if tohost is None:
        raise TraceError("the program has no tohost symbol")
    text_start = min(vaddr for vaddr, _ in segments)
    text_end = symbols.get("__text_end")
    if text_end is None:
        raise TraceError("the program has no __text_end symbol")

    # Run with an empty environment apart from the tool paths, so that nothing in HOME is read
    log = scratch / "commits.log"
    environment = {"PATH": os.environ.get("PATH", "/usr/bin:/bin"),
                   "LD_LIBRARY_PATH": str(SPIKE_HOME / "lib")}
    command = [str(SPIKE_HOME / "bin" / "spike"), "--isa=rv64gc", "--log-commits", f"--log={log}",
               f"--instructions={SPIKE_INSTRUCTION_LIMIT}", str(elf)]
    run = subprocess.run(command, capture_output=True, timeout=600, env=environment, cwd=scratch)
    if run.returncode != 0:
        message = (run.stdout + run.stderr).decode(errors="replace").strip()
        raise TraceError(f"spike exited with {run.returncode} ({message or 'no message'}); "
                         "a tohost value above 1 is the result of main, or 0x100 plus a trap cause, times two plus one")
    if not log.exists() or log.stat().st_size == 0:
        raise TraceError("spike wrote no commit log")

    operations = []
    decoded = {}
    regs = [0] * 32
    instructions = 0
    exit_value = None
    with open(log) as lines:
        for line in lines:
            if not line.strip():
                continue
            pc, word, registers, reads, writes = parse_commit(line)
            if text_start <= pc < text_end:
                instructions += 1
                if pc not in decoded:
                    if fetch(segments, pc) != word:
                        raise TraceError(f"the commit log shows {word:x} at {pc:x}, the ELF holds another word")
                    decoded[pc] = decode(word)
                    mnemonic = mnemonics.get(pc, "")
                    if (decoded[pc] is not None) != bool(MEMORY_MNEMONIC.match(mnemonic)):
                        raise TraceError(f"the decoder and objdump disagree on {mnemonic or 'the instruction'} at {pc:x}")
                inst = decoded[pc]
                if inst is not None and inst["kind"] == KIND_STORE and writes and writes[0][0] == tohost:
                    exit_value = writes[0][1]
                    break
                if inst is not None:
                    operations.append(commit_operation(pc, inst, regs, registers, reads, writes, memory))
            for number, value in registers.items():
                if number != 0:
                    regs[number] = value
    if exit_value is None:
        raise TraceError(f"the commit log ends without a write to tohost at {tohost:x} "
                         f"(limit of {SPIKE_INSTRUCTION_LIMIT} instructions)")
    if exit_value != 1:
        raise TraceError(f"the program wrote {exit_value:#x} to tohost")
    return operations, instructions


def commit_operation(pc, inst, regs, registers, reads, writes, memory):
    """Turn one committed instruction into its memory operation, checked against its log entries."""
    op = dict(kind=inst["kind"], size=inst.get("size", 3), unsigned=int(inst.get("unsigned", False)),
              addr=0, data=0, value=0, amo=inst.get("amo", 0), aq=inst.get("aq", 0), rl=inst.get("rl", 0),
              pred=inst.get("pred", 0), succ=inst.get("succ", 0), tso=inst.get("tso", 0), pc=pc)
    kind = op["kind"]
    if kind == KIND_FENCE:
        if reads or writes:
            raise TraceError(f"the fence at {pc:x} accesses memory in the commit log")
        return op
    size = 1 << op["size"]
    bits = 8 * size
    addr = (regs[inst["rs1"]] + inst["imm"]) & MASK64
    op["addr"] = addr
    rd = inst.get("rd", 0)
    if kind in (KIND_STORE, KIND_SC, KIND_AMO):
        op["data"] = regs[inst["rs2"]]
    operand = op["data"] & ((1 << bits) - 1)

    # Check the accesses that the log lists against the decoded instruction
    expected_reads = [addr] if kind in (KIND_LOAD, KIND_LR, KIND_AMO) else []
    if reads != expected_reads:
        raise TraceError(f"pc {pc:x} reads {[hex(a) for a in reads]} in the commit log, "
                         f"the instruction reads {[hex(a) for a in expected_reads]}")
    if kind in (KIND_LOAD, KIND_LR, KIND_AMO):
        raw = memory.read(addr, size)
        value = raw if op["unsigned"] else sext(raw, bits) & MASK64
        op["value"] = value
        if rd != 0 and registers.get(rd) != value:
            logged = registers.get(rd)
            raise TraceError(f"pc {pc:x} loaded {'nothing' if logged is None else hex(logged)} from {addr:x} "
                             f"in the commit log, the replayed memory holds {value:x}")

    if kind == KIND_STORE:
        expected_writes = [(addr, operand)]
    elif kind == KIND_SC:
        if rd == 0 or rd not in registers:
            raise TraceError(f"SC at {pc:x} logs no result")
        op["value"] = registers[rd]
        if op["value"] not in (0, 1):
            raise TraceError(f"SC at {pc:x} returned {op['value']:x}")
        expected_writes = [(addr, operand)] if op["value"] == 0 else []
    elif kind == KIND_AMO:
        expected_writes = [(addr, amo_result(op["amo"], raw, op["data"], bits))]
    else:
        expected_writes = []
    if writes != expected_writes:
        raise TraceError(f"pc {pc:x} writes {[(hex(a), hex(d)) for a, d in writes]} in the commit log, "
                         f"the instruction writes {[(hex(a), hex(d)) for a, d in expected_writes]}")
    for write_addr, write_data in writes:
        memory.write(write_addr, size, write_data)
    return op


def step(state, after, segments, decoded, memory, mnemonics):
    """Turn one executed instruction into its memory operation, checked against the registers."""
    pc, before = state
    if pc not in decoded:
        decoded[pc] = decode(fetch(segments, pc))
        mnemonic = mnemonics.get(pc, "")
        if (decoded[pc] is not None) != bool(MEMORY_MNEMONIC.match(mnemonic)):
            raise TraceError(f"the decoder and objdump disagree on {mnemonic or 'the instruction'} at {pc:x}")
    inst = decoded[pc]
    if inst is None:
        return []
    op = dict(kind=inst["kind"], size=inst.get("size", 3), unsigned=int(inst.get("unsigned", False)),
              addr=0, data=0, value=0, amo=inst.get("amo", 0), aq=inst.get("aq", 0), rl=inst.get("rl", 0),
              pred=inst.get("pred", 0), succ=inst.get("succ", 0), tso=inst.get("tso", 0), pc=pc)
    if op["kind"] == KIND_FENCE:
        return [op]
    if after is None:
        raise TraceError(f"the last instruction at {pc:x} accesses memory")
    size = 1 << op["size"]
    bits = 8 * size
    addr = (before[inst["rs1"]] + inst["imm"]) & MASK64
    op["addr"] = addr
    rd = inst.get("rd", 0)

    # Loads and the read half of atomics take the value from the replayed memory
    if op["kind"] in (KIND_LOAD, KIND_LR, KIND_AMO):
        raw = memory.read(addr, size)
        value = raw if op["unsigned"] else sext(raw, bits) & MASK64
        if rd != 0 and after[rd] != value:
            raise TraceError(f"pc {pc:x} loaded {after[rd]:x} from {addr:x}, memory holds {value:x}")
        op["value"] = value
    if op["kind"] in (KIND_STORE, KIND_SC, KIND_AMO):
        op["data"] = before[inst["rs2"]]
    if op["kind"] == KIND_STORE:
        memory.write(addr, size, op["data"])
    elif op["kind"] == KIND_SC:
        if rd == 0:
            raise TraceError(f"SC at {pc:x} discards its result")
        op["value"] = after[rd]
        if op["value"] == 0:
            memory.write(addr, size, op["data"])
        elif op["value"] != 1:
            raise TraceError(f"SC at {pc:x} returned {op['value']:x}")
    elif op["kind"] == KIND_AMO:
        memory.write(addr, size, amo_result(op["amo"], raw, op["data"], bits))
    return [op]


def up_to_date(source, trace):
    if not trace.exists():
        return False
    inputs = [source, Path(__file__)] + [SOURCES / name for name in SHARED]
    return trace.stat().st_mtime > max(path.stat().st_mtime for path in inputs)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=4, help="programs traced in parallel")
    parser.add_argument("--force", action="store_true", help="rebuild traces that are up to date")
    parser.add_argument("names", nargs="*", help="programs to trace (default: all)")
    args = parser.parse_args()

    missing = [tool for tool in (GCC, "riscv64-unknown-elf-nm", "riscv64-unknown-elf-objdump", "dtc")
               if shutil.which(tool) is None]
    spike = SPIKE_HOME / "bin" / "spike"
    if not spike.exists():
        missing.append(f"{spike.relative_to(ROOT)} (python3 -m pip install --target build/spike "
                       f"spike=={SPIKE_VERSION})")
    if QEMU_PROGRAMS and shutil.which(QEMU) is None:
        missing.append(QEMU)
    if missing:
        print(f"program traces: {', '.join(missing)} not found (Debian packages gcc-riscv64-unknown-elf, "
              "device-tree-compiler and qemu-user)", flush=True)
        return 1
    versions = {
        "gcc": subprocess.run([GCC, "--version"], capture_output=True, text=True).stdout.splitlines()[0],
        "qemu": subprocess.run([QEMU, "--version"], capture_output=True, text=True).stdout.splitlines()[0],
        "spike": f"Spike of the Python package spike {SPIKE_VERSION}",
    }

    sources = sorted(path for path in SOURCES.iterdir()
                     if path.suffix in (".c", ".S") and path.name not in SHARED)
    if args.names:
        sources = [path for path in sources if path.stem in args.names]
    OUTPUT.mkdir(parents=True, exist_ok=True)
    work = [path for path in sources if args.force or not up_to_date(path, OUTPUT / f"{path.stem}.trace")]
    print(f"program traces: {len(sources) - len(work)} up to date, {len(work)} to build", flush=True)

    failures = 0
    with concurrent.futures.ProcessPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {pool.submit(trace_program, path, versions): path for path in work}
        for future in concurrent.futures.as_completed(futures):
            path = futures[future]
            try:
                print(f"  {path.stem}: {future.result()}", flush=True)
            except (TraceError, subprocess.SubprocessError, OSError) as error:
                failures += 1
                (OUTPUT / f"{path.stem}.trace").unlink(missing_ok=True)
                print(f"  {path.stem}: FAILED, {error}", flush=True)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
