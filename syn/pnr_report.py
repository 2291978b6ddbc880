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


def fail(unit, message):
    print(f"FAIL {unit}: {message}")
    return None


def read_unit(work, unit):
    results = work / "results/asap7" / unit / "base"
    logs = work / "logs/asap7" / unit / "base"
    reports = work / "reports/asap7" / unit / "base"
    for path in (results / "6_final.odb", results / "6_final.spef", results / "6_final.sdc",
                 logs / "5_2_route.json", reports / "5_route_drc.rpt"):
        if not path.is_file():
            return fail(unit, f"missing {path}")

    # Router DRC count from the metrics, and the violation list must agree
    route = json.loads((logs / "5_2_route.json").read_text())
    if "detailedroute__route__drc_errors" not in route:
        return fail(unit, "no DRC count in 5_2_route.json")
    drc = int(route["detailedroute__route__drc_errors"])
    listed = sum(1 for line in (reports / "5_route_drc.rpt").read_text().splitlines()
                 if line.startswith("violation type"))
    if listed != drc:
        return fail(unit, f"{drc} DRC errors in the metrics but {listed} in 5_route_drc.rpt")

    env = dict(os.environ, RESULTS_DIR=str(results))
    run = subprocess.run(["openroad", "-no_splash", "-exit", str(Path(__file__).with_name("pnr_report.tcl"))],
                         env=env, capture_output=True, text=True, timeout=1800)
    (work / "pnr_report.log").write_text(run.stdout + run.stderr)
    if run.returncode != 0:
        return fail(unit, f"openroad exited with {run.returncode}, see {work / 'pnr_report.log'}")

    figures = {"drc": drc}
    section = None
    for line in run.stdout.splitlines():
        if match := re.fullmatch(r"(cells|unrouted) (\d+)", line):
            figures[match[1]] = int(match[2])
        elif match := re.fullmatch(r"area ([\d.]+)", line):
            figures["area"] = float(match[1])
        elif match := re.fullmatch(r"== (setup|hold) (WC|BC)", line):
            section = (match[1], match[2])
        elif section and (match := re.search(r"(-?[\d.]+) \((MET|VIOLATED)\)$", line)):
            slack = float(match[1])
            figures[section] = min(slack, figures.get(section, slack))
    wanted = ["cells", "area", "unrouted"] + [(c, k) for k in CORNERS for c in CHECKS]
    missing = [str(name) for name in wanted if name not in figures]
    if missing:
        return fail(unit, f"no figure for {', '.join(missing)} in {work / 'pnr_report.log'}")
    return figures


def main():
    build = Path(sys.argv[1])
    units = sys.argv[2:]
    header = f"{'unit':22} {'cells':>7} {'area um2':>9}"
    header += "".join(f" {c + ' ' + k:>9}" for k in CORNERS for c in CHECKS)
    header += f" {'DRC':>4} {'unrouted':>8}"
    print(header)

    status = 0
    for unit in units:
        figures = read_unit(build / unit, unit)
        if figures is None:
            status = 1
            continue
        row = f"{unit:22} {figures['cells']:7d} {figures['area']:9.1f}"
        row += "".join(f" {figures[(c, k)]:9.1f}" for k in CORNERS for c in CHECKS)
        row += f" {figures['drc']:4d} {figures['unrouted']:8d}"
        print(row)
        errors = [f"{c} slack at {k}" for k in CORNERS for c in CHECKS if figures[(c, k)] < 0]
        errors += ["router DRC violations"] if figures["drc"] else []
        errors += ["unrouted nets"] if figures["unrouted"] else []
        if errors:
            print(f"FAIL {unit}: {', '.join(errors)}")
            status = 1

    print("pnr " + ("FAILED" if status else "passed") + f" for {len(units)} units")
    return status


if __name__ == "__main__":
    sys.exit(main())
