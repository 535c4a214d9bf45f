#!/usr/bin/env python3
"""Register reset values from the register tables, checked against sw/eb_regs.h."""

import argparse
import os
import re
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
RAS_WINDOW = 0xC00
RAS_SOURCE_STRIDE = 0x20
RAS_BLOCK_SOURCES = (28, 29)
PAIR_BASE = 0x100
PAIR_STRIDE = 0x40
FW_BASE = 0x400
FW_STRIDE = 0x10
FW_REGIONS = 16
IRQ_BASE = 0x800
IRQS = 64

problems = []


def problem(text):
    problems.append(text)


# simple rst tables: border lines of '=' runs give the column spans
def read_tables(path):
    tables = []
    lines = open(path).read().splitlines()
    i = 0
    while i < len(lines):
        line = lines[i]
        if re.fullmatch(r"=+( +=+)+ *", line):
            spans = [m.span() for m in re.finditer(r"=+", line)]
            rows = []
            borders = 1
            j = i + 1
            while j < len(lines) and borders < 3:
                row = lines[j]
                if re.fullmatch(r"=+( +=+)+ *", row):
                    borders += 1
                elif row.strip():
                    cells = []
                    for k, (start, end) in enumerate(spans):
                        stop = spans[k + 1][0] if k + 1 < len(spans) else len(row)
                        cells.append(row[start:stop].strip())
                    rows.append(cells)
                j += 1
            if rows:
                tables.append(rows)
            i = j
        else:
            i += 1
    return tables


def bits_mask(text):
    match = re.fullmatch(r"(\d+)(?::(\d+))?", text)
    if not match:
        return None
    high = int(match.group(1))
    low = int(match.group(2)) if match.group(2) else high
    return ((1 << (high - low + 1)) - 1) << low, low


def number(text):
    text = text.replace("_", "").replace(",", "")
    if re.fullmatch(r"0x[0-9a-fA-F]+", text):
        return int(text, 16)
    if re.fullmatch(r"\d+", text):
        return int(text)
    return None


def builds_table(tables):
    for rows in tables:
        if rows[0][0] == "Parameter" and "Large" in rows[0]:
            values = {}
            for cells in rows[1:]:
                values[cells[0]] = cells[1:]
            return values
    raise SystemExit("interface.rst: no Builds table")


# fields of one register table, grouped by register
def register_rows(rows, source):
    head = rows[0]
    if "Offset" not in head[0] or "Register" not in head:
        return None
    col = {name: head.index(name) for name in head}
    fields = []
    last = None
    for cells in rows[1:]:
        if not cells[0]:
            continue
        offset = number(cells[col[head[0]]])
        mask = bits_mask(cells[col["Bits"]])
        if offset is None or mask is None:
            problem(f"{source}: unparsed register row {cells}")
            continue
        field = {
            "offset": offset,
            "reg": cells[col["Register"]],
            "field": cells[col["Field"]],
            "mask": mask[0],
            "shift": mask[1],
            "type": cells[col["Type"]],
            "reset": cells[col["Reset"]],
            "lock": cells[col["Lock"]] if "Lock" in col else "",
        }
        fields.append(field)
        last = field
    return fields if last else None


class Header:
    def __init__(self, path):
        self.simple = {}
        self.func = {}
        for line in open(path):
            match = re.match(r"#define\s+(\w+)(\(([^)]*)\))?\s+(.+?)\s*$", line)
            if not match or match.group(1) == "EB_REGS_H":
                continue
            body = re.sub(r"(0x[0-9a-fA-F]+|\d+)u\b", r"\1", match.group(4))
            body = body.replace("(uint32_t)", "")
            if match.group(2):
                self.func[match.group(1)] = (match.group(3).split(","), body)
            else:
                self.simple[match.group(1)] = body

    def value(self, name, *args):
        scope = {}
        for key, body in self.simple.items():
            scope[key] = None
        expr = None
        if name in self.func:
            params, body = self.func[name]
            if len(params) != len(args):
                return None
            expr = body
            for param, arg in zip(params, args):
                expr = re.sub(rf"\b{param.strip()}\b", str(arg), expr)
        elif name in self.simple:
            expr = self.simple[name]
        else:
            return None
        return self.evaluate(expr)

    def evaluate(self, expr, depth=0):
        if depth > 20:
            return None
        # expand function-like macros, innermost first
        for _ in range(20):
            match = re.search(r"\b(EB_\w+)\(([^()]*)\)", expr)
            if not match:
                break
            inner = self.value(match.group(1), *[self.evaluate(a, depth + 1)
                                                 for a in match.group(2).split(",")])
            if inner is None:
                return None
            expr = expr[:match.start()] + str(inner) + expr[match.end():]
        for name in set(re.findall(r"\bEB_\w+\b", expr)):
            inner = self.value(name)
            if inner is None:
                return None
            expr = re.sub(rf"\b{name}\b", str(inner), expr)
        if not re.fullmatch(r"[0-9a-fA-Fx()+*<>&|~ ]+", expr):
            return None
        return eval(expr) & 0xFFFFFFFF

    def values_with_prefix(self, prefix):
        found = {}
        for name in self.simple:
            if name.startswith(prefix):
                value = self.value(name)
                if value is not None:
                    found[name] = value
        return found


def header_name(reg):
    return "EB_" + reg


def group_prefix(reg):
    # field macros sit under the register name or its group (EB_FW_, EB_PAIR_, ...)
    return ["EB_" + reg + "_", "EB_" + reg.split("_")[0] + "_"]


def reset_value(field, context):
    text = field["reset"]
    if text == "p":
        return context["pair"]
    if text == "build":
        key = (field["reg"], field["field"])
        if key not in context["build"]:
            problem(f"no build value for {key}")
            return 0
        return context["build"][key]
    value = number(text)
    if value is None:
        problem(f"unparsed reset value '{text}' of {field['reg']}.{field['field']}")
        return 0
    return value


def assemble(fields, context):
    reset = 0
    mask = 0
    for field in fields:
        value = reset_value(field, context)
        if (value << field["shift"]) & ~field["mask"]:
            problem(f"reset {value} of {field['reg']}.{field['field']} exceeds its bits")
        reset |= (value << field["shift"]) & field["mask"]
        mask |= field["mask"]
    return reset, mask


def check_header(header, groups, where, args=()):
    for reg, fields in groups.items():
        name = header_name(reg)
        offset = header.value(name, *args) if args else header.value(name)
        if offset is None:
            problem(f"header has no offset macro {name} for {where} {reg}")
        elif offset != fields[0]["abs"]:
            problem(f"header {name}{args or ''} = 0x{offset:x}, table 0x{fields[0]['abs']:x}")
        candidates = {}
        for prefix in group_prefix(reg):
            candidates.update(header.values_with_prefix(prefix))
        for field in fields:
            if field["mask"] == 0xFFFFFFFF:
                continue
            if field["mask"] not in candidates.values():
                problem(f"header has no mask 0x{field['mask']:08x} for {reg}.{field['field']}")
        reset_macro = name + "_RESET"
        if reset_macro in header.simple and len(fields) == 1:
            value = header.value(reset_macro)
            table = number(fields[0]["reset"])
            if value != table:
                problem(f"header {reset_macro} = {value}, table reset {fields[0]['reset']}")
    return


def group(fields):
    groups = {}
    for field in fields:
        groups.setdefault(field["reg"], []).append(field)
    return groups


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", choices=["large", "small"], required=True)
    parser.add_argument("--out", required=True)
    opts = parser.parse_args()

    iface = read_tables(os.path.join(ROOT, "doc", "interface.rst"))
    regs = read_tables(os.path.join(ROOT, "doc", "registers.rst"))
    header = Header(os.path.join(ROOT, "sw", "eb_regs.h"))
    builds = builds_table(iface)
    column = 0 if opts.build == "large" else 1
    pairs = number(builds["Pairs (``NumPairs``)"][column])
    sets = number(builds["Store buffer"][column].split()[0])
    ways = number(builds["Store buffer"][column].split()[-1])
    build = {("CONFIG", "pairs"): pairs, ("CONFIG", "sets"): sets, ("CONFIG", "ways"): ways}

    reg_tables = [f for f in (register_rows(t, "registers.rst") for t in regs) if f]
    ras_tables = [f for f in (register_rows(t, "interface.rst") for t in iface) if f]
    by_name = {}
    for fields in reg_tables + ras_tables:
        by_name.setdefault(fields[0]["reg"], fields)

    def table_of(reg):
        for fields in reg_tables + ras_tables:
            if any(f["reg"] == reg for f in fields):
                return fields
        problem(f"no table holds {reg}")
        return []

    out = {}

    def emit(addr, fields, context, name):
        reset, mask = assemble(fields, context)
        if addr in out:
            problem(f"address 0x{addr:03x} given twice ({out[addr][2]}, {name})")
        out[addr] = (reset, mask, name)

    # block and error injection registers at absolute offsets
    for reg in ("ID", "CONFIG", "LOCK", "ERR_INJECT"):
        fields = [dict(f, abs=f["offset"]) for f in table_of(reg) if f["reg"] == reg]
        emit(fields[0]["abs"], fields, {"build": build}, reg)
        check_header(header, {reg: fields}, "block")
    if header.value("EB_ID_VALUE") != number(table_of("ID")[0]["reset"]):
        problem("header EB_ID_VALUE differs from the ID reset value")

    # pair registers
    pair_fields = table_of("PAIR_CTRL")
    for p in range(pairs):
        fields = [dict(f, abs=PAIR_BASE + PAIR_STRIDE * p + f["offset"]) for f in pair_fields]
        groups = group(fields)
        for reg, members in groups.items():
            emit(members[0]["abs"], members, {"build": build, "pair": p}, f"{reg}[{p}]")
        check_header(header, groups, "pair", (p,))
        used = {f["offset"] for f in pair_fields}
        for off in range(0, PAIR_STRIDE, 4):
            if off not in used:
                out[PAIR_BASE + PAIR_STRIDE * p + off] = (0, 0, "unmapped")
    for p in range(pairs, 4):
        for off in range(0, PAIR_STRIDE, 4):
            out[PAIR_BASE + PAIR_STRIDE * p + off] = (0, 0, "unmapped")

    # firewall regions
    fw_fields = table_of("FW_BASE")
    for r in range(FW_REGIONS):
        fields = [dict(f, abs=FW_BASE + FW_STRIDE * r + f["offset"]) for f in fw_fields]
        groups = group(fields)
        for reg, members in groups.items():
            emit(members[0]["abs"], members, {"build": build}, f"{reg}[{r}]")
        check_header(header, groups, "firewall", (r,))

    # interrupt routing
    irq_fields = table_of("IRQ_ROUTE")
    for i in range(IRQS):
        fields = [dict(f, abs=IRQ_BASE + 4 * i + f["offset"]) for f in irq_fields]
        emit(fields[0]["abs"], fields, {"build": build}, f"IRQ_ROUTE[{i}]")
        check_header(header, group(fields), "interrupt", (i,))

    # ras records of the build's sources, then the policy registers
    rec_fields = table_of("ERR_STATUS")
    sources = [7 * p + k for p in range(pairs) for k in range(7)] + list(RAS_BLOCK_SOURCES)
    for s in range(30):
        fields = [dict(f, abs=RAS_WINDOW + RAS_SOURCE_STRIDE * s + f["offset"]) for f in rec_fields]
        groups = group(fields)
        for reg, members in groups.items():
            if s in sources:
                emit(members[0]["abs"], members, {"build": build}, f"{reg}[{s}]")
            else:
                # sources beyond the build read as zero
                out[members[0]["abs"]] = (0, 0xFFFFFFFF, f"{reg}[{s}]_absent")
    ras_ctrl = table_of("RAS_CTRL")
    groups = group([dict(f, abs=RAS_WINDOW + f["offset"]) for f in ras_ctrl])
    for reg, members in groups.items():
        emit(members[0]["abs"], members, {"build": build}, reg)
    for reg, members in group(rec_fields).items():
        for s in sources:
            name = header_name(reg)
            addr = RAS_WINDOW + RAS_SOURCE_STRIDE * s + members[0]["offset"]
            value = header.value(name, s) if name in header.func else None
            if value is None:
                problem(f"header has no macro {name}(s) for the RAS register {reg}")
                break
            if value != addr:
                problem(f"header {name}({s}) = 0x{value:x}, table 0x{addr:x}")
    for reg, members in groups.items():
        name = header_name(reg)
        value = header.value(name)
        if value is None:
            problem(f"header has no macro {name} for the RAS register {reg}")
        elif value != members[0]["abs"]:
            problem(f"header {name} = 0x{value:x}, table 0x{members[0]['abs']:x}")

    # injection targets
    for rows in regs:
        if rows[0][:2] == ["Value", "Target"]:
            table = {number(cells[0]) for cells in rows[1:] if cells[0]}
            macros = set(header.values_with_prefix("EB_INJ_").values())
            if table != macros:
                problem(f"injection targets {sorted(table)} in the table, {sorted(macros)} in the header")

    # block holes between the block registers and the pair registers
    for addr in range(0x00C, PAIR_BASE, 4):
        out.setdefault(addr, (0, 0, "unmapped"))

    for text in problems:
        print("reg_table:", text, file=sys.stderr)
    os.makedirs(os.path.dirname(os.path.abspath(opts.out)), exist_ok=True)
    with open(opts.out, "w") as handle:
        handle.write(f"{len(out)}\n")
        for addr in sorted(out):
            reset, mask, name = out[addr]
            handle.write(f"{addr:03x} {reset:08x} {mask:08x} {name}\n")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
