#!/usr/bin/env python3
"""Lists the paths from input ports to output ports of a generic gate netlist that pass no
register, and the output bits that are not driven from a register through buffers and
inverters alone. Fails on every path and every such output that Port timing in the interface
specification does not allow."""

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

# packed struct layouts of eb_pkg, most significant field first: (name, width or sub-layout)
AW = [("id", 4), ("addr", 40), ("len", 8), ("size", 3), ("burst", 2), ("lock", 1),
      ("cache", 4), ("prot", 3), ("user", 6)]
AR = [("id", 4), ("addr", 40), ("len", 8), ("size", 3), ("burst", 2), ("lock", 1),
      ("cache", 4), ("prot", 3)]
W = [("data", 128), ("strb", 16), ("last", 1)]
CORE_REQ = [("aw", AW), ("aw_valid", 1), ("w", W), ("w_valid", 1), ("b_ready", 1),
            ("ar", AR), ("ar_valid", 1), ("r_ready", 1)]
CORE_RSP = [("aw_ready", 1), ("w_ready", 1), ("b", [("id", 4), ("resp", 2)]), ("b_valid", 1),
            ("ar_ready", 1), ("r", [("id", 4), ("data", 128), ("resp", 2), ("last", 1)]),
            ("r_valid", 1)]

CTRL_OUT = [("limit", 64), ("close_req", 1), ("ckpt_ready", 1), ("restore_valid", 1),
            ("restore_data", 64), ("halt", 1), ("restart", 1), ("irq_valid", 1), ("irq_id", 6),
            ("irq_count", 64)]
APB_RSP = [("prdata", 32), ("pready", 1), ("pslverr", 1)]


def mgr_req(id_width):
    ax = [("id", id_width), ("addr", 40), ("len", 8), ("size", 3), ("burst", 2), ("lock", 1),
          ("cache", 4), ("prot", 3)]
    return [("aw", ax), ("aw_valid", 1), ("w", W), ("w_valid", 1), ("b_ready", 1), ("ar", ax),
            ("ar_valid", 1), ("r_ready", 1)]


# ports whose elements are one struct per core
PER_CORE = {"core_req_i": CORE_REQ, "core_rsp_o": CORE_RSP, "ctrl_o": CTRL_OUT}
# ports of one struct
WHOLE = {"apb_rsp_o": APB_RSP}

# the one handshake of the same cycle: a core's W ready from its own AW valid, the address bits
# above the line offset, user and lock
ALLOWED_OUT = "w_ready"
ALLOWED_IN = {"aw_valid", "aw.addr", "aw.user", "aw.lock"}
LINE_OFFSET = 6
# the one output that is not driven from a register
UNREGISTERED_OUT = "w_ready"
CONSTANTS = {"1'b0", "1'b1", "1'bx", "1'bz"}

GENERIC = re.compile(r"^\s*\\\$_(\w+)_\s+\S+\s*\($")
CELL = re.compile(r"^\s*([A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\($")
PIN = re.compile(r"^\s*\.(\w+)\((.*)\),?\s*$")
PORT = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?([A-Za-z_][\w$]*)\s*;")
ASSIGN = re.compile(r"^\s*assign\s+(.+?)\s*=\s*(.+?)\s*;\s*$")


def width(layout):
    return sum(w if isinstance(w, int) else width(w) for _, w in layout)


def field_of(layout, bit):
    """Field name of bit (counted from the least significant end) of a packed struct."""
    pos = width(layout)
    for name, sub in layout:
        size = sub if isinstance(sub, int) else width(sub)
        pos -= size
        if bit >= pos:
            if isinstance(sub, int):
                return name
            return name + "." + field_of(sub, bit - pos)
    raise ValueError(bit)


def net_key(text):
    text = text.strip()
    if text.startswith("\\"):
        return text[1:].strip()
    return text.replace(" ", "")


def split_bits(text):
    text = text.strip()
    if text.startswith("{"):
        return [net_key(part) for part in text[1:-1].split(",")]
    return [net_key(text)]


def macro_outputs(folder):
    outputs = {}
    for path in sorted(Path(folder).glob("*.sv")) + sorted(Path(folder).glob("*.v")):
        text = path.read_text()
        module = re.search(r"module\s+(\w+)", text)
        if module:
            outputs[module.group(1)] = set(re.findall(r"output\s+logic\s*(?:\[[^]]*\])?\s*(\w+)",
                                                      text))
    return outputs


def read_netlist(path, macros):
    ports = {}
    drivers = {}
    kinds = {}
    sources = set()
    registers = set()
    cell = None
    pins = {}
    header = False

    def close_cell():
        kind, name = cell
        if kind.startswith("$"):
            gate = kind[1:]
            if gate.startswith(("DFF", "SDFF", "ALDFF", "DFFSR", "SR")):
                for pin, bits in pins.items():
                    if pin == "Q":
                        sources.update(bits)
                        registers.update(bits)
                return
            outs = [bits[0] for pin, bits in pins.items() if pin in ("Y", "Q")]
            ins = [b for pin, bits in pins.items() if pin not in ("Y", "Q") for b in bits]
            for out in outs:
                drivers[out] = ins
                kinds[out] = gate
        elif kind in macros:
            for pin, bits in pins.items():
                if pin in macros[kind]:
                    sources.update(bits)
        else:
            sys.exit(f"port paths: cell {name} of unknown kind {kind}")

    with open(path) as handle:
        for line in handle:
            if line.startswith("module"):
                header = True
            if header:
                header = not line.rstrip().endswith(");")
                continue
            if cell is not None:
                pin = PIN.match(line)
                if pin:
                    pins[pin.group(1)] = split_bits(pin.group(2))
                    continue
                if line.strip() == ");":
                    close_cell()
                    cell = None
                    continue
                sys.exit(f"port paths: line not understood: {line.rstrip()}")
            generic = GENERIC.match(line)
            if generic:
                cell = ("$" + generic.group(1), "")
                pins = {}
                continue
            port = PORT.match(line)
            if port:
                msb = int(port.group(2)) if port.group(2) else 0
                ports[port.group(4)] = (port.group(1), msb + 1, port.group(2) is not None)
                continue
            assign = ASSIGN.match(line)
            if assign:
                left = split_bits(assign.group(1))
                right = split_bits(assign.group(2))
                if len(left) != len(right):
                    sys.exit(f"port paths: assignment of unequal widths: {line.rstrip()}")
                for out, src in zip(left, right):
                    drivers[out] = [src]
                    kinds[out] = "BUF"
                continue
            other = CELL.match(line)
            if other and other.group(1) not in ("module", "input", "output", "wire"):
                cell = (other.group(1), other.group(2))
                pins = {}
                continue
            stripped = line.strip()
            if stripped and not stripped.startswith(("wire", "module", "endmodule", "/*", "input",
                                                     "output", "//")):
                sys.exit(f"port paths: line not understood: {line.rstrip()}")
    return ports, drivers, kinds, sources, registers


def output_source(net, drivers, kinds, registers):
    """What drives net once buffers and inverters are passed: register, constant or a gate."""
    seen = set()
    while net not in seen:
        seen.add(net)
        if net in registers:
            return "register"
        if net in CONSTANTS:
            return "constant"
        if net not in drivers:
            return "input"
        if kinds.get(net) not in ("BUF", "NOT") or len(drivers[net]) != 1:
            return kinds.get(net, "macro")
        net = drivers[net][0]
    return "loop"


def cone_inputs(start, drivers, sources, inputs, memo):
    """Input port bits that reach net start through gates alone."""
    stack = [start]
    while stack:
        net = stack[-1]
        if net in memo:
            stack.pop()
            continue
        if net in inputs:
            memo[net] = frozenset([net])
            stack.pop()
            continue
        if net in sources or net not in drivers:
            memo[net] = frozenset()
            stack.pop()
            continue
        pending = [src for src in drivers[net] if src not in memo]
        if pending:
            stack.extend(pending)
            continue
        found = set()
        for src in drivers[net]:
            found |= memo[src]
        memo[net] = frozenset(found)
        stack.pop()
    return memo[start]


def describe(port, bit, ports):
    if port in PER_CORE:
        layout = PER_CORE[port]
        core, offset = divmod(bit, width(layout))
        return core, field_of(layout, offset)
    if port in WHOLE:
        return None, "." + field_of(WHOLE[port], bit)
    return None, f"[{bit}]"


def field_bit(port, bit):
    """Bit of a core port counted within its field, from the least significant end."""
    layout = PER_CORE[port]
    offset = bit % width(layout)
    pos = 0
    for name, sub in reversed(layout):
        size = sub if isinstance(sub, int) else width(sub)
        if offset < pos + size:
            if isinstance(sub, int):
                return offset - pos
            inner = offset - pos
            ipos = 0
            for _, isub in reversed(sub):
                isize = isub if isinstance(isub, int) else width(isub)
                if inner < ipos + isize:
                    return inner - ipos
                ipos += isize
        pos += size
    raise ValueError(bit)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", help="generic gate netlist of eb_top")
    parser.add_argument("--macros", default="rtl/macros", help="folder of the macro models")
    parser.add_argument("--report", help="file for the list of all paths")
    args = parser.parse_args()

    ports, drivers, kinds, sources, registers = read_netlist(args.netlist,
                                                             macro_outputs(args.macros))
    if "mgr_req_o" not in ports or (ports["mgr_req_o"][1] - width(mgr_req(0))) % 2:
        sys.exit("port paths: mgr_req_o does not fit the struct layout of this script")
    WHOLE["mgr_req_o"] = mgr_req((ports["mgr_req_o"][1] - width(mgr_req(0))) // 2)
    for port, layout in WHOLE.items():
        if port not in ports or ports[port][1] != width(layout):
            sys.exit(f"port paths: {port} does not fit the struct layout of this script")
    for port, layout in PER_CORE.items():
        if port not in ports or ports[port][1] % width(layout):
            sys.exit(f"port paths: {port} does not fit the struct layout of this script")
    cores = {ports[port][1] // width(layout) for port, layout in PER_CORE.items()}
    if len(cores) != 1:
        sys.exit("port paths: core_req_i, core_rsp_o and ctrl_o count different cores")

    inputs = set()
    def bit_net(port, bit):
        return f"{port}[{bit}]" if ports[port][2] else port

    for port, (direction, size, _) in ports.items():
        if direction == "input" and port != "clk_i":
            for bit in range(size):
                inputs.add(bit_net(port, bit))

    def split(net):
        match = re.match(r"^(\w+)\[(\d+)\]$", net)
        return (match.group(1), int(match.group(2))) if match else (net, 0)

    memo = {}
    paths = defaultdict(set)
    for port, (direction, size, _) in sorted(ports.items()):
        if direction != "output":
            continue
        for bit in range(size):
            net = bit_net(port, bit)
            out_core, out_field = describe(port, bit, ports)
            for src in cone_inputs(net, drivers, sources, inputs, memo):
                in_port, in_bit = split(src)
                in_core, in_field = describe(in_port, in_bit, ports)
                out_name = f"{port}[{out_core}].{out_field}" if out_core is not None else \
                    f"{port}{out_field}"
                in_name = f"{in_port}[{in_core}].{in_field}" if in_core is not None else \
                    f"{in_port}{in_field}"
                allowed = (port == "core_rsp_o" and in_port == "core_req_i" and
                           out_core == in_core and out_field == ALLOWED_OUT and
                           in_field in ALLOWED_IN and
                           (in_field != "aw.addr" or
                            field_bit(in_port, in_bit) >= LINE_OFFSET))
                paths[(out_name, in_name, allowed)].add((net, src))

    unregistered = defaultdict(set)
    for port, (direction, size, _) in sorted(ports.items()):
        if direction != "output":
            continue
        for bit in range(size):
            net = bit_net(port, bit)
            source = output_source(net, drivers, kinds, registers)
            if source in ("register", "constant"):
                continue
            out_core, out_field = describe(port, bit, ports)
            out_name = f"{port}[{out_core}].{out_field}" if out_core is not None else \
                f"{port}{out_field}"
            allowed = port == "core_rsp_o" and out_field == UNREGISTERED_OUT
            unregistered[(out_name, source, allowed)].add(net)

    lines = []
    bad_paths = 0
    for (out_name, in_name, allowed), bits in sorted(paths.items()):
        verdict = "allowed" if allowed else "REFUSED"
        bad_paths += not allowed
        lines.append(f"{verdict}  {out_name} <- {in_name} ({len(bits)} bit pairs)")
    if not paths:
        lines.append("no path from an input to an output")
    bad_outputs = 0
    for (out_name, source, allowed), bits in sorted(unregistered.items()):
        verdict = "allowed" if allowed else "REFUSED"
        bad_outputs += not allowed
        lines.append(f"{verdict}  {out_name} driven by {source} ({len(bits)} bits)")
    text = "\n".join(lines) + "\n"
    if args.report:
        Path(args.report).write_text(text)
    print(text, end="")
    print(f"port paths: {len(paths)} groups, {bad_paths} outside the port timing table")
    print(f"port outputs: {len(unregistered)} groups not driven from a register, "
          f"{bad_outputs} outside the port timing table")
    return 1 if bad_paths or bad_outputs else 0


if __name__ == "__main__":
    sys.exit(main())
