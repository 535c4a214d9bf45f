#!/usr/bin/env python3
"""Turn an ISA simulator commit log and its ELF image into core model input.

The trace file holds the record count, the architectural state at the
program entry (x1..x31, pc), one line per retired instruction (kind rd
size addr data rdval pc) and the pc of the final store to tohost, all
hexadecimal. Kind is 0 for an
instruction without a data access, 1 for a signed load, 2 for a store and
3 for an unsigned load. Size is log2 of the access width in bytes.
The memory file holds one 16-byte beat per line: beat address and data.
"""

import re
import subprocess
import sys

KIND_OTHER = 0
KIND_LOAD = 1
KIND_STORE = 2
KIND_LOADU = 3

LINE_RE = re.compile(
    r"core\s+\d+:\s+\d+\s+0x([0-9a-f]+)\s+\(0x([0-9a-f]+)\)(.*)$")


def decode_access(insn):
    opcode = insn & 0x7F
    funct3 = (insn >> 12) & 0x7
    if opcode == 0x03:
        size = funct3 & 0x3
        kind = KIND_LOADU if funct3 & 0x4 else KIND_LOAD
        return kind, size
    if opcode == 0x23:
        return KIND_STORE, funct3 & 0x3
    if opcode in (0x07, 0x27, 0x2F):
        raise SystemExit("floating-point or atomic access at the core port "
                         "is not supported by the trace format")
    return KIND_OTHER, 0


def parse_log(path, entry, tohost):
    regs = [0] * 32
    records = []
    started = False
    with open(path) as log:
        for line in log:
            match = LINE_RE.match(line.strip())
            if not match:
                continue
            pc = int(match.group(1), 16)
            insn = int(match.group(2), 16)
            rest = match.group(3).split()
            if not started and pc != entry:
                # boot code before the entry only sets up the start state
                for i in range(0, len(rest) - 1):
                    tok = rest[i]
                    if re.fullmatch(r"x\d+", tok):
                        regs[int(tok[1:])] = int(rest[i + 1], 16)
                continue
            started = True
            kind, size = decode_access(insn)
            rd = 0
            rdval = 0
            addr = 0
            data = 0
            i = 0
            while i < len(rest):
                tok = rest[i]
                if re.fullmatch(r"x\d+", tok):
                    rd = int(tok[1:])
                    rdval = int(rest[i + 1], 16)
                    i += 2
                elif tok == "mem":
                    addr = int(rest[i + 1], 16)
                    if kind == KIND_STORE:
                        data = int(rest[i + 2], 16)
                        i += 3
                    else:
                        i += 2
                else:
                    i += 1
            if kind == KIND_STORE and addr == tohost:
                return regs, records, pc
            records.append((kind, rd, size, addr, data, rdval, pc))
    raise SystemExit("no store to tohost in " + path)


def elf_symbol(elf, name):
    out = subprocess.run(["riscv64-unknown-elf-nm", elf], check=True,
                         capture_output=True, text=True).stdout
    for line in out.splitlines():
        parts = line.split()
        if len(parts) == 3 and parts[2] == name:
            return int(parts[0], 16)
    raise SystemExit("symbol %s missing in %s" % (name, elf))


def elf_entry(elf):
    out = subprocess.run(["riscv64-unknown-elf-readelf", "-h", elf],
                         check=True, capture_output=True, text=True).stdout
    for line in out.splitlines():
        if "Entry point address" in line:
            return int(line.split()[-1], 16)
    raise SystemExit("no entry point in " + elf)


def elf_image(elf):
    out = subprocess.run(["riscv64-unknown-elf-objcopy", "-O", "verilog",
                          elf, "/dev/stdout"], check=True,
                         capture_output=True, text=True).stdout
    image = {}
    addr = 0
    for line in out.splitlines():
        line = line.strip()
        if not line:
            continue
        if line.startswith("@"):
            addr = int(line[1:], 16)
            continue
        for byte in line.split():
            image[addr] = int(byte, 16)
            addr += 1
    return image


def main():
    if len(sys.argv) != 5:
        raise SystemExit("usage: commit_trace.py ELF LOG TRACE MEM")
    elf, log, trace_path, mem_path = sys.argv[1:]
    entry = elf_entry(elf)
    tohost = elf_symbol(elf, "tohost")
    regs, records, end_pc = parse_log(log, entry, tohost)
    with open(trace_path, "w") as trace:
        trace.write("%x\n" % len(records))
        for r in range(1, 32):
            trace.write("%016x\n" % regs[r])
        trace.write("%016x\n" % entry)
        for kind, rd, size, addr, data, rdval, pc in records:
            trace.write("%x %02x %x %010x %016x %016x %016x\n" %
                        (kind, rd, size, addr, data, rdval, pc))
        trace.write("%016x\n" % end_pc)
    image = elf_image(elf)
    beats = {}
    for addr, byte in image.items():
        beat = addr & ~0xF
        beats.setdefault(beat, [0] * 16)[addr & 0xF] = byte
    with open(mem_path, "w") as mem:
        mem.write("%x\n" % len(beats))
        for beat in sorted(beats):
            value = 0
            for i in reversed(range(16)):
                value = (value << 8) | beats[beat][i]
            mem.write("%010x %032x\n" % (beat, value))


if __name__ == "__main__":
    main()
