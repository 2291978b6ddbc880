#!/usr/bin/env python3
"""Run the mutants of the units in the CI set against their tests."""

import argparse
import os
import re
import shutil
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402
MUTANTS = ROOT / "dv" / "mutants"
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "waiver"]
MAX_WAIVERS = 2
EQUIVALENT = "equivalent"


def read_rows(table):
    rows = []
    for number, raw in enumerate(table.read_text().splitlines(), 1):
        if raw.startswith("#") or not raw.strip() or raw.startswith("id\t"):
            continue
        fields = raw.split("\t")
        if len(fields) != len(COLUMNS) or not fields[3].isdigit():
            raise ValueError(f"{table.name}:{number}: expected {len(COLUMNS)} tab-separated fields")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def read_units(listing):
    return {
        line.split("#", 1)[0].strip()
        for line in listing.read_text().splitlines()
        if line.split("#", 1)[0].strip()
    }


def uncommitted(table):
    """True when git tracks the tree and the table differs from HEAD or is not tracked."""
    try:
        status = subprocess.run(
            ["git", "status", "--porcelain", "--", str(table)],
            cwd=ROOT,
            capture_output=True,
            text=True,
        )
    except OSError:
        return False
    return status.returncode == 0 and status.stdout.strip() != ""


def test_filter(test):
    area, _, name = test.partition("/")
    if name in ("", "*"):
        return f"^{re.escape(area)}/"
    return f"^{re.escape(area)}/{re.escape(name)}$"


def copy_tree(target):
    if target.exists():
        shutil.rmtree(target)
    ignore = shutil.ignore_patterns("__pycache__", "*.pyc")
    shutil.copytree(ROOT / "rtl", target / "rtl", ignore=ignore)
    shutil.copytree(ROOT / "dv", target / "dv", ignore=ignore)
    # The register header test compares against the committed header
    shutil.copytree(ROOT / "include", target / "include", ignore=ignore)


def suite(copy, pattern, errors=None, coverage=True):
    """Builds and tests of a copy whose names match the pattern."""
    builds, tests = run_tests.parse_tests(copy, [] if errors is None else errors, coverage)
    regex = re.compile(pattern)
    tests = [test for test in tests if regex.search(test.full_name)]
    builds = [build for build in builds if any(test.build is build for test in tests)]
    for test in tests:
        test.outdir = copy / "build" / "tests" / "out" / test.area / test.name
    return builds, tests


def results(tests, pattern):
    """{name: result} of the tests that match the pattern and ran, known issues left out."""
    regex = re.compile(pattern)
    return {
        name: result
        for name, result in run_tests.results_of(tests).items()
        if regex.search(name) and not result["known_issue"] and result["status"] != "skipped"
    }


def no_data(result):
    """A test that passed its checks and failed only for a missing coverage data file."""
    return result["reason"].startswith(run_tests.NO_DATA)


def prune_copy(build):
    """Keep only the log of a finished build in a copy, the objects take a lot of space."""
    if build.root == ROOT or not build.directory.is_dir():
        return
    for item in build.directory.iterdir():
        if item.name != "build.log":
            shutil.rmtree(item) if item.is_dir() else item.unlink()


def prove_equivalent(row, copy):
    """Prove the mutated unit equal to the original with eqy, True only on a proof."""
    sources = [
        line.strip()
        for line in (ROOT / "rtl" / "bvr.f").read_text().splitlines()
        if line.strip().endswith(".sv") and not line.strip().endswith("bvr_top.sv")
    ]

    def read(tree):
        files = " ".join(str(tree / source) for source in sources)
        return f"read_slang -D SYNTHESIS -I{tree / 'rtl'} {files} --top {row['unit']}\nprep -top {row['unit']}\n"

    config = copy / "equivalence.eqy"
    config.write_text(
        f"[gold]\n{read(ROOT)}\n[gate]\n{read(copy)}\n[strategy sat]\nuse sat\ndepth 5\n"
    )
    with open(copy / "equivalence.log", "w") as log:
        proof = subprocess.run(
            ["eqy", "-f", str(config)], stdout=log, stderr=subprocess.STDOUT, cwd=copy
        )
    return proof.returncode == 0


def baseline(test, tests):
    found = results(tests, test_filter(test))
    if not found:
        return f"no test of {test} ran"
    failing = [name for name, result in found.items() if result["status"] != "pass"]
    if failing:
        return f"fails without a mutant: {', '.join(failing)}"
    return ""


def plant(row, copy):
    """Apply the mutant to its copy, return an error or an empty string."""
    copy_tree(copy)
    target = copy / row["file"]
    if not target.is_file():
        return f"{row['file']} is gone"
    lines = target.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        moved = [str(i) for i, line in enumerate(lines, 1) if line.strip() == row["old"]]
        where = f", now at line {', '.join(moved)}" if moved else ""
        return f"old text not on line {number}{where}"
    lines[number - 1] = lines[number - 1].replace(row["old"], row["new"], 1)
    target.write_text("".join(lines))
    return ""


def judge(row, copy, found, proofs):
    if not found:
        return "error", f"no test of {row['test']} ran"
    if not all(result["build_ok"] for result in found.values()):
        return "error", "mutant does not build"
    caught = [
        n for n, r in found.items() if r["status"] != "pass" and not r["timed_out"] and not no_data(r)
    ]
    if caught:
        return "killed", caught[0]
    timed_out = [n for n, r in found.items() if r["timed_out"]]
    if timed_out:
        return "error", f"wall-clock time-out in {timed_out[0]}"
    unjudged = [n for n, r in found.items() if no_data(r)]
    if unjudged:
        return "error", f"{unjudged[0]} passed without its coverage data"
    if row["waiver"].startswith(EQUIVALENT):
        proof = proofs[row["id"]] if row["id"] in proofs else prove_equivalent(row, copy)
        if proof:
            return "equivalent", f"passed all {len(found)}, eqy proof holds"
        return "survived", f"passed all {len(found)}, eqy proof failed"
    return "survived", f"passed all {len(found)}"


def select(args):
    """Mutant rows to run, or an error."""
    for path in (args.table, args.units):
        if not path.is_file():
            return [], 0, f"{path} not found"
    if uncommitted(args.table):
        return [], 0, f"{args.table.name} has changes that are not committed, commit it before a run"
    try:
        rows = read_rows(args.table)
    except ValueError as error:
        return [], 0, str(error)

    waived = [row for row in rows if row["waiver"] != "-" and not row["waiver"].startswith(EQUIVALENT)]
    if len(waived) > MAX_WAIVERS:
        return [], 0, f"{len(waived)} waived rows, at most {MAX_WAIVERS} are allowed"

    units = read_units(args.units)
    selected = [row for row in rows if row["unit"] in units]
    if args.only:
        wanted = set(args.only.split(","))
        selected = [row for row in selected if row["id"] in wanted]
    return selected, len(rows), ""


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("-j", "--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--table", type=Path, default=MUTANTS / "mutants.tsv")
    parser.add_argument("--units", type=Path, default=MUTANTS / "ci_units.txt")
    parser.add_argument("--only", help="run only these mutant ids, comma separated")
    parser.add_argument(
        "--with-tests",
        action="store_true",
        help="also run every test in the same queue, its results serve as the baselines",
    )
    args = parser.parse_args()

    selected, table_rows, mutant_error = select(args)
    if mutant_error:
        print(f"ERROR {mutant_error}")
        if not args.with_tests:
            return 1
    elif not selected:
        print(f"no unit in the CI set has a mutant, none run ({table_rows} rows in the table)")
        if not args.with_tests:
            return 0

    work = ROOT / "build" / "mutants"
    work.mkdir(parents=True, exist_ok=True)
    outcome = {}
    builds, tests = [], []

    # The whole test suite, whose results are also the baselines, or one
    # baseline copy per area with only the catching tests
    catching = sorted({row["test"] for row in selected})
    suite_errors = []
    if args.with_tests:
        root_builds, root_tests = suite(ROOT, "", suite_errors)
        for error in suite_errors:
            print(f"ERROR {error}")
        if not root_tests:
            suite_errors.append("no test found")
            print("ERROR no test found")
        builds += root_builds
        tests += root_tests
        baseline_tests = root_tests
    else:
        baseline_tests = []
        for area in sorted({test.partition("/")[0] for test in catching}):
            copy = work / f"baseline_{area}"
            copy_tree(copy)
            pattern = "|".join(test_filter(test) for test in catching if test.startswith(area + "/"))
            suite_builds, suite_tests = suite(copy, pattern)
            builds += suite_builds
            tests += suite_tests
            baseline_tests += suite_tests

    # One copy per mutant, built and run in the same queue
    mutant_tests = {}
    for row in selected:
        copy = work / row["id"]
        error = plant(row, copy)
        if error:
            outcome[row["id"]] = ("error", error)
            continue
        suite_builds, suite_tests = suite(copy, test_filter(row["test"]))
        builds += suite_builds
        tests += suite_tests
        mutant_tests[row["id"]] = suite_tests

    # The copies are built like the working tree, coverage included, and each
    # waits for the unchanged build of its area, so that only the files the
    # mutant changes are compiled and the rest come from the cache
    unchanged = {}
    for build in builds:
        if build.root == ROOT or build.root.name.startswith("baseline_"):
            unchanged.setdefault((build.area, build.params, build.coverage), build)
    for build in builds:
        if build.root.parent == work and not build.root.name.startswith("baseline_"):
            build.leader = unchanged.get((build.area, build.params, build.coverage))

    quiet = {id(test) for suite_tests in mutant_tests.values() for test in suite_tests}
    if not args.with_tests:
        quiet |= {id(test) for test in baseline_tests}

    # Once a test has killed a mutant, its other tests are called off
    siblings = {id(test): suite_tests for suite_tests in mutant_tests.values() for test in suite_tests}

    def kills(test):
        result = run_tests.results_of([test])[test.full_name]
        return (
            result["status"] == "fail"
            and not result["known_issue"]
            and not result["timed_out"]
            and not no_data(result)
        )

    def cancel(test):
        return any(kills(other) for other in siblings.get(id(test), ()) if other is not test)

    # A proof starts as soon as its mutant has survived, not after the queue
    proofs = {}
    proof_lock = threading.Lock()
    rows = {work / row["id"]: row for row in selected if row["id"] in mutant_tests}

    def finished(build):
        prune_copy(build)
        row = rows.get(build.root)
        if row is None or not row["waiver"].startswith(EQUIVALENT):
            return
        found = results(mutant_tests[row["id"]], test_filter(row["test"]))
        if not found or any(result["status"] != "pass" for result in found.values()):
            return
        with proof_lock:
            if row["id"] in proofs:
                return
            proofs[row["id"]] = None
        proofs[row["id"]] = prove_equivalent(row, build.root)

    objcache = run_tests.use_ccache(ROOT / "build" / "ccache")
    runner = run_tests.Runner(
        tests, builds, args.jobs, objcache, lambda test: id(test) in quiet, finished, cancel
    )
    started = time.monotonic()
    errors = runner.run() if builds else []
    for error in errors:
        print(f"ERROR runner: {error}")
    for test in tests:
        if test.status == "not run":
            test.status, test.reason = "fail", "never ran"
            if id(test) not in quiet:
                run_tests.report(test)

    checks = {test: baseline(test, baseline_tests) for test in catching}
    for row in selected:
        if row["id"] in outcome:
            continue
        if checks[row["test"]]:
            outcome[row["id"]] = ("error", checks[row["test"]])
        else:
            found = results(mutant_tests[row["id"]], test_filter(row["test"]))
            ready = {key: value for key, value in proofs.items() if value is not None}
            outcome[row["id"]] = judge(row, work / row["id"], found, ready)

    status = 0
    if args.with_tests:
        run_tests.print_usage(started, args.jobs)
        status = run_tests.summary(root_tests, root_builds, suite_errors + errors)
        if mutant_error:
            return 1
        if not selected:
            return status
    elif errors:
        status = 1

    counts = {"killed": 0, "equivalent": 0, "survived": 0, "waived": 0, "error": 0}
    print(f"{'id':5} {'unit':18} {'class':8} {'result':9} {'test':26} detail")
    for row in selected:
        result, detail = outcome[row["id"]]
        if result == "survived" and row["waiver"] != "-" and not row["waiver"].startswith(EQUIVALENT):
            result, detail = "waived", row["waiver"]
        counts[result] += 1
        print(f"{row['id']:5} {row['unit']:18} {row['class']:8} {result:9} {row['test']:26} {detail}")

    print(
        f"mutants: {counts['killed']} killed, {counts['equivalent']} proved equivalent, "
        f"{counts['survived']} survived, "
        f"{counts['waived']} waived, {counts['error']} errors, "
        f"{len(selected)} run of {table_rows} in the table"
    )
    return 1 if status or counts["survived"] or counts["error"] else 0


if __name__ == "__main__":
    sys.exit(main())
