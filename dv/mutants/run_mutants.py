#!/usr/bin/env python3
"""Applies each mutant of an enabled unit to a copy of the rtl and runs the unit's own test."""
import concurrent.futures
import os
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
HERE = os.path.join(ROOT, "dv", "mutants")
WORK = os.path.join(ROOT, "build", "mutants")
SIM = os.path.join(ROOT, "tools", "sim.sh")
TIMEOUT = 600


def table(name):
    path = os.path.join(HERE, name)
    if not os.path.exists(path):
        return []
    with open(path) as handle:
        return [line.rstrip("\n").split("\t") for line in handle if line.strip() and not line.startswith("#")]


def listed(name):
    rows = {}
    path = os.path.join(HERE, name)
    if os.path.exists(path):
        for line in open(path):
            line = line.split("#", 1)[0].strip()
            if line:
                key, _, reason = line.partition(" ")
                rows[key] = reason.strip()
    return rows


def unit_test(test, cwd, extra=()):
    """True if the unit test passes (or, with --lint-only, builds), None on a time-out."""
    unit_dir = test.split("/", 1)[1]
    files = os.path.join("dv", "unit", unit_dir, "files.f")
    seeds_file = os.path.join(ROOT, "dv", "unit", unit_dir, "seeds")
    seed = open(seeds_file).read().split()[0] if os.path.exists(seeds_file) else "1"
    try:
        proc = subprocess.run([SIM, files, f"tb_{unit_dir}", seed, *extra], cwd=cwd,
                              capture_output=True, text=True, timeout=TIMEOUT)
    except subprocess.TimeoutExpired:
        return None
    if extra:
        return proc.returncode == 0
    return proc.returncode == 0 and "TEST PASSED" in proc.stdout + proc.stderr


def run_one(row):
    ident, unit, path, line, _kind, old, new, test = row[:8]
    copy = os.path.join(WORK, ident)
    shutil.rmtree(copy, ignore_errors=True)
    os.makedirs(copy)
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(copy, "rtl"))
    os.symlink(os.path.join(ROOT, "dv"), os.path.join(copy, "dv"))
    target = os.path.join(copy, path)
    lines = open(target).read().split("\n")
    number = int(line) - 1
    if number >= len(lines) or lines[number].strip() != old:
        # the line may have moved: take the place of its text nearest to where it was drawn
        places = [i for i, text in enumerate(lines) if text.strip() == old]
        if not places:
            return ident, "gone", f"line {line} of {path} no longer reads as the table says"
        number = min(places, key=lambda i: abs(i - number))
    indent = lines[number][: len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + new
    open(target, "w").write("\n".join(lines))
    if unit_test(test, copy, ["--lint-only"]) is False:
        return ident, "nobuild", "the mutant does not build"
    passed = unit_test(test, copy)
    if passed is None:
        return ident, "timeout", "wall-clock limit, not a kill"
    return ident, "survived" if passed else "killed", test


def baseline(test):
    return test, bool(unit_test(test, ROOT))


def main():
    rows = table("mutants.tsv")[1:]
    enabled = set(listed("enabled_units.txt"))
    known = listed("known_survivors.txt")
    equivalent = listed("equivalent.txt")
    todo = [row for row in rows if row[1] in enabled and (len(sys.argv) < 2 or row[0] in sys.argv[1:])]
    if not rows:
        print("no mutant table")
        return 1
    if not todo:
        print("no unit is enabled for mutants")
        print("0 passed, 0 failed")
        return 0
    bad = killed = proved = skipped = 0

    # a mutant is only killed by a test that passes without it
    with concurrent.futures.ThreadPoolExecutor(max_workers=os.cpu_count() or 2) as pool:
        clean = dict(pool.map(baseline, sorted({row[7] for row in todo})))
    failing = listed(os.path.join(ROOT, "dv", "tests", "known_failing.txt"))
    for row in [row for row in todo if not clean[row[7]]]:
        if row[7] in failing:
            skipped += 1
            print(f"NOT RUN   {row[0]}  {row[7]} fails without the mutant, listed as a known issue")
        else:
            bad += 1
            print(f"NOBASE    {row[0]}  {row[7]} fails without the mutant")
    todo = [row for row in todo if clean[row[7]]]

    with concurrent.futures.ThreadPoolExecutor(max_workers=os.cpu_count() or 2) as pool:
        for ident, result, note in pool.map(run_one, todo):
            if result == "killed":
                killed += 1
                print(f"KILLED    {ident}  by {note}")
            elif result == "survived" and ident in equivalent:
                proved += 1
                print(f"EQUIVALENT {ident}  proved: {equivalent[ident]}")
            elif result == "survived" and ident in known:
                print(f"SURVIVED  {ident}  listed: {known[ident]}")
            else:
                bad += 1
                print(f"{result.upper():9} {ident}  {note}")
    print(f"{killed} of {len(todo) + skipped} mutants killed, {proved} proved equivalent, "
          f"{skipped} not run because their test fails without them")
    print(f"{killed + proved} passed, {len(todo) - killed - proved} failed")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
