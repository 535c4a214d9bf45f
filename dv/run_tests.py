#!/usr/bin/env python3
"""Runs the unit and top-level tests in parallel and prints one line a test."""
import argparse
import concurrent.futures
import json
import os
import signal
import subprocess
import sys
import threading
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


def collect(regress=False):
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
            if not regress:
                tests.append((f"unit/{unit}/s{seed}", files, f"tb_{unit}", seed, []))
    for row in read_table(os.path.join(ROOT, "dv", "tests", "tests.list")):
        name, build, seed, start, *args = row
        if ("regress" in args) != regress:
            continue
        args = [arg for arg in args if arg != "regress"]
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
    expired = threading.Event()

    def stop(proc):
        expired.set()
        try:
            os.killpg(proc.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass

    # the log is written by the simulator itself, and wait4 gives the CPU time of this run
    # alone where the other runs share the process
    with open(log, "w") as handle:
        try:
            proc = subprocess.Popen([SIM, files, top, seed] + args, cwd=ROOT, stdout=handle,
                                    stderr=subprocess.STDOUT, start_new_session=True)
        except OSError as err:
            return name, False, f"not started: {err}", time.time() - start, 0.0, log
        timer = threading.Timer(timeout, stop, (proc,))
        timer.start()
        _, status, usage = os.wait4(proc.pid, 0)
        timer.cancel()
        proc.returncode = os.waitstatus_to_exitcode(status)
    cpu = usage.ru_utime + usage.ru_stime
    with open(log, errors="replace") as handle:
        out = handle.read()
    if expired.is_set():
        ok, why = False, f"wall-clock limit of {timeout} s"
    else:
        ok = proc.returncode == 0 and PASS_WORD in out
        why = "" if ok else f"exit {proc.returncode}" + ("" if PASS_WORD in out else ", no pass line")
    return name, ok, why, time.time() - start, cpu, log


def build_images(tests, logdir):
    """Compiles each top-level build once into the image cache, so that the runs only load it.
    A test name that the testbench does not know ends the run at once."""
    builds = sorted({t[1] for t in tests if t[2] == "tb_top" and "--random-start" not in t[4]})

    def build(files):
        log = os.path.join(logdir, "image_" + os.path.basename(files).replace(".f", ".log"))
        with open(log, "w") as handle:
            subprocess.run([SIM, files, "tb_top", "1", "+test=image_only"], cwd=ROOT, stdout=handle,
                           stderr=subprocess.STDOUT)

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, len(builds))) as pool:
        list(pool.map(build, builds))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--filter", default="")
    parser.add_argument("--skip", default="", help="comma-separated names to leave out")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=2400)
    parser.add_argument("--logdir", default=os.path.join(ROOT, "build", "test"))
    parser.add_argument("--no-cache", action="store_true",
                        help="compile every run on its own instead of sharing one image a build")
    parser.add_argument("--regress", action="store_true",
                        help="the rows marked regress in the test list, which CI leaves out")
    opts = parser.parse_args()
    os.makedirs(opts.logdir, exist_ok=True)

    # a simulator thread per core of each job, so that parallel runs do not crowd the cores
    if "EB_SIM_THREADS" not in os.environ:
        os.environ["EB_SIM_THREADS"] = str(max(1, (os.cpu_count() or 2) // max(1, opts.jobs)))
    known = {row[0]: " ".join(row[1:]) for row in read_table(os.path.join(ROOT, "dv", "tests", "known_failing.txt"))}
    skips = [word for word in opts.skip.split(",") if word]
    tests = [t for t in collect(opts.regress) if opts.filter in t[0] and not any(w in t[0] for w in skips)]

    # longest first, so the long runs do not end the suite alone: the CPU seconds of the last
    # run in this log folder if there is one, else those committed beside the test list
    times_path = os.path.join(opts.logdir, "run_times.json")
    last_times = {}
    for path in (os.path.join(ROOT, "dv", "tests", "run_cpu.txt"), times_path):
        try:
            with open(path) as handle:
                last_times.update(json.load(handle) if path.endswith(".json") else
                                  {row[0]: float(row[1]) for row in read_table(path)})
        except (OSError, ValueError):
            pass
    tests.sort(key=lambda t: -last_times.get(t[0], 40.0 if "/large/" in t[0] else 10.0))
    times = dict(last_times)
    if not tests:
        print("no test found")
        print("0 passed, 1 failed")
        return 1
    if not opts.no_cache:
        cache = os.path.join(ROOT, "build", "sim_cache")
        os.makedirs(cache, exist_ok=True)
        for entry in os.scandir(cache):
            if entry.is_file() and time.time() - entry.stat().st_mtime > 86400:
                os.remove(entry.path)
        os.environ["EB_SIM_CACHE"] = cache
        build_images(tests, opts.logdir)
    passed = failed = listed = 0
    cpu_total = 0.0
    with concurrent.futures.ThreadPoolExecutor(max_workers=opts.jobs) as pool:
        futures = [pool.submit(run, t, opts.timeout, opts.logdir) for t in tests]
        for future in concurrent.futures.as_completed(futures):
            name, ok, why, secs, cpu, log = future.result()
            times[name] = round(cpu, 1)
            cpu_total += cpu
            base = name.rsplit("/s", 1)[0]
            if ok:
                passed += 1
                note = "  (listed as a known issue, now passes)" if base in known or name in known else ""
                print(f"PASS  {name}  {secs:.0f} s, {cpu:.0f} s CPU{note}", flush=True)
            else:
                failed += 1
                if base in known or name in known:
                    listed += 1
                    print(f"KNOWN {name}  {secs:.0f} s, {cpu:.0f} s CPU  {why}  log {os.path.relpath(log, ROOT)}", flush=True)
                else:
                    print(f"FAIL  {name}  {secs:.0f} s, {cpu:.0f} s CPU  {why}  log {os.path.relpath(log, ROOT)}", flush=True)
    with open(times_path, "w") as handle:
        json.dump(times, handle, indent=1, sort_keys=True)
    print(f"{len(tests)} runs, {cpu_total:.0f} s of simulator CPU")
    print(f"{failed - listed} unlisted failures, {listed} failures listed as known issues")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed - listed else 0


if __name__ == "__main__":
    sys.exit(main())
