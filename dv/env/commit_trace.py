#!/usr/bin/env python3
"""Turn an ISA simulator commit log and its ELF image into core model input.

The trace file holds the record count, the architectural state at the
program entry (x1..x31, pc), one line per retired instruction and the pc of
the final store to tohost, all hexadecimal. A record line is
"kind rd size addr data rdval pc op aux". Size is log2 of the access width
in bytes and rdval the value written to rd.

====  ===========  ==============================  ==========================
Kind  Instruction  data                            op, aux
====  ===========  ==============================  ==========================
0     no access    0                               0, 0
1     signed load  0                               0, 0
2     store        stored value                    0, 0
3     zero-ext.    0                               0, 0
      load
4     AMO          W beat operand (inverted rs2    AWATOP, value in memory
                   for amoand)                     after the AMO
5     LR           0                               0, 0
6     SC           rs2                             0, 1 if the store was made
====  ===========  ==============================  ==========================

The memory file holds one 16-byte beat per line: beat address and data.
"""

import re
import subprocess
import sys

KIND_OTHER = 0
KIND_LOAD = 1
KIND_STORE = 2
KIND_LOADU = 3
KIND_AMO = 4
KIND_LR = 5
KIND_SC = 6

# AXI5 AWATOP of each RV64A AMO (funct5), little endian
ATOP_SWAP = 0x30
ATOP_OF_FUNCT5 = {
    0x00: 0x20,  # amoadd: AtomicLoad ADD
    0x01: ATOP_SWAP,  # amoswap: AtomicSwap
    0x04: 0x22,  # amoxor: AtomicLoad EOR
    0x0C: 0x21,  # amoand: AtomicLoad CLR of the inverted operand
    0x08: 0x23,  # amoor: AtomicLoad SET
    0x10: 0x25,  # amomin: AtomicLoad SMIN
    0x14: 0x24,  # amomax: AtomicLoad SMAX
    0x18: 0x27,  # amominu: AtomicLoad UMIN
    0x1C: 0x26,  # amomaxu: AtomicLoad UMAX
}
FUNCT5_LR = 0x02
FUNCT5_SC = 0x03

LINE_RE = re.compile(
    r"core\s+\d+:\s+\d+\s+0x([0-9a-f]+)\s+\(0x([0-9a-f]+)\)(.*)$")


def decode_access(insn):
    opcode = insn & 0x7F
    funct3 = (insn >> 12) & 0x7
    if opcode == 0x03:
        size = funct3 & 0x3
        kind = KIND_LOADU if funct3 & 0x4 else KIND_LOAD
        return kind, size, 0
    if opcode == 0x23:
        return KIND_STORE, funct3 & 0x3, 0
    if opcode == 0x2F and funct3 in (2, 3):
        funct5 = insn >> 27
        if funct5 == FUNCT5_LR:
            return KIND_LR, funct3, 0
        if funct5 == FUNCT5_SC:
            return KIND_SC, funct3, 0
        if funct5 in ATOP_OF_FUNCT5:
            return KIND_AMO, funct3, ATOP_OF_FUNCT5[funct5]
    if opcode in (0x07, 0x27, 0x2F):
        raise SystemExit("access of instruction 0x%08x is not supported by the trace format"
                         % insn)
    return KIND_OTHER, 0, 0


def parse_log(path, entry, tohost):
    regs = [0] * 32
    start_regs = None
    records = []
    with open(path) as log:
        for line in log:
            match = LINE_RE.match(line.strip())
            if not match:
                continue
            pc = int(match.group(1), 16)
            insn = int(match.group(2), 16)
            rest = match.group(3).split()
            if start_regs is None and pc == entry:
                # boot code before the entry only sets up the start state
                start_regs = list(regs)
            kind, size, op = decode_access(insn)
            mask = (1 << (8 << size)) - 1
            rs1 = regs[(insn >> 15) & 0x1F]
            rs2 = regs[(insn >> 20) & 0x1F]
            rd = 0
            rdval = 0
            addr = 0
            data = 0
            aux = 0
            written = None
            i = 0
            while i < len(rest):
                tok = rest[i]
                if re.fullmatch(r"x\d+", tok):
                    rd = int(tok[1:])
                    rdval = int(rest[i + 1], 16)
                    i += 2
                elif tok == "mem":
                    addr = int(rest[i + 1], 16)
                    if i + 2 < len(rest) and rest[i + 2].startswith("0x"):
                        written = int(rest[i + 2], 16)
                        i += 3
                    else:
                        i += 2
                else:
                    i += 1
            if rd != 0:
                regs[rd] = rdval
            if start_regs is None:
                continue
            if kind == KIND_STORE:
                data = written
                if addr == tohost:
                    return start_regs, records, pc
            elif kind == KIND_AMO:
                data = (~rs2 & mask) if op == 0x21 else (rs2 & mask)
                aux = written
            elif kind == KIND_SC:
                data = rs2 & mask
                aux = 0 if written is None else 1
                # a failed sc logs no address
                addr = rs1
                if rd == 0:
                    raise SystemExit("sc at pc 0x%x writes x0, its outcome is not logged" % pc)
            if kind != KIND_OTHER and addr == 0:
                raise SystemExit("access at pc 0x%x has no logged address" % pc)
            records.append((kind, rd, size, addr, data, rdval, pc, op, aux))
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
        for kind, rd, size, addr, data, rdval, pc, op, aux in records:
            trace.write("%x %02x %x %010x %016x %016x %016x %02x %016x\n" %
                        (kind, rd, size, addr, data, rdval, pc, op, aux))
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
