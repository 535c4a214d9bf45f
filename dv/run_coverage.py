#!/usr/bin/env python3
"""Builds the unit and top-level testbenches in Verilator with coverage, runs them, merges the
results per build and checks the line and branch figures of rtl/."""
import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(ROOT, "dv"))
from run_tests import read_table  # noqa: E402

PASS_WORD = "TEST PASSED"
COVER = os.path.join(ROOT, "dv", "cover")
BUILDS = ("large", "small")
VERILATOR_FLAGS = [
    "--cc", "--exe", "--main", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--coverage-line", "--coverage-user",
]
OPT = ["OPT_FAST=-O1", "OPT_GLOBAL=-O1"]
# more groups than compile jobs, so the last groups of one model overlap the other models
GROUPS_PER_JOB = 3
# unit models whose single compile job would outlast the top-level models
SPLIT_UNITS = {"unit_capture"}


def unit_build(unit):
    text = open(os.path.join(ROOT, "dv", "unit", unit, "files.f")).read()
    return "small" if "+define+EB_SMALL" in text else "large"


def collect(runs_file):
    builds, runs = [], []
    unit_root = os.path.join(ROOT, "dv", "unit")
    for unit in sorted(os.listdir(unit_root)):
        files = os.path.join("dv", "unit", unit, "files.f")
        if not os.path.exists(os.path.join(ROOT, files)):
            continue
        extra = os.path.join("dv", "cover", f"unit_{unit}.f")
        files = [files] + ([extra] if os.path.exists(os.path.join(ROOT, extra)) else [])
        builds.append((f"unit_{unit}", files, f"tb_{unit}"))
        seeds_file = os.path.join(unit_root, unit, "seeds")
        seeds = open(seeds_file).read().split() if os.path.exists(seeds_file) else ["1", "2"]
        for seed in seeds:
            runs.append((f"unit/{unit}/s{seed}", f"unit_{unit}", unit_build(unit), seed, []))
    for build in BUILDS:
        builds.append((f"top_{build}", [os.path.join("dv", "tb", f"files_{build}.f"),
                                         os.path.join("dv", "cover", "cover.f")], "tb_top"))
    cases = os.path.join(ROOT, "build", "cases")
    for row in read_table(runs_file):
        name, build, seed, *args = row
        label = name + (f"[{','.join(arg.lstrip('+') for arg in args)}]" if args else "")
        runs.append((f"top/{build}/{label}/s{seed}", f"top_{build}", build, seed,
                     [f"+test={name}", f"+cases={cases}"] + args))
    return builds, runs


def build_all(builds, outdir, jobs):
    """Verilates and compiles every model under one make, so the compile jobs of all models
    share one job server. Returns the names that failed and the seconds of each model."""
    objcache = ["OBJCACHE=ccache"] if shutil.which("ccache") else []
    rules = [".PHONY: all", "all: " + " ".join(f"{name}/sim" for name, _, _ in builds), ""]
    for name, files, top in builds:
        mdir = os.path.join(outdir, "obj", name)
        log = os.path.join(outdir, "logs", f"build_{name}.log")
        stamp = os.path.join(outdir, "obj", f"{name}.time")
        # a unit model compiles in one job, where every further group only repeats the headers
        split = name.startswith("top_") or name in SPLIT_UNITS
        groups = GROUPS_PER_JOB * jobs if split else 1
        cmd = ["verilator"] + VERILATOR_FLAGS + ["--output-groups", str(groups),
                                                "--top-module", top, "-Mdir", mdir, "-o", "sim"]
        for path in files:
            cmd += ["-f", path]
        make = ["$(MAKE)", "-C", mdir, "-f", f"V{top}.mk"] + OPT + objcache
        # a unit model compiles in its own job, so the top-level models, which take longest,
        # get every job that the units leave
        shared = "+" if split else ""
        if not shared:
            make.insert(1, "-j1")
        rules += [
            f"{name}/sim:",
            f"\t@rm -rf {mdir} && mkdir -p {mdir} && date +%s.%N > {stamp}",
            f"\tcd {ROOT} && {' '.join(cmd)} > {log} 2>&1",
            f"\t{shared}{' '.join(make)} >> {log} 2>&1",
            f"\t@date +%s.%N >> {stamp}",
            "",
        ]
    makefile = os.path.join(outdir, "obj", "models.mk")
    with open(makefile, "w") as handle:
        handle.write("\n".join(rules))
    subprocess.run(["make", "-k", "-j", str(jobs), "-f", makefile], cwd=outdir,
                   stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL)
    failed, secs = [], {}
    for name, _, _ in builds:
        stamp = os.path.join(outdir, "obj", f"{name}.time")
        times = open(stamp).read().split() if os.path.exists(stamp) else []
        if len(times) == 2 and os.path.exists(os.path.join(outdir, "obj", name, "sim")):
            secs[name] = float(times[1]) - float(times[0])
        else:
            failed.append(name)
    return failed, secs


def run_one(run, outdir, timeout):
    name, build_name, _, seed, args = run
    start = time.time()
    flat = name.replace("/", "_")
    dat = os.path.join(outdir, "dat", f"{flat}.dat")
    log = os.path.join(outdir, "logs", f"run_{flat}.log")
    # the port probe drives made-up inputs between clock edges, which would count as coverage
    cmd = [os.path.join(outdir, "obj", build_name, "sim"), f"+seed={seed}",
           f"+verilator+seed+{seed}", f"+verilator+coverage+file+{dat}",
           "+port_probe_every=0"] + args
    try:
        proc = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True, timeout=timeout)
        out = proc.stdout + proc.stderr
        ok = proc.returncode == 0 and PASS_WORD in out and os.path.exists(dat)
        why = "" if ok else f"exit {proc.returncode}" + ("" if PASS_WORD in out else ", no pass line")
    except subprocess.TimeoutExpired as err:
        out = err.stdout.decode(errors="replace") if isinstance(err.stdout, bytes) else (err.stdout or "")
        ok, why = False, f"wall-clock limit of {timeout} s"
    with open(log, "w") as handle:
        handle.write(out)
    return name, ok, why, time.time() - start, log


def parse_points(path):
    """Yields the fields and count of every point of a Verilator coverage file."""
    with open(path, errors="replace") as handle:
        for line in handle:
            match = re.match(r"C '(.*)' (\d+)$", line.rstrip("\n"))
            if not match:
                continue
            fields = {}
            for item in match.group(1).split("\x01"):
                if item:
                    key, _, value = item.partition("\x02")
                    fields[key] = value
            yield fields, int(match.group(2))


def point_name(fields):
    """Module and name of a cover point, the same for every instance of its module."""
    module = fields.get("page", "").split("/", 1)[-1]
    hier = fields.get("h", "")
    scope = re.sub(r"__BRA__.*?__KET__", "", hier.split(".u_cover_", 1)[-1])
    scope = scope.replace("__DOT__", ".").split(".", 1)[-1] if "." in scope else scope
    return module, scope or fields.get("o", "")


def span_lines(text):
    lines = set()
    for part in text.split(","):
        if "-" in part:
            low, high = part.split("-", 1)
            lines.update(range(int(low), int(high) + 1))
        elif part:
            lines.add(int(part))
    return lines


def read_exclusions(path):
    """Rows of file, line and reason; a point is excluded when its line is listed."""
    rows = {}
    for number, line in enumerate(open(path), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        parts = line.split(None, 2)
        if len(parts) < 3 or not parts[1].isdigit():
            raise SystemExit(f"{path}:{number}: expected FILE LINE REASON")
        rows[(parts[0], int(parts[1]))] = parts[2]
    return rows


def read_unhit(path):
    """Cover points that no run hits, each with its reason."""
    rows = {}
    for number, line in enumerate(open(path), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        parts = line.split(None, 1)
        if len(parts) < 2:
            raise SystemExit(f"{path}:{number}: expected POINT REASON")
        rows[parts[0]] = parts[1]
    return rows


def figures(dat, exclusions):
    """Line and branch figures of rtl/ from a merged coverage file.

    Lines: every source line that a line point of Verilator spans, summed over instances; a
    line is hit when every line point that spans it was hit at least once.
    Branches: every branch point (each arm of an if and of a ?:) and every case item, keyed by
    file, line, column and arm, summed over instances.
    """
    line_hits, branch_hits, users = {}, {}, {}
    used = set()
    for fields, count in parse_points(dat):
        page = fields.get("page", "")
        path = fields.get("f", "")
        if page.startswith("v_user"):
            key = point_name(fields)
            users[key] = users.get(key, 0) + count
            continue
        if not path.startswith("rtl/") or path.startswith("rtl/macros/"):
            continue
        first = int(fields.get("l", "0"))
        if (path, first) in exclusions:
            used.add((path, first))
            used.update((path, number) for number in span_lines(fields.get("S", ""))
                        if (path, number) in exclusions)
            continue
        if page.startswith("v_line"):
            for number in span_lines(fields.get("S", str(first))):
                if (path, number) in exclusions:
                    used.add((path, number))
                    continue
                key = (path, number)
                line_hits.setdefault(key, []).append((fields.get("n", ""), count))
        if page.startswith("v_branch") or (page.startswith("v_line") and fields.get("o") == "case"):
            key = (path, first, fields.get("n", ""), fields.get("o", ""))
            branch_hits[key] = branch_hits.get(key, 0) + count
    lines = {}
    for key, points in line_hits.items():
        per_point = {}
        for column, count in points:
            per_point[column] = per_point.get(column, 0) + count
        lines[key] = all(count > 0 for count in per_point.values())
    branches = {key: count > 0 for key, count in branch_hits.items()}
    return lines, branches, users, used


def run_keys(path):
    """Every line point, branch point and cover point of rtl/ that a run hit."""
    keys = set()
    for fields, count in parse_points(path):
        if not count:
            continue
        page = fields.get("page", "")
        if page.startswith("v_user"):
            keys.add(("user",) + point_name(fields))
            continue
        name = fields.get("f", "")
        if name.startswith("rtl/") and not name.startswith("rtl/macros/"):
            keys.add((page.split("/", 1)[0], name, fields.get("l", ""), fields.get("n", ""),
                      fields.get("o", "")))
    return keys


def redundant(runs, outdir, secs):
    """Top-level runs, longest first, each of whose hit points some other kept run also hits."""
    hits = {}
    for run in runs:
        path = os.path.join(outdir, "dat", run[0].replace("/", "_") + ".dat")
        if run[0].startswith("top/") and os.path.exists(path):
            # lines and branches count per build, cover points over both
            hits[run[0]] = {key if key[0] == "user" else (run[2],) + key for key in run_keys(path)}
    count = {}
    for keys in hits.values():
        for key in keys:
            count[key] = count.get(key, 0) + 1
    dropped = []
    for name in sorted(hits, key=lambda name: -secs.get(name, 0)):
        if all(count[key] > 1 for key in hits[name]):
            dropped.append(name)
            for key in hits[name]:
                count[key] -= 1
    return dropped


def child_cpu():
    times = os.times()
    return times.children_user + times.children_system


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=3, help="runs at once")
    parser.add_argument("--build-jobs", type=int, default=os.cpu_count() or 2,
                        help="compiler processes in all")
    parser.add_argument("--runs", default=os.path.join(COVER, "top_runs.txt"))
    parser.add_argument("--exclusions", default=os.path.join(COVER, "exclusions.txt"))
    parser.add_argument("--min", type=float, default=90.0, help="least line and branch percent")
    parser.add_argument("--outdir", default=os.path.join(ROOT, "build", "cover"))
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--filter", default="",
                        help="only runs whose name holds one of these comma-separated words")
    parser.add_argument("--no-build", action="store_true", help="reuse the built models")
    parser.add_argument("--build-only", action="store_true",
                        help="build the models and stop, for a later run with --no-build")
    parser.add_argument("--redundant", action="store_true",
                        help="list the top-level runs that add no point to the others")
    opts = parser.parse_args()
    opts.outdir = os.path.abspath(opts.outdir)
    began = time.time()
    for sub in ("obj", "dat", "logs"):
        os.makedirs(os.path.join(opts.outdir, sub), exist_ok=True)
    for old in os.listdir(os.path.join(opts.outdir, "dat")):
        os.remove(os.path.join(opts.outdir, "dat", old))
    builds, runs = collect(opts.runs)
    words = opts.filter.split(",")
    runs = [run for run in runs if any(word in run[0] for word in words)]
    needed = {run[1] for run in runs}
    builds = [item for item in builds if item[0] in needed]
    failed = []

    # models, the two top-level ones first as they take longest
    if not opts.no_build:
        builds.sort(key=lambda item: not item[0].startswith("top_"))
        start, cpu = time.time(), child_cpu()
        broken, secs = build_all(builds, opts.outdir, opts.build_jobs)
        for name, _, _ in builds:
            if name in broken:
                failed.append(f"build {name}")
                print(f"FAIL  build {name}  log {os.path.relpath(os.path.join(opts.outdir, 'logs', f'build_{name}.log'), ROOT)}", flush=True)
            else:
                print(f"BUILT {name}  {secs[name]:.0f} s", flush=True)
        print(f"models built in {time.time() - start:.0f} s, {child_cpu() - cpu:.0f} s of CPU",
              flush=True)
    else:
        for name, _, _ in builds:
            if not os.path.exists(os.path.join(opts.outdir, "obj", name, "sim")):
                failed.append(f"build {name}")
                print(f"FAIL  build {name}  no model to reuse", flush=True)
    if opts.build_only:
        return 1 if failed or opts.no_build else 0
    broken = {name.split()[1] for name in failed}
    runs = [run for run in runs if run[1] not in broken]

    # runs, longest first; a listed run that fails is reported but does not fail the target
    known = {}
    for path in (os.path.join(ROOT, "dv", "tests", "known_failing.txt"),
                 os.path.join(COVER, "known_failing.txt")):
        known.update((row[0], " ".join(row[1:])) for row in read_table(path))
    listed = []
    runs.sort(key=lambda run: (not run[0].startswith("top/large"), not run[0].startswith("top/")))
    run_secs = {}
    start, cpu = time.time(), child_cpu()
    with concurrent.futures.ThreadPoolExecutor(max_workers=opts.jobs) as pool:
        for name, ok, why, secs, log in pool.map(lambda run: run_one(run, opts.outdir, opts.timeout), runs):
            base = name.rsplit("/s", 1)[0]
            note = "  (listed as a known issue, now passes)" if base in known else ""
            run_secs[name] = secs
            if ok:
                print(f"PASS  {name}  {secs:.0f} s{note}", flush=True)
            elif base in known:
                listed.append(name)
                print(f"KNOWN {name}  {secs:.0f} s  {why}  log {os.path.relpath(log, ROOT)}", flush=True)
            else:
                failed.append(name)
                print(f"FAIL  {name}  {secs:.0f} s  {why}  log {os.path.relpath(log, ROOT)}", flush=True)

    print(f"{len(runs)} runs in {time.time() - start:.0f} s, {child_cpu() - cpu:.0f} s of CPU",
          flush=True)

    # merge and figures per build
    exclusions = read_exclusions(opts.exclusions)
    used_all = set()
    report = []
    low = []
    notes = []
    for build in BUILDS:
        dats = [os.path.join(opts.outdir, "dat", run[0].replace("/", "_") + ".dat")
                for run in runs if run[2] == build]
        dats = [path for path in dats if os.path.exists(path)]
        if not dats:
            low.append(f"{build}: no coverage data")
            continue
        merged = os.path.join(opts.outdir, f"{build}.dat")
        proc = subprocess.run(["verilator_coverage", "--write", merged] + dats, cwd=ROOT,
                              capture_output=True, text=True)
        if proc.returncode != 0:
            low.append(f"{build}: merge failed: {proc.stderr.strip()}")
            continue
        annotate = os.path.join(opts.outdir, f"annotate_{build}")
        subprocess.run(["verilator_coverage", "--annotate", annotate, "--annotate-min", "1", merged],
                       cwd=ROOT, capture_output=True, text=True)
        lines, branches, users, used = figures(merged, exclusions)
        used_all |= used
        line_pct = percent(sum(lines.values()), len(lines))
        branch_pct = percent(sum(branches.values()), len(branches))
        user_hit = sum(1 for count in users.values() if count)
        report.append(f"{build}: lines {sum(lines.values())}/{len(lines)} {line_pct:.1f}%, "
                      f"branches {sum(branches.values())}/{len(branches)} {branch_pct:.1f}%, "
                      f"cover points {user_hit}/{len(users)}, {len(dats)} runs")
        with open(os.path.join(opts.outdir, f"{build}_files.txt"), "w") as handle:
            per_file = {}
            for (path, _), hit in lines.items():
                per_file.setdefault(path, [0, 0, 0, 0])
                per_file[path][0] += hit
                per_file[path][1] += 1
            for (path, *_), hit in branches.items():
                per_file.setdefault(path, [0, 0, 0, 0])
                per_file[path][2] += hit
                per_file[path][3] += 1
            for path, (lh, lt, bh, bt) in sorted(per_file.items()):
                handle.write(f"{path:36s} lines {lh:5d}/{lt:5d} {percent(lh, lt):5.1f}%  "
                             f"branches {bh:5d}/{bt:5d} {percent(bh, bt):5.1f}%\n")
        with open(os.path.join(opts.outdir, f"{build}_points.txt"), "w") as handle:
            for (module, name), count in sorted(users.items()):
                handle.write(f"{count:10d}  {module}.{name}\n")
        if line_pct < opts.min or branch_pct < opts.min:
            low.append(f"{build}: below {opts.min:.0f}%")

    # cover points over both builds, with the runs that hit each
    hits = {}
    for run in runs:
        path = os.path.join(opts.outdir, "dat", run[0].replace("/", "_") + ".dat")
        if not os.path.exists(path):
            continue
        for fields, count in parse_points(path):
            if fields.get("page", "").startswith("v_user"):
                entry = hits.setdefault(point_name(fields), [])
                if count and run[0] not in entry:
                    entry.append(run[0])
    with open(os.path.join(opts.outdir, "points.txt"), "w") as handle:
        for (module, name), names in sorted(hits.items()):
            handle.write(f"{module}.{name}  {len(names)}  {' '.join(names)}\n")
    missed = sorted(f"{module}.{name}" for (module, name), names in hits.items() if not names)
    unhit = read_unhit(os.path.join(COVER, "known_unhit.txt"))
    named = {f"{module}.{name}" for module, name in hits}
    for point in sorted(unhit):
        if point in missed:
            notes.append(f"known unhit {point}: {unhit[point]}")
        elif point in named:
            notes.append(f"known unhit {point} is now hit")
        elif not opts.filter:
            low.append(f"known unhit {point} is no cover point")
    missed = [point for point in missed if point not in unhit]
    if missed:
        low.append(f"{len(missed)} cover points hit by no run: {' '.join(missed)}")
    if not hits:
        low.append("no cover point found in the coverage data")

    # a filtered run sees only part of the design, so only a full run checks the list
    stale = sorted(set(exclusions) - used_all) if not opts.filter else []
    for path, number in stale:
        low.append(f"exclusion {path}:{number} matches no point")
    if opts.redundant:
        for name in redundant(runs, opts.outdir, run_secs):
            print(f"redundant {name}  {run_secs[name]:.0f} s")
    for line in report:
        print(line)
    for line in failed:
        print(f"failed: {line}")
    for line in listed:
        print(f"known issue, no coverage data: {line}")
    for line in notes:
        print(line)
    for line in low:
        print(f"coverage: {line}")
    print(f"coverage run took {time.time() - began:.0f} s")
    return 1 if failed or low or not report else 0


if __name__ == "__main__":
    sys.exit(main())
