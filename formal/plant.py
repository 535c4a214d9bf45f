#!/usr/bin/env python3
"""Plants each deliberate fault of planted.tsv into a copy of the RTL and runs its top-level test.

plant.py [ID ...] copies rtl/ to build/planted/ID, replaces the row's old text with its new text
on the nearest line that holds it, and runs the test on the copy in the simulator. A row passes
only when the run fails on the row's assertion of the property checker.
"""
import concurrent.futures
import os
import shutil
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(HERE)
SIM = os.path.join(ROOT, "tools", "sim.sh")
WORK = os.path.join(ROOT, "build", "planted")
TIMEOUT = 1800


def rows():
    table = []
    for line in open(os.path.join(HERE, "planted.tsv")):
        if line.strip() and not line.startswith("#"):
            table.append(line.rstrip("\n").split("\t"))
    return table


def run_one(row):
    ident, _prop, path, line, old, new, test, build, seed, plusargs, assertion = row
    copy = os.path.join(WORK, ident)
    shutil.rmtree(copy, ignore_errors=True)
    os.makedirs(copy)
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(copy, "rtl"))
    os.symlink(os.path.join(ROOT, "dv"), os.path.join(copy, "dv"))
    target = os.path.join(copy, path)
    lines = open(target).read().split("\n")
    places = [i for i, text in enumerate(lines) if text.strip() == old]
    if not places:
        return ident, False, f"the old text is not in {path}"
    number = min(places, key=lambda i: abs(i - (int(line) - 1)))
    indent = lines[number][: len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + new
    open(target, "w").write("\n".join(lines))
    args = [f"+test={test}", f"+cases={os.path.join(ROOT, 'build', 'cases')}"]
    args += [] if plusargs == "-" else plusargs.split()
    files = os.path.join("dv", "tb", f"files_{build}.f")
    try:
        proc = subprocess.run([SIM, files, "tb_top", seed] + args, cwd=copy, capture_output=True,
                              text=True, timeout=TIMEOUT)
    except subprocess.TimeoutExpired:
        return ident, False, f"wall-clock limit of {TIMEOUT} s"
    out = proc.stdout + proc.stderr
    open(os.path.join(copy, "run.log"), "w").write(out)
    fired = [text for text in out.splitlines() if assertion in text and "failed" in text]
    if proc.returncode != 0 and fired:
        return ident, True, fired[0].strip()[:160]
    return ident, False, f"{assertion} did not fail (exit {proc.returncode}), see {copy}/run.log"


def main():
    todo = [row for row in rows() if len(sys.argv) < 2 or row[0] in sys.argv[1:]]
    if not todo:
        print("planted: no row selected")
        return 1
    bad = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=3) as pool:
        for ident, fired, note in pool.map(run_one, todo):
            print(f"{'FIRED' if fired else 'MISSED':7s} {ident}  {note}", flush=True)
            bad += not fired
    print(f"planted: {len(todo) - bad} of {len(todo)} faults caught by their assertion")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
