#!/usr/bin/env python3
"""Runs the unit and top-level tests in parallel and prints one line a test."""
import argparse
import concurrent.futures
import json
import os
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
SIM = os.path.join(ROOT, "tools", "sim.sh")
PASS_WORD = "TEST PASSED"
CASES = os.path.join(ROOT, "build", "cases")


def read_table(path):
    rows = []
    if not os.path.exists(path):
        return rows
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line:
                rows.append(line.split())
    return rows


def collect():
    tests = []
    unit_root = os.path.join(ROOT, "dv", "unit")
    for unit in sorted(os.listdir(unit_root)) if os.path.isdir(unit_root) else []:
        files = os.path.join("dv", "unit", unit, "files.f")
        if not os.path.exists(os.path.join(ROOT, files)):
            continue
        seeds_file = os.path.join(unit_root, unit, "seeds")
        seeds = ["1", "2"]
        if os.path.exists(seeds_file):
            seeds = open(seeds_file).read().split()
        for seed in seeds:
            tests.append((f"unit/{unit}/s{seed}", files, f"tb_{unit}", seed, []))
    for row in read_table(os.path.join(ROOT, "dv", "tests", "tests.list")):
        name, build, seed, start, *args = row
        files = os.path.join("dv", "tb", f"files_{build}.f")
        extra = ["--random-start", "eb_top"] if start == "random" else []
        label = name + (f"[{','.join(arg.lstrip('+') for arg in args)}]" if args else "")
        tests.append((f"top/{build}/{label}/s{seed}{'r' if extra else ''}", files, "tb_top", seed,
                      extra + [f"+test={name}", f"+cases={CASES}"] + args))
    return tests


def run(test, timeout, logdir):
    name, files, top, seed, args = test
    start = time.time()
    log = os.path.join(logdir, name.replace("/", "_") + ".log")
    try:
        proc = subprocess.run([SIM, files, top, seed] + args, cwd=ROOT, capture_output=True,
                              text=True, timeout=timeout)
        out = proc.stdout + proc.stderr
        ok = proc.returncode == 0 and PASS_WORD in out
        why = "" if ok else f"exit {proc.returncode}" + ("" if PASS_WORD in out else ", no pass line")
    except subprocess.TimeoutExpired as err:
        out = (err.stdout or b"").decode(errors="replace") if isinstance(err.stdout, bytes) else (err.stdout or "")
        ok, why = False, f"wall-clock limit of {timeout} s"
    with open(log, "w") as handle:
        handle.write(out)
    return name, ok, why, time.time() - start, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--filter", default="")
    parser.add_argument("--skip", default="", help="comma-separated names to leave out")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=2400)
    parser.add_argument("--logdir", default=os.path.join(ROOT, "build", "test"))
    opts = parser.parse_args()
    os.makedirs(opts.logdir, exist_ok=True)

    # a simulator thread per core of each job, so that parallel runs do not crowd the cores
    if "EB_SIM_THREADS" not in os.environ:
        os.environ["EB_SIM_THREADS"] = str(max(1, (os.cpu_count() or 2) // max(1, opts.jobs)))
    known = {row[0]: " ".join(row[1:]) for row in read_table(os.path.join(ROOT, "dv", "tests", "known_failing.txt"))}
    skips = [word for word in opts.skip.split(",") if word]
    tests = [t for t in collect() if opts.filter in t[0] and not any(w in t[0] for w in skips)]

    # longest first, so the long runs do not end the suite alone: the run times of the last
    # run in this log folder if there is one, else large-build runs ahead of the others
    times_path = os.path.join(opts.logdir, "run_times.json")
    try:
        with open(times_path) as handle:
            last_times = json.load(handle)
    except (OSError, ValueError):
        last_times = {}
    tests.sort(key=lambda t: -last_times.get(t[0], 1000.0 if "/large/" in t[0] else 100.0))
    times = dict(last_times)
    if not tests:
        print("no test found")
        print("0 passed, 1 failed")
        return 1
    passed = failed = listed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=opts.jobs) as pool:
        for name, ok, why, secs, log in pool.map(lambda t: run(t, opts.timeout, opts.logdir), tests):
            times[name] = round(secs, 1)
            base = name.rsplit("/s", 1)[0]
            if ok:
                passed += 1
                note = "  (listed as a known issue, now passes)" if base in known or name in known else ""
                print(f"PASS  {name}  {secs:.0f} s{note}", flush=True)
            else:
                failed += 1
                if base in known or name in known:
                    listed += 1
                    print(f"KNOWN {name}  {secs:.0f} s  {why}  log {os.path.relpath(log, ROOT)}", flush=True)
                else:
                    print(f"FAIL  {name}  {secs:.0f} s  {why}  log {os.path.relpath(log, ROOT)}", flush=True)
    with open(times_path, "w") as handle:
        json.dump(times, handle, indent=1, sort_keys=True)
    print(f"{failed - listed} unlisted failures, {listed} failures listed as known issues")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed - listed else 0


if __name__ == "__main__":
    sys.exit(main())
