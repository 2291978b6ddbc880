#!/usr/bin/env python3
"""Build and run every test listed in a tests.txt under dv/."""

import argparse
import concurrent.futures
import json
import os
import re
import signal
import subprocess
import sys
import time
from dataclasses import dataclass, field
from pathlib import Path

VERILATOR_FLAGS = [
    "--binary",
    "--timing",
    "--assert",
    "-Wno-fatal",
    "-Wno-lint",
    "-Wno-style",
    "--x-assign",
    "unique",
    "--x-initial",
    "unique",
    "-Irtl",
]
DEFAULT_TIMEOUT = 600
BUILD_TIMEOUT = 2400
RESULT_LINE = re.compile(r"TEST (PASSED|FAILED)")


@dataclass
class Build:
    area: str
    folder: Path
    top: str
    params: tuple
    directory: Path
    ok: bool = False
    reason: str = ""


@dataclass
class Test:
    area: str
    name: str
    plusargs: list
    build: Build
    known_issue: bool = False
    timeout: int = DEFAULT_TIMEOUT
    post: str = ""
    status: str = "not run"
    reason: str = ""
    seconds: float = 0.0
    outdir: Path = field(default_factory=Path)

    @property
    def full_name(self):
        return f"{self.area}/{self.name}"


def area_name(folder):
    return folder.name[3:] if folder.name.startswith("tb_") else folder.name


def build_label(params):
    if not params:
        return "default"
    return "_".join(p[2:].replace("=", "-") for p in params)


def parse_tests(root, errors):
    builds = {}
    tests = []
    areas = {}
    for listing in sorted((root / "dv").rglob("tests.txt")):
        folder = listing.parent
        area = area_name(folder)
        if area in areas:
            errors.append(f"{listing}: area name {area} also used by {areas[area]}")
            continue
        areas[area] = folder
        if not (folder / "tb.f").is_file():
            errors.append(f"{listing}: no tb.f beside it")
            continue

        for number, raw in enumerate(listing.read_text().splitlines(), 1):
            line = raw.split("#", 1)[0].strip()
            if not line:
                continue
            tokens = line.split()
            name = tokens[0]
            plusargs, params = [], []
            known_issue, timeout, post = False, DEFAULT_TIMEOUT, ""
            bad = None
            for token in tokens[1:]:
                if token.startswith("+"):
                    plusargs.append(token)
                elif token.startswith("-G"):
                    params.append(token)
                elif token == "known_issue":
                    known_issue = True
                elif token.startswith("timeout=") and token[8:].isdigit():
                    timeout = int(token[8:])
                elif token.startswith("post="):
                    post = token[5:]
                else:
                    bad = token
            if bad is not None or not re.fullmatch(r"[A-Za-z0-9_.-]+", name):
                errors.append(f"{listing}:{number}: cannot parse '{raw.strip()}'")
                continue

            # A line without its own +TEST= selects the test of its name
            if not any(p.startswith("+TEST=") for p in plusargs):
                plusargs.insert(0, f"+TEST={name}")

            key = (area, tuple(sorted(params)))
            if key not in builds:
                directory = root / "build" / "tests" / area / build_label(key[1])
                builds[key] = Build(area, folder, f"tb_{area}", key[1], directory)
            test = Test(area, name, plusargs, builds[key], known_issue, timeout, post)
            if any(t.full_name == test.full_name for t in tests):
                errors.append(f"{listing}:{number}: test {name} listed twice")
                continue
            tests.append(test)
    return list(builds.values()), tests


def run_logged(command, log, cwd, timeout, mode="w"):
    """Run a command in its own process group, return (exit code or None on time-out)."""
    with open(log, mode) as out:
        out.write("$ " + " ".join(str(c) for c in command) + "\n")
        out.flush()
        process = subprocess.Popen(
            [str(c) for c in command],
            cwd=cwd,
            stdout=out,
            stderr=subprocess.STDOUT,
            start_new_session=True,
        )
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            out.write(f"\nkilled after {timeout} s wall-clock time-out\n")
            return None


def do_build(root, build):
    build.directory.mkdir(parents=True, exist_ok=True)
    log = build.directory / "build.log"
    tb_list = (build.folder / "tb.f").relative_to(root)
    command = ["verilator", *VERILATOR_FLAGS, "-f", tb_list, "--top-module", build.top]
    # Four compile jobs per build, since the top-level model is split into
    # dozens of C++ files and its build would otherwise set the run time
    command += [*build.params, "--Mdir", build.directory, "-o", "sim", "-j", "4"]
    try:
        code = run_logged(command, log, root, BUILD_TIMEOUT)
    except OSError as error:
        build.reason = f"cannot run verilator: {error}"
        return build
    if code is None:
        build.reason = f"build timed out, see {log.relative_to(root)}"
    elif code != 0:
        build.reason = f"build failed, see {log.relative_to(root)}"
    else:
        build.ok = True
    return build


def last_result(log):
    verdict = None
    with open(log, errors="replace") as text:
        for line in text:
            if RESULT_LINE.search(line):
                verdict = line.strip()
    return verdict


def do_test(root, test):
    try:
        return run_test(root, test)
    except OSError as error:
        test.status, test.reason = "fail", f"cannot run: {error}"
        return test


def run_test(root, test):
    test.outdir.mkdir(parents=True, exist_ok=True)
    log = test.outdir / "test.log"
    start = time.monotonic()
    command = [test.build.directory / "sim", "+verilator+rand+reset+2", *test.plusargs]
    command.append(f"+OUTDIR={test.outdir.relative_to(root)}")
    code = run_logged(command, log, root, test.timeout)
    verdict = last_result(log)

    if code is None:
        test.status, test.reason = "fail", f"wall-clock time-out after {test.timeout} s"
    elif verdict is None:
        test.status, test.reason = "fail", f"exit {code}, no TEST PASSED or TEST FAILED line"
    elif verdict != "TEST PASSED":
        test.status, test.reason = "fail", verdict
    elif code != 0:
        test.status, test.reason = "fail", f"TEST PASSED printed but exit code {code}"
    else:
        test.status = "pass"

    if test.status == "pass" and test.post:
        remaining = max(1, int(test.timeout - (time.monotonic() - start)))
        code = run_logged(
            ["python3", test.post, test.outdir.relative_to(root)], log, root, remaining, "a"
        )
        if code is None:
            test.status, test.reason = "fail", f"{test.post} timed out"
        elif code != 0:
            test.status, test.reason = "fail", f"{test.post} exit {code}"

    test.seconds = time.monotonic() - start
    return test


def report(test):
    if test.known_issue and test.status == "pass":
        label = "KNOWN-ISSUE now passing"
    elif test.known_issue and test.status == "fail" and test.build.ok:
        label = "KNOWN-ISSUE fail"
    else:
        label = "PASS" if test.status == "pass" else "FAIL"
    detail = f" ({test.reason})" if test.reason else ""
    print(f"{label:24} {test.full_name} {test.seconds:.1f} s{detail}", flush=True)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("filter", nargs="?", default="", help="regular expression on area/test")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--list", action="store_true", help="list the tests and exit")
    parser.add_argument("--root", default=Path(__file__).resolve().parent.parent, type=Path)
    parser.add_argument("--results", type=Path, help="write per-test results as JSON")
    args = parser.parse_args()
    root = args.root.resolve()

    errors = []
    builds, tests = parse_tests(root, errors)
    if args.filter:
        pattern = re.compile(args.filter)
        tests = [t for t in tests if pattern.search(t.full_name)]
        builds = [b for b in builds if any(t.build is b for t in tests)]

    if args.list:
        for test in tests:
            flags = " ".join(test.plusargs + list(test.build.params))
            marks = " known_issue" if test.known_issue else ""
            print(f"{test.full_name} {flags}{marks}".rstrip())
        return 0 if not errors else 1

    for error in errors:
        print(f"ERROR {error}")
    if not tests:
        print("ERROR no test found")
        print("0 passed, 0 failed")
        return 1

    out_root = root / "build" / "tests" / "out"
    for test in tests:
        test.outdir = out_root / test.area / test.name

    # Builds first, each test queued as soon as its own build is done
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        pending = {pool.submit(do_build, root, b) for b in builds}
        while pending:
            done, pending = concurrent.futures.wait(
                pending, return_when=concurrent.futures.FIRST_COMPLETED
            )
            for future in done:
                result = future.result()
                if isinstance(result, Build):
                    members = [t for t in tests if t.build is result]
                    if not result.ok:
                        print(f"BUILD FAILED {result.area} {build_label(result.params)}: {result.reason}")
                        for test in members:
                            test.status, test.reason = "fail", result.reason
                            report(test)
                        continue
                    pending |= {pool.submit(do_test, root, t) for t in members}
                else:
                    report(result)

    passed = sum(t.status == "pass" for t in tests)
    known_failed = sum(t.known_issue and t.status == "fail" and t.build.ok for t in tests)
    failed = len(tests) - passed - known_failed
    build_failed = any(not b.ok for b in builds)

    if args.results:
        args.results.write_text(
            json.dumps(
                {
                    t.full_name: {
                        "status": t.status,
                        "reason": t.reason,
                        "known_issue": t.known_issue,
                        "build_ok": t.build.ok,
                        "timed_out": "time-out" in t.reason or "timed out" in t.reason,
                    }
                    for t in tests
                },
                indent=1,
            )
        )

    known_total = sum(t.known_issue for t in tests)
    print(f"{known_failed} of {known_total} known-issue tests ran and failed")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or build_failed or errors else 0


if __name__ == "__main__":
    sys.exit(main())
