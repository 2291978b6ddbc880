#!/usr/bin/env python3
"""Build and run every test listed in a tests.txt under dv/."""

import argparse
import heapq
import itertools
import json
import os
import re
import shutil
import signal
import subprocess
import sys
import tempfile
import threading
import time
import zlib
from dataclasses import dataclass, field
from pathlib import Path

VERILATOR_FLAGS = [
    "--cc",
    "--exe",
    "--main",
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
# Line, branch and cover-property counts, each test writing its own data file
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]
COVERAGE_FILE = "coverage.dat"
RESULT_FILE = "result.txt"
DEFAULT_TIMEOUT = 600
BUILD_TIMEOUT = 2400
RESULT_LINE = re.compile(r"TEST (PASSED|FAILED)")
NO_DATA = "no coverage data in"

# Optimization of the generated C++ (OPT_FAST), the same for every file of a
# build so that the precompiled header matches. The unit and model tests take
# seconds, so their testbenches compile at -O0. The top level and the I2C
# target, whose tests run for minutes, compile at -O1, which is both quicker
# to compile and quicker to run than Verilator's -Os. The files that run once
# (OPT_SLOW) stay at -O0 and Verilator's own library at its -Os.
FAST_OPT = "-O0"
AREA_FAST_OPT = {"top": "-O1", "i2c_target": "-O1"}
# Files below this size spend most of their compile time starting up, so the
# small files of each kind (fast or slow) are compiled together as one
GROUP_BYTES = 100_000

# Rough cost figures that only set the order of the work
COMPILE_SECONDS_PER_MB = 30.0
TOP_TEST_SECONDS = 60.0
UNIT_TEST_SECONDS = 5.0


@dataclass
class Build:
    area: str
    folder: Path
    top: str
    params: tuple
    directory: Path
    root: Path
    coverage: bool = False
    ok: bool = False
    reason: str = ""
    objects: dict = field(default_factory=dict)
    variables: list = field(default_factory=list)
    waiting: int = 0
    tail: float = 0.0
    tests_left: int = 0
    # A build of the same code, whose compiles this one takes from the cache
    leader: object = field(default=None, repr=False, compare=False)
    followers: list = field(default_factory=list, repr=False, compare=False)


@dataclass
class Test:
    area: str
    name: str
    plusargs: list
    build: Build
    known_issue: bool = False
    timeout: int = DEFAULT_TIMEOUT
    post: str = ""
    tagged: bool = False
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


def initial_state_seed(test):
    """Fixed seed of the random initial state, from the test name alone, never 0."""
    return zlib.crc32(test.full_name.encode()) % 2_000_000_000 + 1


def parse_tests(root, errors, coverage=False):
    """Builds and tests of every tests.txt. In an area that tags any test
    `coverage`, only the tagged tests get a coverage build, its own one."""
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

        entries = []
        for number, raw in enumerate(listing.read_text().splitlines(), 1):
            line = raw.split("#", 1)[0].strip()
            if not line:
                continue
            tokens = line.split()
            name = tokens[0]
            plusargs, params = [], []
            known_issue, tagged, timeout, post = False, False, DEFAULT_TIMEOUT, ""
            bad = None
            for token in tokens[1:]:
                if token.startswith("+"):
                    plusargs.append(token)
                elif token.startswith("-G"):
                    params.append(token)
                elif token == "known_issue":
                    known_issue = True
                elif token == "coverage":
                    tagged = True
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
            entries.append((number, name, plusargs, tuple(sorted(params)), known_issue, tagged,
                            timeout, post))

        selective = any(entry[5] for entry in entries)
        for number, name, plusargs, params, known_issue, tagged, timeout, post in entries:
            covered = coverage and (tagged or not selective)
            key = (area, params, covered)
            if key not in builds:
                label = build_label(params) + ("_coverage" if covered and selective else "")
                directory = root / "build" / "tests" / area / label
                builds[key] = Build(area, folder, f"tb_{area}", params, directory, root, covered)
            test = Test(area, name, plusargs, builds[key], known_issue, timeout, post, tagged)
            if any(t.full_name == test.full_name for t in tests):
                errors.append(f"{listing}:{number}: test {name} listed twice")
                continue
            tests.append(test)
    return list(builds.values()), tests


class Usage:
    """CPU seconds of finished child processes, by kind of work."""

    def __init__(self):
        self.lock = threading.Lock()
        self.seconds = {}

    def add(self, kind, rusage):
        with self.lock:
            self.seconds[kind] = self.seconds.get(kind, 0.0) + rusage.ru_utime + rusage.ru_stime


USAGE = Usage()
LOG_LOCK = threading.Lock()


def run_logged(command, log, cwd, timeout, mode="a", kind="build"):
    """Run a command in its own process group, return (exit code or None on time-out).

    The steps of one build run at once, so a build step writes to a file of its
    own, which is added to the log in one piece with its command and times.
    """
    header = "$ " + " ".join(str(c) for c in command) + "\n"
    buffered = kind == "build"
    with tempfile.TemporaryFile("w+", errors="replace") if buffered else open(log, mode) as out:
        if not buffered:
            out.write(header)
            out.flush()
        process = subprocess.Popen(
            [str(c) for c in command],
            cwd=cwd,
            stdout=out,
            stderr=subprocess.STDOUT,
            start_new_session=True,
        )
        expired = threading.Event()

        def expire():
            expired.set()
            try:
                os.killpg(process.pid, signal.SIGKILL)
            except ProcessLookupError:
                pass

        timer = threading.Timer(timeout, expire)
        started = time.monotonic()
        timer.start()
        _, status, rusage = os.wait4(process.pid, 0)
        timer.cancel()
        process.returncode = os.waitstatus_to_exitcode(status)
        USAGE.add(kind, rusage)
        footer = (
            f"exit {process.returncode}, {rusage.ru_utime + rusage.ru_stime:.1f} s CPU, "
            f"{time.monotonic() - started:.1f} s wall-clock time\n"
        )
        if expired.is_set():
            footer += f"\nkilled after {timeout} s wall-clock time-out\n"
        if buffered:
            out.seek(0)
            with LOG_LOCK, open(log, mode) as shared:
                shared.write(header + out.read() + footer)
        else:
            out.write(footer)
        return None if expired.is_set() else process.returncode


class Scheduler:
    """A fixed set of workers that always take the queued job of highest priority."""

    def __init__(self, workers):
        self.workers = max(1, workers)
        self.queue = []
        self.order = itertools.count()
        self.running = 0
        self.condition = threading.Condition()
        self.errors = []

    def submit(self, priority, function, *args):
        with self.condition:
            heapq.heappush(self.queue, (-priority, next(self.order), function, args))
            self.condition.notify()

    def run(self):
        threads = [threading.Thread(target=self.work) for _ in range(self.workers)]
        for thread in threads:
            thread.start()
        for thread in threads:
            thread.join()

    def work(self):
        while True:
            with self.condition:
                while not self.queue and self.running:
                    self.condition.wait()
                if not self.queue:
                    self.condition.notify_all()
                    return
                _, _, function, args = heapq.heappop(self.queue)
                self.running += 1
            try:
                function(*args)
            except Exception as error:  # a job must never stop the workers
                self.errors.append(f"{function.__name__}: {error!r}")
            finally:
                with self.condition:
                    self.running -= 1
                    self.condition.notify_all()


def make_variables(directory, top, names):
    """Values of variables of a generated Verilator makefile."""
    rule = "bvr-print: ; @echo " + " ".join(f"'$({name})|'" for name in names)
    output = subprocess.run(
        ["make", "-s", "--no-print-directory", "-f", f"V{top}.mk", "--eval", rule, "bvr-print"],
        cwd=directory,
        capture_output=True,
        text=True,
        check=True,
    ).stdout
    values = [value.strip() for value in output.strip().split("|")[: len(names)]]
    return dict(zip(names, values))


def group_small_files(directory, top, variables):
    """Make variables that compile the small files of each kind as one file,
    which includes them, and the size of the sources of every object."""
    overrides, objects = [], {}
    for kind in ("fast", "slow"):
        names = variables[f"VM_CLASSES_{kind.upper()}"].split()
        names += variables[f"VM_SUPPORT_{kind.upper()}"].split()
        sizes = {name: (directory / f"{name}.cpp").stat().st_size for name in names}
        small = [name for name in names if sizes[name] < GROUP_BYTES]
        if len(small) > 1:
            group = f"V{top}__Grouped_{kind}"
            (directory / f"{group}.cpp").write_text(
                "".join(f'#include "{name}.cpp"\n' for name in small)
            )
            names = [name for name in names if name not in small] + [group]
            sizes[group] = sum(sizes[name] for name in small)
        overrides += [f"VM_CLASSES_{kind.upper()}={' '.join(names)}", f"VM_SUPPORT_{kind.upper()}="]
        objects.update({f"{name}.o": (kind, sizes[name]) for name in names})
    return overrides, objects


def use_ccache(directory):
    """Make variables that send every compile through ccache, when it is there.

    The cache lives under build/, so a fresh clone starts empty and HOME is not
    used. The mutant copies share it and compile only the files they change.
    """
    if not shutil.which("ccache"):
        return []
    os.environ["CCACHE_DIR"] = str(directory)
    os.environ["CCACHE_SLOPPINESS"] = "pch_defines,time_macros,include_file_mtime"
    return ["OBJCACHE=ccache"]


class Runner:
    """Builds in steps (Verilator, precompiled headers, one job per object file,
    link) and tests, all from one queue, so that no more than the given number
    of compilers and simulators run at once and the largest files go first."""

    def __init__(self, tests, builds, jobs, objcache, quiet=None, finished=None, cancel=None):
        self.tests = tests
        self.builds = builds
        self.objcache = objcache
        self.scheduler = Scheduler(jobs)
        self.print_lock = threading.Lock()
        self.quiet = quiet or (lambda test: False)
        self.finished = finished
        self.cancel = cancel or (lambda test: False)

    def run(self):
        # A test that does not finish in this run must not leave the files of an earlier one
        for test in self.tests:
            for name in (RESULT_FILE, COVERAGE_FILE):
                (test.outdir / name).unlink(missing_ok=True)

        # A build with a leader in this run starts once the leader's objects are
        # in the cache, so that it compiles only the files that differ
        present = {id(build) for build in self.builds}
        for build in self.builds:
            members = self.members(build)
            build.tests_left = len(members)
            build.tail = max(test_estimate(test) for test in members)
            if build.leader is not None and id(build.leader) in present:
                build.leader.followers.append(build)
            else:
                self.scheduler.submit(1e8 + build.tail, self.verilate, build)
        self.scheduler.run()
        return self.scheduler.errors

    def release(self, build):
        with self.scheduler.condition:
            followers, build.followers = build.followers, []
        for follower in followers:
            self.scheduler.submit(1e8 + follower.tail, self.verilate, follower)

    def members(self, build):
        return [test for test in self.tests if test.build is build]

    def show(self, test):
        if not self.quiet(test):
            with self.print_lock:
                report(test)

    def fail_build(self, build, reason):
        build.reason = reason
        if not all(self.quiet(test) for test in self.members(build)):
            print(f"BUILD FAILED {build.area} {build.directory.name}: {reason}", flush=True)
        for test in self.members(build):
            test.status, test.reason = "fail", reason
            write_result(test)
            self.show(test)
        self.release(build)
        if self.finished:
            self.finished(build)

    def step(self, build, command, what):
        log = build.directory / "build.log"
        try:
            code = run_logged(command, log, build.root, BUILD_TIMEOUT)
        except OSError as error:
            self.fail_build(build, f"cannot run {what}: {error}")
            return False
        if code is None:
            self.fail_build(build, f"{what} timed out, see {log.relative_to(build.root)}")
            return False
        if code != 0:
            self.fail_build(build, f"{what} failed, see {log.relative_to(build.root)}")
            return False
        return True

    def options(self, build):
        optimization = AREA_FAST_OPT.get(build.area, FAST_OPT)
        return [*self.objcache, f"OPT_FAST={optimization}", *build.variables]

    def make(self, build, *targets):
        return [
            "make", "--no-print-directory", "-C", build.directory, "-f", f"V{build.top}.mk",
            *self.options(build), *targets,
        ]

    def verilate(self, build):
        # Nothing to build when every test of it is called off
        members = self.members(build)
        if all(self.cancel(test) for test in members):
            for test in members:
                self.skip(test)
            if self.finished:
                self.finished(build)
            return
        build.directory.mkdir(parents=True, exist_ok=True)
        (build.directory / "build.log").write_text("")
        tb_list = (build.folder / "tb.f").relative_to(build.root)
        command = ["verilator", *VERILATOR_FLAGS, "-f", tb_list, "--top-module", build.top]
        if build.coverage:
            command += COVERAGE_FLAGS
        command += [*build.params, "--Mdir", build.directory, "-o", "sim"]
        if not self.step(build, command, "verilator"):
            return

        names = [f"VM_{group}_{kind}" for group in ("CLASSES", "SUPPORT") for kind in ("FAST", "SLOW")]
        try:
            variables = make_variables(build.directory, build.top, names + ["VK_PCH_H"])
            build.variables, build.objects = group_small_files(build.directory, build.top, variables)
        except (OSError, subprocess.CalledProcessError) as error:
            self.fail_build(build, f"cannot read the generated makefile: {error}")
            return
        # Neither Verilator nor the makefile sees a change of the compile
        # options, so the objects of other options are deleted
        options = build.directory / "compile_options.txt"
        wanted = " ".join(self.options(build)) + "\n"
        if not options.is_file() or options.read_text() != wanted:
            for pattern in ("*.o", "*.gch", "*.a", "sim"):
                for path in build.directory.glob(pattern):
                    path.unlink()
            options.write_text(wanted)
        kinds = {kind for kind, _ in build.objects.values()}
        headers = [f"{variables['VK_PCH_H']}.{kind}.gch" for kind in ("fast", "slow") if kind in kinds]

        # Headers first, then the objects, largest first
        build.waiting = len(headers)
        if not headers:
            self.queue_objects(build)
        for header in headers:
            self.scheduler.submit(1e7 + build.tail, self.compile_header, build, header)

    def compile(self, build, target):
        return self.step(build, self.make(build, target), f"compile of {target}")

    def compile_header(self, build, header):
        if build.reason:
            return
        if not self.compile(build, header):
            return
        with self.scheduler.condition:
            build.waiting -= 1
            last = build.waiting == 0
        if last:
            self.queue_objects(build)

    def queue_objects(self, build):
        jobs = []
        for target, (_, size) in build.objects.items():
            jobs.append((size / 1e6 * COMPILE_SECONDS_PER_MB, target))

        # Every object of a build shares the priority of its largest one, so
        # the small files do not wait behind tests once the large one is done
        longest = max((seconds for seconds, _ in jobs), default=0.0)
        build.waiting = len(jobs)
        for seconds, target in jobs:
            priority = longest + build.tail + seconds / 1000
            self.scheduler.submit(priority, self.compile_object, build, target)

    def compile_object(self, build, target):
        if build.reason:
            return
        if not self.compile(build, target):
            return
        with self.scheduler.condition:
            build.waiting -= 1
            last = build.waiting == 0
        if last:
            self.release(build)
            self.scheduler.submit(1e7 + build.tail, self.link, build)

    def link(self, build):
        # Verilator's run-time library compiles here, mostly from the cache
        if not self.step(build, self.make(build), "link"):
            return
        build.ok = True
        for test in self.members(build):
            self.scheduler.submit(test_estimate(test), self.test, test)

    def skip(self, test):
        test.status, test.reason = "skipped", "called off"

    def test(self, test):
        if self.cancel(test):
            self.skip(test)
        else:
            do_test(test.build.root, test)
            write_result(test)
            self.show(test)
        with self.scheduler.condition:
            test.build.tests_left -= 1
            last = test.build.tests_left == 0
        if last and self.finished:
            self.finished(test.build)


def test_estimate(test):
    """Seconds a test is expected to take, used only to start long ones first."""
    base = TOP_TEST_SECONDS if test.area == "top" else UNIT_TEST_SECONDS
    return base * test.timeout / DEFAULT_TIMEOUT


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
    data = test.outdir / COVERAGE_FILE
    data.unlink(missing_ok=True)
    start = time.monotonic()
    seed = initial_state_seed(test)
    log.write_text(f"random initial state, seed {seed}\n")
    command = [test.build.directory / "sim", "+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
    command += test.plusargs
    command.append(f"+OUTDIR={test.outdir.relative_to(root)}")
    if test.build.coverage:
        command.append(f"+verilator+coverage+file+{data.relative_to(root)}")
    code = run_logged(command, log, root, test.timeout, "a", "test")
    verdict = last_result(log)

    if code is None:
        test.status, test.reason = "fail", f"wall-clock time-out after {test.timeout} s"
    elif verdict is None:
        test.status, test.reason = "fail", f"exit {code}, no TEST PASSED or TEST FAILED line"
    elif verdict != "TEST PASSED":
        test.status, test.reason = "fail", verdict
    elif code != 0:
        test.status, test.reason = "fail", f"TEST PASSED printed but exit code {code}"
    elif test.build.coverage and not data.is_file():
        test.status, test.reason = "fail", f"{NO_DATA} {data.relative_to(root)}"
    else:
        test.status = "pass"

    if test.status == "pass" and test.post:
        remaining = max(1, int(test.timeout - (time.monotonic() - start)))
        code = run_logged(
            ["python3", test.post, test.outdir.relative_to(root)], log, root, remaining, "a", "test"
        )
        if code is None:
            test.status, test.reason = "fail", f"{test.post} timed out"
        elif code != 0:
            test.status, test.reason = "fail", f"{test.post} exit {code}"

    test.seconds = time.monotonic() - start
    return test


def write_result(test):
    """Verdict of the test beside its log, for the coverage report."""
    try:
        test.outdir.mkdir(parents=True, exist_ok=True)
        (test.outdir / RESULT_FILE).write_text(f"{test.status}\t{test.reason}\n")
    except OSError:
        pass


def read_result(outdir):
    """(status, reason) written by the last run of a test, None when it did not finish."""
    try:
        status, _, reason = (outdir / RESULT_FILE).read_text().rstrip("\n").partition("\t")
    except OSError:
        return None
    return status, reason


def results_of(tests):
    return {
        t.full_name: {
            "status": t.status,
            "reason": t.reason,
            "known_issue": t.known_issue,
            "build_ok": t.build.ok,
            "timed_out": "time-out" in t.reason or "timed out" in t.reason,
        }
        for t in tests
    }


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
    parser.add_argument("-j", "--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--list", action="store_true", help="list the tests and exit")
    parser.add_argument("--root", default=Path(__file__).resolve().parent.parent, type=Path)
    parser.add_argument("--results", type=Path, help="write per-test results as JSON")
    parser.add_argument(
        "--no-coverage", action="store_true", help="build without coverage, write no data files"
    )
    parser.add_argument(
        "--coverage-only", action="store_true", help="run only the tests of coverage builds"
    )
    args = parser.parse_args()
    root = args.root.resolve()

    errors = []
    builds, tests = parse_tests(root, errors, not args.no_coverage)
    if args.filter:
        pattern = re.compile(args.filter)
        tests = [t for t in tests if pattern.search(t.full_name)]
    if args.coverage_only:
        tests = [t for t in tests if t.build.coverage]
    builds = [b for b in builds if any(t.build is b for t in tests)]

    if args.list:
        for test in tests:
            flags = " ".join(test.plusargs + list(test.build.params))
            marks = " known_issue" if test.known_issue else ""
            marks += " coverage" if test.build.coverage else ""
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

    objcache = use_ccache(root / "build" / "ccache")
    started = time.monotonic()
    for error in Runner(tests, builds, args.jobs, objcache).run():
        errors.append(f"runner: {error}")
        print(f"ERROR runner: {error}")
    for test in tests:
        if test.status == "not run":
            test.status, test.reason = "fail", "never ran"
            write_result(test)
            report(test)

    if args.results:
        args.results.write_text(json.dumps(results_of(tests), indent=1))
    print_usage(started, args.jobs)
    return summary(tests, builds, errors)


def print_usage(started, jobs):
    print(
        f"CPU time: builds {USAGE.seconds.get('build', 0.0):.0f} s, "
        f"tests {USAGE.seconds.get('test', 0.0):.0f} s, "
        f"in {time.monotonic() - started:.0f} s wall-clock time on {jobs} jobs"
    )


def summary(tests, builds, errors):
    """Print the closing lines, return the exit status."""
    passed = sum(t.status == "pass" for t in tests)
    known_failed = sum(t.known_issue and t.status == "fail" and t.build.ok for t in tests)
    failed = len(tests) - passed - known_failed
    build_failed = any(not b.ok for b in builds)
    known_total = sum(t.known_issue for t in tests)
    print(f"{known_failed} of {known_total} known-issue tests ran and failed")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or build_failed or errors else 0


if __name__ == "__main__":
    sys.exit(main())
