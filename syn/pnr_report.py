#!/usr/bin/env python3
"""Sign-off figures of the routed block, with a verdict."""

import json
import os
import re
import subprocess
import sys
from pathlib import Path

SLACKS = [(check, corner) for corner in ("WC", "BC") for check in ("setup", "hold")]


def fail(message):
    print(f"FAIL {message}")
    print("pnr FAILED")
    sys.exit(1)


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: pnr_report.py WORK_HOME DESIGN")
    work, design = Path(sys.argv[1]), sys.argv[2]
    results = work / "results/asap7" / design / "base"
    logs = work / "logs/asap7" / design / "base"
    reports = work / "reports/asap7" / design / "base"
    for path in (results / "6_final.odb", results / "6_final.spef", results / "6_final.sdc",
                 results / "6_final.gds", results / "6_final.v",
                 logs / "5_2_route.json", reports / "5_route_drc.rpt"):
        if not path.is_file():
            fail(f"no {path}")

    # Router DRC count from the metrics, which the violation list must agree with
    route = json.loads((logs / "5_2_route.json").read_text())
    if "detailedroute__route__drc_errors" not in route:
        fail("no DRC count in 5_2_route.json")
    drc = int(route["detailedroute__route__drc_errors"])
    listed = sum(1 for line in (reports / "5_route_drc.rpt").read_text().splitlines()
                 if line.startswith("violation type"))
    if listed != drc:
        fail(f"{drc} DRC errors in the metrics but {listed} in 5_route_drc.rpt")

    script = Path(__file__).with_name("pnr_report.tcl")
    log = work / "pnr_report.log"
    try:
        run = subprocess.run(["openroad", "-no_splash", "-exit", str(script)],
                             env=dict(os.environ, RESULTS_DIR=str(results)),
                             capture_output=True, text=True, timeout=1800)
    except subprocess.TimeoutExpired:
        fail("openroad timed out after 30 minutes")
    log.write_text(run.stdout + run.stderr)
    if run.returncode != 0:
        fail(f"openroad exited with {run.returncode}, see {log}")

    figures = {}
    section = None
    for line in run.stdout.splitlines():
        if match := re.fullmatch(r"(cells|unrouted) (\d+)", line):
            figures[match[1]] = int(match[2])
        elif match := re.fullmatch(r"(area|core_area) ([\d.]+)", line):
            figures[match[1]] = float(match[2])
        elif match := re.fullmatch(r"== (setup|hold) (WC|BC)", line):
            section = (match[1], match[2])
        elif section and (match := re.search(r"(-?[\d.]+) \((MET|VIOLATED)\)$", line)):
            slack = float(match[1])
            figures[section] = min(slack, figures.get(section, slack))
    missing = [name for name in ("cells", "area", "core_area", "unrouted") if name not in figures]
    missing += [f"{check} slack at {corner}" for check, corner in SLACKS if (check, corner) not in figures]
    if missing:
        fail(f"no {', '.join(missing)} in {log}")

    print(f"cells {figures['cells']}")
    print(f"standard-cell area {figures['area']:.1f} um2, core {figures['core_area']:.1f} um2, "
          f"utilization {100 * figures['area'] / figures['core_area']:.1f} %")
    for check, corner in SLACKS:
        print(f"worst {check} slack at {corner} {figures[(check, corner)]:.1f} ps")
    print(f"router DRC violations {drc}, unrouted nets {figures['unrouted']}")

    failures = [f"{check} slack {figures[(check, corner)]:.1f} ps at {corner}, see {log}"
                for check, corner in SLACKS if figures[(check, corner)] < 0]
    if drc:
        failures.append(f"{drc} router DRC violations")
    if figures["unrouted"]:
        failures.append(f"{figures['unrouted']} unrouted nets")
    for failure in failures:
        print(f"FAIL {failure}")
    print("pnr " + ("FAILED" if failures else "passed"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
