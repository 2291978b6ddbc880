#!/usr/bin/env python3
"""Run the mutants of the units in the CI set against their tests."""

import argparse
import concurrent.futures
import json
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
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


def run_tests(copy, test):
    """Run the test in a copy, return {name: result} or None when nothing ran."""
    results = copy / "results.json"
    command = [
        sys.executable,
        str(copy / "dv" / "run_tests.py"),
        "--root",
        str(copy),
        "-j",
        "1",
        "--results",
        str(results),
        test_filter(test),
    ]
    with open(copy / "run.log", "w") as log:
        subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, cwd=copy)
    if not results.is_file():
        return None
    return {
        name: result
        for name, result in json.loads(results.read_text()).items()
        if not result["known_issue"]
    }


def prune_objects(copy):
    """Keep only the logs of a finished copy, the objects take a lot of space."""
    for build in (copy / "build" / "tests").glob("*/*"):
        for item in build.iterdir():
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


def baseline(test, work):
    copy = work / ("baseline_" + re.sub(r"\W", "_", test))
    copy_tree(copy)
    results = run_tests(copy, test)
    if not results:
        return f"no test of {test} ran"
    failing = [name for name, result in results.items() if result["status"] != "pass"]
    if failing:
        return f"fails without a mutant: {', '.join(failing)}"
    return ""


def run_mutant(row, work):
    copy = work / row["id"]
    copy_tree(copy)
    target = copy / row["file"]
    if not target.is_file():
        return "error", f"{row['file']} is gone"
    lines = target.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        moved = [str(i) for i, line in enumerate(lines, 1) if line.strip() == row["old"]]
        where = f", now at line {', '.join(moved)}" if moved else ""
        return "error", f"old text not on line {number}{where}"
    lines[number - 1] = lines[number - 1].replace(row["old"], row["new"], 1)
    target.write_text("".join(lines))

    results = run_tests(copy, row["test"])
    prune_objects(copy)
    if not results:
        return "error", f"no test of {row['test']} ran"
    if not all(result["build_ok"] for result in results.values()):
        return "error", "mutant does not build"
    caught = [n for n, r in results.items() if r["status"] != "pass" and not r["timed_out"]]
    if caught:
        return "killed", caught[0]
    timed_out = [n for n, r in results.items() if r["timed_out"]]
    if timed_out:
        return "error", f"wall-clock time-out in {timed_out[0]}"
    if row["waiver"].startswith(EQUIVALENT):
        if prove_equivalent(row, copy):
            return "equivalent", f"passed all {len(results)}, eqy proof holds"
        return "survived", f"passed all {len(results)}, eqy proof failed"
    return "survived", f"passed all {len(results)}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--table", type=Path, default=MUTANTS / "mutants.tsv")
    parser.add_argument("--units", type=Path, default=MUTANTS / "ci_units.txt")
    parser.add_argument("--only", help="run only these mutant ids, comma separated")
    args = parser.parse_args()

    for path in (args.table, args.units):
        if not path.is_file():
            print(f"ERROR {path} not found")
            return 1
    if uncommitted(args.table):
        print(f"ERROR {args.table.name} has changes that are not committed, commit it before a run")
        return 1
    try:
        rows = read_rows(args.table)
    except ValueError as error:
        print(f"ERROR {error}")
        return 1

    waived = [row for row in rows if row["waiver"] != "-" and not row["waiver"].startswith(EQUIVALENT)]
    if len(waived) > MAX_WAIVERS:
        print(f"ERROR {len(waived)} waived rows, at most {MAX_WAIVERS} are allowed")
        return 1

    units = read_units(args.units)
    selected = [row for row in rows if row["unit"] in units]
    if args.only:
        wanted = set(args.only.split(","))
        selected = [row for row in selected if row["id"] in wanted]
    if not selected:
        print(f"no unit in the CI set has a mutant, none run ({len(rows)} rows in the table)")
        return 0

    work = ROOT / "build" / "mutants"
    work.mkdir(parents=True, exist_ok=True)
    outcome = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        tests = sorted({row["test"] for row in selected})
        checks = dict(zip(tests, pool.map(lambda test: baseline(test, work), tests)))
        runnable = []
        for row in selected:
            if checks[row["test"]]:
                outcome[row["id"]] = ("error", checks[row["test"]])
            else:
                runnable.append(row)
        for row, result in zip(runnable, pool.map(lambda row: run_mutant(row, work), runnable)):
            outcome[row["id"]] = result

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
        f"{len(selected)} run of {len(rows)} in the table"
    )
    return 1 if counts["survived"] or counts["error"] else 0


if __name__ == "__main__":
    sys.exit(main())
