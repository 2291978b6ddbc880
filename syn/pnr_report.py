#!/usr/bin/env python3
"""Sign-off figures of the routed units, with a verdict."""

import json
import os
import re
import subprocess
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
SLACKS = [(check, corner) for corner in CORNERS for check in CHECKS]


class Missing(Exception):
    pass


def read_path(lines):
    """Start, end, slack and cell count of one path in full format."""
    start = end = slack = None
    instances = []
    for line in lines:
        if match := re.match(r"Startpoint: (\S+)", line):
            start = match[1]
        elif match := re.match(r"Endpoint: (\S+)", line):
            end = match[1]
        elif match := re.search(r"(-?[\d.]+)\s+slack \((MET|VIOLATED)\)", line):
            slack = float(match[1])
        elif slack is None and (match := re.search(r"[v^] (\S+)/[^/\s]+ \(\w+\)$", line)):
            if match[1] not in instances:
                instances.append(match[1])
    if start is None or end is None or slack is None:
        return None
    return {"start": start, "end": end, "slack": slack, "cells": len(instances)}


def worst_path(lines):
    """The path with the least slack of a report that holds one per path group."""
    starts = [n for n, line in enumerate(lines) if line.startswith("Startpoint:")]
    paths = [read_path(lines[begin:end]) for begin, end in zip(starts, starts[1:] + [len(lines)])]
    if not paths or None in paths:
        return None
    return min(paths, key=lambda path: path["slack"])


def run_sta(work, results):
    env = dict(os.environ, RESULTS_DIR=str(results))
    script = Path(__file__).with_name("pnr_report.tcl")
    log = work / "pnr_report.log"
    try:
        run = subprocess.run(["openroad", "-no_splash", "-exit", str(script)],
                             env=env, capture_output=True, text=True, timeout=1800)
    except subprocess.TimeoutExpired:
        raise Missing("openroad timed out after 30 minutes")
    log.write_text(run.stdout + run.stderr)
    if run.returncode != 0:
        raise Missing(f"openroad exited with {run.returncode}, see {log}")
    return run.stdout.splitlines(), log


def read_unit(work, unit):
    results = work / "results/asap7" / unit / "base"
    logs = work / "logs/asap7" / unit / "base"
    reports = work / "reports/asap7" / unit / "base"
    for path in (results / "6_final.odb", results / "6_final.spef", results / "6_final.sdc",
                 logs / "5_2_route.json", reports / "5_route_drc.rpt"):
        if not path.is_file():
            raise Missing(f"no {path}")

    # Router DRC count from the metrics, which the violation list must agree with
    route = json.loads((logs / "5_2_route.json").read_text())
    if "detailedroute__route__drc_errors" not in route:
        raise Missing("no DRC count in 5_2_route.json")
    figures = {"drc": int(route["detailedroute__route__drc_errors"])}
    listed = sum(1 for line in (reports / "5_route_drc.rpt").read_text().splitlines()
                 if line.startswith("violation type"))
    if listed != figures["drc"]:
        raise Missing(f"{figures['drc']} DRC errors in the metrics but {listed} in 5_route_drc.rpt")

    lines, log = run_sta(work, results)
    section = None
    body = []
    for line in lines:
        if match := re.fullmatch(r"(cells|unrouted) (\d+)", line):
            figures[match[1]] = int(match[2])
        elif match := re.fullmatch(r"area ([\d.]+)", line):
            figures["area"] = float(match[1])
        elif match := re.fullmatch(r"== (setup|hold) (WC|BC)( path)?", line):
            section = (match[1], match[2], bool(match[3]))
            body = []
        elif line == "== end" and section:
            path = worst_path(body)
            if path:
                figures[("path",) + section[:2]] = path
            section = None
        elif section and section[2]:
            body.append(line)
        elif section and (match := re.search(r"(-?[\d.]+) \((MET|VIOLATED)\)$", line)):
            slack = float(match[1])
            figures[section[:2]] = min(slack, figures.get(section[:2], slack))

    missing = [name for name in ["cells", "area", "unrouted"] if name not in figures]
    missing += [f"{check} slack at {corner}" for check, corner in SLACKS
                if (check, corner) not in figures]
    missing += [f"worst {check} path at {corner}" for check, corner in SLACKS
                if figures.get((check, corner), 0) < 0 and ("path", check, corner) not in figures]
    if missing:
        raise Missing(f"no {', '.join(missing)} in {log}")
    return figures


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: pnr_report.py PNR_BUILD UNIT...")
    build = Path(sys.argv[1])
    units = sys.argv[2:]

    header = f"{'unit':20} {'cells':>7} {'area um2':>9}"
    header += "".join(f" {check + ' ' + corner:>9}" for check, corner in SLACKS)
    header += f" {'DRC':>5} {'unrouted':>8}"
    print(header)

    failures = []
    for unit in units:
        try:
            figures = read_unit(build / unit, unit)
        except Missing as error:
            print(f"{unit:20} {'-':>7} {'-':>9}" + f" {'-':>9}" * len(SLACKS) + f" {'-':>5} {'-':>8}")
            failures.append(f"{unit}: {error}")
            continue

        row = f"{unit:20} {figures['cells']:7d} {figures['area']:9.1f}"
        row += "".join(f" {figures[slack]:9.1f}" for slack in SLACKS)
        row += f" {figures['drc']:5d} {figures['unrouted']:8d}"
        print(row)

        for check, corner in SLACKS:
            if figures[(check, corner)] < 0:
                path = figures[("path", check, corner)]
                failures.append(f"{unit}: {check} slack {path['slack']:.1f} ps at {corner} from "
                                f"{path['start']} to {path['end']}, {path['cells']} cells from start to end")
        if figures["drc"]:
            failures.append(f"{unit}: {figures['drc']} router DRC violations")
        if figures["unrouted"]:
            failures.append(f"{unit}: {figures['unrouted']} unrouted nets")

    for failure in failures:
        print(f"FAIL {failure}")
    print("pnr " + ("FAILED" if failures else "passed") + f" for {len(units)} units")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
