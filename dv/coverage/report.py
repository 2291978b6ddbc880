#!/usr/bin/env python3
"""Merge the coverage data of every test and report RTL lines, branches and cover points."""

import argparse
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402

TARGET_PERCENT = 90.0
COVERAGE = ROOT / "dv" / "coverage"
WORK = ROOT / "build" / "coverage"
EXCLUSION_KINDS = ("line", "branch")
INFO_RECORD = re.compile(r"(TN|SF|DA|BRDA|BRF|BRH|LF|LH|FN|FNDA|FNF|FNH):(.*)|end_of_record")
COVER_LABEL = re.compile(r"^\s*(c_\w+)\s*:\s*cover\s+property\b", re.MULTILINE)
# A macro that writes points per call, as in `BVR_COV_COUNT(3) giving c_count_3
MACRO_DEFINE = re.compile(r"^`define\s+(\w+)\((\w+)[^)]*\)((?:.*\\\n)*.*)$", re.MULTILINE)


def shipped_builds(errors):
    """{build name: sorted -G parameters} of the shipped builds in the Makefile."""
    text = (ROOT / "Makefile").read_text()
    names = re.search(r"^BUILDS\s*:=(.*)$", text, re.MULTILINE)
    if not names:
        errors.append("Makefile: no BUILDS line")
        return {}
    builds = {}
    for name in names.group(1).split():
        params = re.search(rf"^PARAMS_{name}\s*:=(.*)$", text, re.MULTILINE)
        if params is None:
            errors.append(f"Makefile: no PARAMS_{name} line")
            continue
        builds[name] = tuple(sorted(f"-G{value}" for value in params.group(1).split()))
    return builds


def data_files(errors, with_failed=False):
    """Coverage data file of every passing test of a coverage build. Only a test that
    passed counts, and one that did not is an error unless it is a known issue.
    With with_failed the data of failed tests is merged too, the errors stay."""
    _, tests = run_tests.parse_tests(ROOT, errors, coverage=True)
    tests = [test for test in tests if test.build.coverage]
    if not tests:
        errors.append("no test found")
    found, per_build, shipped_seen = [], defaultdict(int), set()
    for test in tests:
        outdir = ROOT / "build" / "tests" / "out" / test.area / test.name
        data = outdir / run_tests.COVERAGE_FILE
        result = run_tests.read_result(outdir)
        if result is None:
            problem = "did not run to a verdict in the last run"
        elif result[0] != "pass":
            problem = f"failed ({result[1]}), its data is left out"
        elif not data.is_file():
            problem = f"passed without its data file {data.relative_to(ROOT)}"
        else:
            found.append(data)
            per_build[f"{test.area} {test.build.directory.name}"] += 1
            if test.area == "top":
                shipped_seen.add(test.build.params)
            continue
        if with_failed and result is not None and data.is_file():
            found.append(data)
            per_build[f"{test.area} {test.build.directory.name}"] += 1
            problem = f"failed ({result[1]}), its data is merged on request"
        if test.known_issue:
            print(f"known-issue test {test.full_name} {problem}")
        else:
            errors.append(f"test {test.full_name} {problem}")

    for name, params in shipped_builds(errors).items():
        if params not in shipped_seen:
            errors.append(f"no passing top-level test of shipped build {name} gave coverage data")
    return found, per_build


def merge(files, errors):
    WORK.mkdir(parents=True, exist_ok=True)
    merged, info = WORK / "merged.dat", WORK / "merged.info"
    listing = WORK / "inputs.txt"
    listing.write_text("".join(f"{path}\n" for path in files))
    for target in (merged, info):
        target.unlink(missing_ok=True)

    # Chunks keep the command line short, each is merged into the running total
    chunk = 200
    for start in range(0, len(files), chunk):
        inputs = [str(path) for path in files[start:start + chunk]]
        if merged.is_file():
            inputs.insert(0, str(merged))
        step = subprocess.run(
            ["verilator_coverage", "--write", str(merged) + ".part", *inputs],
            capture_output=True, text=True,
        )
        if step.returncode != 0:
            errors.append(f"verilator_coverage --write failed: {step.stderr.strip()}")
            return None, None
        Path(str(merged) + ".part").replace(merged)
    step = subprocess.run(
        ["verilator_coverage", "--write-info", str(info), str(merged)],
        capture_output=True, text=True,
    )
    if step.returncode != 0 or not info.is_file():
        errors.append(f"verilator_coverage --write-info failed: {step.stderr.strip()}")
        return None, None
    return merged, info


def read_info(info, errors):
    """{file: {"lines": {line: count}, "branches": {(line, block, name): count}}}, RTL only."""
    records = {}
    current = None
    for number, raw in enumerate(info.read_text().splitlines(), 1):
        match = INFO_RECORD.fullmatch(raw.strip())
        if not match:
            errors.append(f"{info.name}:{number}: cannot parse '{raw.strip()}'")
            continue
        kind, value = match.group(1), match.group(2)
        if kind == "SF":
            current = records.setdefault(value, {"lines": {}, "branches": {}})
        elif kind == "DA":
            line, count = value.split(",")[:2]
            current["lines"][int(line)] = current["lines"].get(int(line), 0) + int(count)
        elif kind == "BRDA":
            line, block, name, count = value.split(",", 3)
            key = (int(line), block, name)
            hits = 0 if count == "-" else int(count)
            current["branches"][key] = current["branches"].get(key, 0) + hits
    return {name: record for name, record in records.items() if name.startswith("rtl/")}


def read_exclusions(path, errors):
    rows = []
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        if not raw.strip() or raw.startswith("#"):
            continue
        fields = raw.split("\t")
        kind = fields[1].split(":", 1)[0] if len(fields) > 1 else ""
        if len(fields) != 4 or kind not in EXCLUSION_KINDS or not fields[3].strip():
            errors.append(f"{path.name}:{number}: expected FILE, KIND, LINE TEXT and REASON")
            continue
        rows.append({"where": f"{path.name}:{number}", "file": fields[0], "kind": fields[1],
                     "text": fields[2].strip(), "reason": fields[3].strip(), "used": 0})
    return rows


def apply_exclusions(records, rows, errors):
    """Drop the excluded points, every row must match at least one."""
    for row in rows:
        source = ROOT / row["file"]
        if not source.is_file():
            errors.append(f"{row['where']}: {row['file']} not found")
            continue
        text = source.read_text().splitlines()
        numbers = {i for i, line in enumerate(text, 1) if line.strip() == row["text"]}
        record = records.get(row["file"], {"lines": {}, "branches": {}})
        branch_name = row["kind"].partition(":")[2]
        if row["kind"] == "line":
            for number in numbers & set(record["lines"]):
                del record["lines"][number]
                row["used"] += 1
        for key in [key for key in record["branches"] if key[0] in numbers]:
            if row["kind"] == "line" or branch_name in ("", key[2]):
                del record["branches"][key]
                row["used"] += 1
        if not row["used"]:
            errors.append(f"{row['where']}: matches no coverage point in {row['file']}")


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def line_report(records, uncovered_limit):
    print(f"{'RTL file':28} {'lines':>15} {'branches':>17}")
    totals = [0, 0, 0, 0]
    for name in sorted(records):
        lines, branches = records[name]["lines"], records[name]["branches"]
        line_hit = sum(count > 0 for count in lines.values())
        branch_hit = sum(count > 0 for count in branches.values())
        totals = [a + b for a, b in zip(totals, (line_hit, len(lines), branch_hit, len(branches)))]
        print(f"{Path(name).name:28} {line_hit:5}/{len(lines):<5} {percent(line_hit, len(lines)):5.1f} %"
              f" {branch_hit:5}/{len(branches):<5} {percent(branch_hit, len(branches)):5.1f} %")
    line_percent, branch_percent = percent(totals[0], totals[1]), percent(totals[2], totals[3])
    print(f"{'total':28} {totals[0]:5}/{totals[1]:<5} {line_percent:5.1f} %"
          f" {totals[2]:5}/{totals[3]:<5} {branch_percent:5.1f} %")

    if uncovered_limit:
        for name in sorted(records):
            lines = sorted(n for n, count in records[name]["lines"].items() if count == 0)
            branches = sorted(k for k, count in records[name]["branches"].items() if count == 0)
            if lines or branches:
                shown = ", ".join(str(n) for n in lines[:uncovered_limit])
                more = " ..." if len(lines) > uncovered_limit else ""
                print(f"uncovered in {name}: lines {shown or '-'}{more}")
                shown = ", ".join(f"{n} {b}" for n, _, b in branches[:uncovered_limit])
                more = " ..." if len(branches) > uncovered_limit else ""
                print(f"    branches {shown or '-'}{more}")
    return line_percent, branch_percent, totals


def expected_points(source):
    """Labels of the cover properties of a bind module, those written through a macro too."""
    text = source.read_text()
    labels = set(COVER_LABEL.findall(text))
    for macro, argument, body in MACRO_DEFINE.findall(text):
        for prefix in re.findall(rf"\b(c_\w*?)``{argument}\b", body):
            for call in re.findall(rf"`{macro}\((\w+)", text):
                labels.add(prefix + call)
    return labels


def cover_points(merged, errors):
    """{(module, point): count} of the cover properties of the bind modules."""
    expected = {}
    for source in sorted(COVERAGE.glob("bvr_cov_*.sv")):
        for label in expected_points(source):
            expected[(source.stem, label)] = source

    counts = defaultdict(int)
    for number, raw in enumerate(merged.read_text(errors="replace").splitlines(), 1):
        if raw.startswith("#") or not raw.strip():
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", raw)
        if not match:
            errors.append(f"{merged.name}:{number}: cannot parse")
            continue
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        page = fields.get("page", "")
        if not page.startswith("v_user/bvr_cov_"):
            continue
        # A parameterized module carries its parameters after a double underscore
        module = page.split("/", 1)[1].split("__", 1)[0]
        counts[(module, fields.get("o", ""))] += int(match.group(2))

    for key in expected:
        if key not in counts:
            errors.append(f"cover point {key[0]}.{key[1]} is not in the coverage data")
    for key in counts:
        if key not in expected:
            errors.append(f"cover point {key[0]}.{key[1]} is not found in its source")
    return counts


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--uncovered", type=int, default=40,
                        help="uncovered lines and branches listed per file, 0 for none")
    parser.add_argument("--with-failed", action="store_true",
                        help="merge the data of failed tests too, to see what they reach "
                             "(the report still fails on them)")
    args = parser.parse_args()

    errors = []
    files, per_build = data_files(errors, args.with_failed)
    print(f"{len(files)} coverage data files")
    for build, count in sorted(per_build.items()):
        print(f"  {build}: {count} tests")

    try:
        merged, info = merge(files, errors) if files else (None, None)
    except OSError as error:
        errors.append(f"cannot run verilator_coverage: {error}")
        merged, info = None, None
    status = 0
    if info:
        records = read_info(info, errors)
        if not records:
            errors.append("no RTL file in the coverage data")
        exclusions = read_exclusions(COVERAGE / "exclusions.txt", errors)
        apply_exclusions(records, exclusions, errors)
        print(f"{sum(row['used'] for row in exclusions)} points excluded by "
              f"{len(exclusions)} rows of exclusions.txt")
        line_percent, branch_percent, _ = line_report(records, args.uncovered)
        for what, value in (("line", line_percent), ("branch", branch_percent)):
            if value < TARGET_PERCENT:
                print(f"{what} coverage {value:.1f} % is below {TARGET_PERCENT:.0f} %")
                status = 1

        counts = cover_points(merged, errors)
        zero = sorted(key for key, count in counts.items() if count == 0)
        print(f"{'cover point':60} {'count':>10}")
        for (module, point), count in sorted(counts.items()):
            print(f"{module[len('bvr_cov_'):] + '.' + point:60} {count:10}")
        print(f"cover points: {len(counts) - len(zero)} hit, {len(zero)} never hit")
        if zero:
            status = 1

    for error in errors:
        print(f"ERROR {error}")
    verdict = "FAILED" if status or errors else "PASSED"
    print(f"coverage {verdict}")
    return 1 if status or errors else 0


if __name__ == "__main__":
    sys.exit(main())
