#!/usr/bin/env python3
"""Reads the layout reports of one block and fails on any violation or unreadable report."""
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
SLACK = re.compile(r"^\s*(-?\d+(?:\.\d+)?)\s+slack \((MET|VIOLATED)\)\s*$")
HEADER = re.compile(r"^corner (\S+) (setup|hold)$")
NETS = re.compile(r"^nets (\d+) routed (\d+)$")
GRID = re.compile(r"^grid (VDD|VSS) (connected|faults: .*)$")
COUNT = re.compile(r"^(max slew|max fanout|max cap|setup|hold) violation count (\d+)$")
NUMBER = r"(-?\d+(?:\.\d+)?)"
LATENCY = re.compile(rf"^latency (\S+) stated {NUMBER} used (-?\d+(?:\.\d+)?|none) median {NUMBER} sinks (\d+)$")
MEASURED = re.compile(rf"^measured (WC|BC) {NUMBER} sinks (\d+)$")
USED = re.compile(rf"^used (\S+) (?:late {NUMBER} early {NUMBER}|none)$")
# steps after the clock tree whose repairs or reports time the ports
LATENCY_STEPS = ("cts", "grt", "route", "final")
# the constraints keep four decimals and the medians are set to two
LATENCY_TOLERANCE = 0.005


class Check:
    def __init__(self):
        self.faults = []
        self.figures = {}
        self.report_latency = {}

    def fail(self, text):
        self.faults.append(text)


def read_text(check, path):
    if not path.is_file():
        check.fail(f"missing report {path}")
        return None
    return path.read_text(errors="replace")


def corner_checks(check, path):
    text = read_text(check, path)
    if text is None:
        return
    section = None
    slacks = {}
    for number, line in enumerate(text.splitlines(), 1):
        header = HEADER.match(line)
        if header:
            section = header.groups()
            slacks[section] = []
            continue
        if "slack (" in line:
            slack = SLACK.match(line)
            if not slack or section is None:
                check.fail(f"{path.name}:{number}: cannot parse '{line.strip()}'")
                continue
            slacks[section].append(float(slack.group(1)))
            continue
        if line.startswith("nets "):
            nets = NETS.match(line)
            if not nets:
                check.fail(f"{path.name}:{number}: cannot parse '{line.strip()}'")
                continue
            connected, routed = int(nets.group(1)), int(nets.group(2))
            check.figures["nets"] = connected
            check.figures["routed nets"] = routed
            if connected == 0 or routed != connected:
                check.fail(f"{connected - routed} of {connected} nets are not routed")
            section = None
            continue
        if line.startswith("latency "):
            latency = LATENCY.match(line)
            if not latency:
                check.fail(f"{path.name}:{number}: cannot parse '{line.strip()}'")
                continue
            corner = latency.group(1)
            stated, used, median = float(latency.group(2)), latency.group(3), float(latency.group(4))
            sinks = int(latency.group(5))
            check.figures[f"latency {corner}"] = (f"stated {stated} used in the report {used} "
                                                  f"routed median {median} of {sinks} sinks")
            check.report_latency[corner] = None if used == "none" else float(used)
            if not sinks:
                check.fail(f"no clock sink measured at corner {corner}")
            section = None
            continue
        if line.startswith("grid "):
            grid = GRID.match(line)
            if not grid:
                check.fail(f"{path.name}:{number}: cannot parse '{line.strip()}'")
            elif grid.group(2) != "connected":
                check.fail(f"power grid {grid.group(1)} {grid.group(2)}")
            else:
                check.figures[f"grid {grid.group(1)}"] = "connected"
            section = None
    for corner in CORNERS:
        for kind in CHECKS:
            values = slacks.get((corner, kind))
            if not values:
                check.fail(f"no {kind} path reported at corner {corner}")
                continue
            worst = min(values)
            check.figures[f"{kind} {corner}"] = worst
            if worst < 0:
                check.fail(f"{kind} slack {worst} ps at corner {corner}")
    for corner in CORNERS:
        if f"latency {corner}" not in check.figures:
            check.fail(f"{path.name} has no tree latency at corner {corner}")
    for name in ("nets", "grid VDD", "grid VSS"):
        if name not in check.figures and not any(name in fault for fault in check.faults):
            check.fail(f"{path.name} has no '{name}' line")


def port_latency(check, path):
    text = read_text(check, path)
    if text is None:
        check.fail("the port latency was not updated after the clock tree")
        return
    measured = {}
    used = {}
    for number, line in enumerate(text.splitlines(), 1):
        found = MEASURED.match(line)
        if found:
            measured[found.group(1)] = float(found.group(2))
            if not int(found.group(3)):
                check.fail(f"no clock sink measured after the tree at corner {found.group(1)}")
            continue
        found = USED.match(line)
        if found:
            step = found.group(1)
            if step in used:
                check.fail(f"{path.name}:{number}: step {step} recorded twice")
            used[step] = None if found.group(2) is None else (float(found.group(2)),
                                                               float(found.group(3)))
            continue
        check.fail(f"{path.name}:{number}: cannot parse '{line.strip()}'")
    for corner in CORNERS:
        if corner not in measured:
            check.fail(f"no median measured after the tree at corner {corner}")
    if len(measured) < len(CORNERS):
        return
    late, early = measured["WC"], measured["BC"]
    check.figures["latency measured after the tree"] = f"WC {late} BC {early}"
    for step in LATENCY_STEPS:
        if step not in used:
            check.fail(f"step {step} recorded no port latency")
        elif used[step] is None:
            check.fail(f"step {step} had no source latency on the virtual clock")
        else:
            step_late, step_early = used[step]
            check.figures[f"latency used by {step}"] = f"late {step_late} early {step_early}"
            if abs(step_late - late) > LATENCY_TOLERANCE or abs(step_early - early) > LATENCY_TOLERANCE:
                check.fail(f"step {step} used late {step_late} and early {step_early} ps, "
                           f"not the measured medians {late} and {early} ps")
    for corner, value in (("WC", late), ("BC", early)):
        reported = check.report_latency.get(corner)
        if reported is None:
            check.fail(f"the final report used no measured latency at corner {corner}")
        elif abs(reported - value) > LATENCY_TOLERANCE:
            check.fail(f"the final report used {reported} ps at corner {corner}, "
                       f"not the measured median {value} ps")


def finish_counts(check, path):
    text = read_text(check, path)
    if text is None:
        return
    found = {}
    for number, line in enumerate(text.splitlines(), 1):
        if "violation count" not in line:
            continue
        count = COUNT.match(line.strip())
        if not count:
            check.fail(f"{path.name}:{number}: cannot parse '{line.strip()}'")
            continue
        found[count.group(1)] = int(count.group(2))
    for name in ("max slew", "max fanout", "max cap", "setup", "hold"):
        if name not in found:
            check.fail(f"{path.name} has no {name} violation count")
        elif found[name]:
            check.fail(f"{found[name]} {name} violations")


def route_drc(check, path):
    text = read_text(check, path)
    if text is None:
        return
    count = 0
    for number, line in enumerate(text.splitlines(), 1):
        if line.startswith("violation type:"):
            count += 1
        elif line.strip() and not re.match(r"^\s+(srcs:|bbox = |comment:|cell:)", line):
            check.fail(f"{path.name}:{number}: cannot parse '{line.strip()}'")
    check.figures["DRC"] = count
    if count:
        check.fail(f"{count} router DRC violations")


def read_json(check, path):
    text = read_text(check, path)
    if text is None:
        return None
    try:
        return json.loads(text)
    except ValueError as err:
        check.fail(f"{path.name}: {err}")
        return None


def route_metrics(check, path):
    data = read_json(check, path)
    if data is None:
        return
    for key, name in (("detailedroute__route__drc_errors", "router DRC violations"),
                      ("detailedroute__antenna__violating__nets", "antenna net violations"),
                      ("detailedroute__antenna__violating__pins", "antenna pin violations")):
        if not isinstance(data.get(key), int):
            check.fail(f"{path.name} has no {key}")
        elif data[key]:
            check.fail(f"{data[key]} {name}")
    if data.get("detailedroute__route__drc_errors") != check.figures.get("DRC"):
        check.fail("the router's DRC count and its report disagree")


def metrics(check, path):
    data = read_json(check, path)
    if data is None:
        return
    for key, name in (("finish__design__instance__count__stdcell", "cells"),
                      ("finish__design__instance__count__macros", "macros"),
                      ("finish__design__instance__area", "area um^2"),
                      ("finish__design__instance__utilization", "utilization")):
        if key not in data:
            check.fail(f"{path.name} has no {key}")
        else:
            check.figures[name] = data[key]
    if data.get("finish__flow__errors__count", 1):
        check.fail("the finish step reported errors")


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: check_reports.py BLOCK_DIR")
    run = Path(sys.argv[1])
    block = run.name
    reports = run / "reports" / "asap7" / block / "base"
    logs = run / "logs" / "asap7" / block / "base"
    check = Check()
    corner_checks(check, reports / "6_checks.rpt")
    port_latency(check, reports / "latency.rpt")
    finish_counts(check, reports / "6_finish.rpt")
    route_drc(check, reports / "5_route_drc.rpt")
    route_metrics(check, logs / "5_2_route.json")
    metrics(check, logs / "6_report.json")
    for name, value in check.figures.items():
        print(f"{block}: {name} {value}")
    for fault in check.faults:
        print(f"{block}: FAIL {fault}")
    print(f"{block}: {'layout checks failed' if check.faults else 'layout checks passed'}")
    return 1 if check.faults else 0


if __name__ == "__main__":
    sys.exit(main())
