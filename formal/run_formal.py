#!/usr/bin/env python3
"""Runs the SymbiYosys proofs of this folder and prints result, depth and time of each.

A proof file may hold tasks, such as a proof and a cover run of the same model; it passes only if
every task passes.

The proofs read copies of the RTL in build/formal/src, where $onehot(x), which the formal front
end lacks, is replaced by the exact expression ((x != 0) && ((x & (x - 1)) == 0)). Only a task
whose status is PASS passes; a failure, an undecided proof, an error or a time-out fails the run.
"""
import argparse
import concurrent.futures
import glob
import os
import re
import shutil
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(HERE)


def prepare(work):
    src = os.path.join(work, "src")
    shutil.rmtree(src, ignore_errors=True)
    os.makedirs(src)
    sources = glob.glob(os.path.join(ROOT, "rtl", "**", "*.sv"), recursive=True)
    sources += glob.glob(os.path.join(ROOT, "rtl", "include", "*.svh"))
    sources += glob.glob(os.path.join(HERE, "*.sv"))
    for path in sources:
        if os.sep + "macros" + os.sep in path:
            continue
        text = open(path).read()
        text = re.sub(r"\$onehot\((\w+)\)", r"((\1 != '0) && ((\1 & (\1 - 1'b1)) == '0))", text)
        open(os.path.join(src, os.path.basename(path)), "w").write(text)


def tasks_of(sby):
    text = open(sby).read()
    match = re.search(r"^\[tasks\]\n(.*?)(?:^\[|\Z)", text, re.M | re.S)
    return match.group(1).split() if match else []


def depth_of(sby):
    text = open(sby).read()
    depths = re.findall(r"^(?:(\w+):\s*)?depth\s+(\d+)", text, re.M)
    if not depths:
        return "?"
    return ", ".join(f"{task} {depth}" if task else depth for task, depth in depths)


def run(task, work, timeout):
    shutil.copy(os.path.join(HERE, task + ".sby"), work)
    start = time.time()
    try:
        proc = subprocess.run(["sby", "-f", task + ".sby"], cwd=work, capture_output=True,
                              text=True, timeout=timeout)
        out = proc.stdout + proc.stderr
    except subprocess.TimeoutExpired as err:
        out = err.stdout.decode(errors="replace") if isinstance(err.stdout, bytes) else (err.stdout or "")
        out += f"\ntime-out after {timeout} s\n"
    elapsed = time.time() - start
    open(os.path.join(work, task + ".log"), "w").write(out)
    # a file with tasks (a proof and its cover run) passes only if every task passes
    status = "PASS"
    for name in [f"{task}_{sub}" for sub in tasks_of(os.path.join(HERE, task + ".sby"))] or [task]:
        status_file = os.path.join(work, name, "status")
        sub_status = open(status_file).read().split()[0] if os.path.exists(status_file) else "ERROR"
        if sub_status != "PASS":
            status = sub_status
    if "time-out after" in out:
        status = "TIMEOUT"
    failed = [line.split("summary:", 1)[1].strip() for line in out.splitlines()
              if "summary:" in line and ("failed assertion" in line or "counterexample" in line or
                                          "unreached cover" in line)]
    return task, status, elapsed, failed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("tasks", nargs="*", help="proof names (default: every .sby file here)")
    parser.add_argument("--jobs", type=int, default=5)
    parser.add_argument("--timeout", type=int, default=1200, help="seconds per proof")
    parser.add_argument("--work", default=os.path.join(ROOT, "build", "formal"))
    opts = parser.parse_args()
    tasks = opts.tasks or sorted(os.path.basename(p)[:-4] for p in glob.glob(os.path.join(HERE, "*.sby")))
    os.makedirs(opts.work, exist_ok=True)
    prepare(opts.work)
    if shutil.which("sby") is None:
        print("formal: sby is not on the path")
        return 1
    bad = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=opts.jobs) as pool:
        jobs = [pool.submit(run, task, opts.work, opts.timeout) for task in tasks]
        for job in concurrent.futures.as_completed(jobs):
            task, status, elapsed, failed = job.result()
            depth = depth_of(os.path.join(HERE, task + ".sby"))
            print(f"{task:16s} {status:8s} {elapsed:7.1f} s  depth {depth}", flush=True)
            for line in failed:
                print(f"    {line}")
            bad += status != "PASS"
    print(f"formal: {len(tasks) - bad} of {len(tasks)} proofs passed")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
