#!/usr/bin/env python3
"""Draws one-line rtl faults and appends them to mutants.tsv.

Lines are drawn with shuf from a fixed random source, half from control logic and half from
data logic, and each unit gets a share of the total in proportion to its lines of logic. The
fault on a line is the first operator of OPERATORS that applies to it. Rows already in the table
are kept, so a later draw only adds rows.
"""
import argparse
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
COLUMNS = ["id", "unit", "file", "line", "kind", "old", "new", "test"]

OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"<=(?=\s*[^=])", "<"),
    (r">=", ">"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=!-])>(?![>=])", ">="),
    (r"\+ 1\b(?!')", "+ 2"),
    (r"- 1\b(?!')", "- 2"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"'1\b", "'0"),
    (r"'0\b", "'1"),
    (r"!(?!=)", ""),
    (r"~", ""),
    (r"(?<![&])&(?![&])", "|"),
    (r"(?<![|])\|(?![|])", "&"),
    (r"\^", "&"),
]

CONTROL = re.compile(r"\b(if|case|state|valid|ready|req|gnt|grant|busy|full|empty|commit|discard|halt|"
                     r"refuse|pick|free|lock|fence|credit|count|_q\s*<=|_d\s*=)\b|&&|\|\||==|!=")
NONBLOCKING = re.compile(r"^[\w.\[\]:+\-*' ]+<=")
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|parameter|localparam|typedef|input|output|logic|"
                  r"function|endfunction|end\b|begin|else\s*$|default|\)|\(|assert|EB_|initial|genvar|for\b|"
                  r"always|generate|endgenerate|case|endcase|unique|\}|\{)")


def unit_of(path):
    name = os.path.basename(path)[:-3]
    match = re.match(r"(eb_[a-z]+)", name)
    return match.group(1) if match else name


def logic_lines(path):
    rows = []
    in_sva = False
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            stripped = text.strip()
            if "`ifndef SYNTHESIS" in stripped or "`ifdef EB_SVA" in stripped:
                in_sva = True
            if in_sva:
                if stripped.startswith("`endif"):
                    in_sva = False
                continue
            if not stripped or SKIP.match(stripped) or "assert" in stripped:
                continue
            code = stripped.split("//", 1)[0]
            # the left side of a nonblocking assignment is not an operator to mutate
            target = NONBLOCKING.match(code)
            searched = code[target.end():] if target else code
            for pattern, new in OPERATORS:
                if re.search(pattern, searched):
                    kind = "control" if CONTROL.search(code) else "data"
                    rows.append((number, kind, text.rstrip("\n"), pattern, new, target.end() if target else 0))
                    break
    return rows


def shuf(items, count, seed_text):
    if count <= 0 or not items:
        return []
    source = os.path.join(ROOT, "build", "mutants", "random_source")
    os.makedirs(os.path.dirname(source), exist_ok=True)
    with open(source, "w") as handle:
        handle.write((seed_text + "\n") * 4096)
    lines = "\n".join(str(i) for i in range(len(items))) + "\n"
    out = subprocess.run(["shuf", "-n", str(count), "--random-source", source], input=lines,
                         capture_output=True, text=True, check=True).stdout.split()
    return [items[int(i)] for i in out]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--total", type=int, default=30)
    parser.add_argument("--units", nargs="+", required=True)
    parser.add_argument("--seed", default="ebony")
    opts = parser.parse_args()

    existing = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            existing = [line.rstrip("\n").split("\t") for line in handle if line.strip()][1:]
    taken = {(row[2], row[3]) for row in existing}

    files = {}
    for path in sorted(os.listdir(os.path.join(ROOT, "rtl"))):
        if path.endswith(".sv") and unit_of(path) in opts.units:
            files.setdefault(unit_of(path), []).append(os.path.join("rtl", path))
    pool = {unit: [] for unit in files}
    for unit, paths in files.items():
        for path in paths:
            for number, kind, text, pattern, new, skip in logic_lines(os.path.join(ROOT, path)):
                if (path, str(number)) not in taken:
                    pool[unit].append((path, number, kind, text, pattern, new, skip))
    total_lines = sum(len(rows) for rows in pool.values()) or 1
    # largest remainder, so the shares add up to the total
    exact = {unit: opts.total * len(pool[unit]) / total_lines for unit in pool}
    shares = {unit: int(exact[unit]) for unit in pool}
    for unit in sorted(pool, key=lambda u: exact[u] - shares[u], reverse=True)[: opts.total - sum(shares.values())]:
        shares[unit] += 1
    next_id = len(existing) + 1
    added = []
    controls = datas = 0
    for unit in sorted(pool):
        share = shares[unit]
        control = [row for row in pool[unit] if row[2] == "control"]
        data = [row for row in pool[unit] if row[2] == "data"]
        want_control = (share + (1 if controls <= datas else 0)) // 2
        picks = shuf(control, want_control, opts.seed + unit + "c") + shuf(data, share - want_control, opts.seed + unit + "d")
        controls += want_control
        datas += share - want_control
        for path, number, kind, text, pattern, new, skip in picks:
            indent = len(text) - len(text.lstrip())
            head = text[: indent + skip]
            mutated = head + re.sub(pattern, new, text[indent + skip:], count=1)
            added.append([f"M{next_id:02d}", unit, path, str(number), kind, text.strip(), mutated.strip(),
                          f"unit/{unit[3:]}"])
            next_id += 1
    with open(TABLE, "w") as handle:
        handle.write("\t".join(COLUMNS) + "\n")
        for row in existing + added:
            handle.write("\t".join(row) + "\n")
    print(f"{len(added)} rows added, {len(existing) + len(added)} in the table")
    return 0


if __name__ == "__main__":
    sys.exit(main())
