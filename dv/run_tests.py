#!/usr/bin/env python3
# =============================================================================
# run_tests.py : build the benches and run the test list
# =============================================================================
"""Builds and runs the Cascais-DSP test list."""

import argparse
import hashlib
import heapq
import json
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
TIMES = REPO / "dv" / "test_times.tsv"
RUN_FILE = "run.json"
# The turbo model check decodes its two FER points in two processes
CHECK_SLOTS = 2
STAMPED_FOLDERS = ("rtl", "dv", "include")

VERILATOR_FLAGS = [
    "--binary",
    "--timing",
    "--assert",
    "--x-assign", "unique",
    "--x-initial", "unique",
    "-Wno-fatal",
]
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]

# Every model includes a precompiled header that Verilator writes just before
# the compile, which ccache only accepts with these sloppiness settings. Depend
# mode takes the headers from the compiler's own dependency file, so a miss
# costs no extra preprocessor run.
CACHE_SETTINGS = {
    "CCACHE_SLOPPINESS": "pch_defines,time_macros,include_file_mtime,include_file_ctime",
    "CCACHE_DEPEND": "1",
    "CCACHE_NOHASHDIR": "1",
    "CCACHE_MAXSIZE": "20G",
}

# The fast path of a model is compiled at -O1 in place of Verilator's -Os,
# which takes more than half of the compile time of the top-level models'
# logic off for tests about a tenth slower. The DMA benches are not optimized
# at all, because their testbench is one C++ function that GCC optimizes for
# minutes, and their tests run for seconds either way.
OPT_FAST = "-O1"
OPT_FAST_BENCH = {"dma": "-O0", "dma/n": "-O0"}

# Verilator groups its C++ files into as many units as there are build jobs
# unless told otherwise. The count is fixed, so that every build of a bench,
# a mutant copy's too, groups its files the same way and hits the cache.
OUTPUT_GROUPS = 16

PASS_LINE = re.compile(r"^TEST PASSED\b")
ERROR_LINES = [
    re.compile(r"^\s*(\[[^\]]*\]\s*)?%(Error|Fatal)"),
    re.compile(r"^\s*\[ERROR\]"),
    re.compile(r"Assertion failed"),
    re.compile(r"^TEST FAILED"),
]
TOP_LINE = re.compile(r"^\s*//\s*top:\s*(\w+)\s*$")
RUN_START = time.monotonic()


def is_error(line):
    return any(pattern.search(line) for pattern in ERROR_LINES)


# -----------------------------------------------------------------------------
# Lists
# -----------------------------------------------------------------------------
class ListError(Exception):
    pass


def read_tests(path):
    tests = []
    names = set()
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        fields = line.split()
        if len(fields) < 3:
            raise ListError(f"{path}:{number}: expected 'name bench seed [plusargs]'")
        name, bench, seed = fields[0], fields[1], fields[2]
        if not seed.isdigit() or int(seed) == 0:
            raise ListError(f"{path}:{number}: seed must be a positive integer, not '{seed}'")
        if name in names:
            raise ListError(f"{path}:{number}: test '{name}' is listed twice")
        names.add(name)
        tests.append({"name": name, "bench": bench, "seed": int(seed), "plusargs": fields[3:]})
    return tests


KNOWN_LINE = re.compile(r"^(\S+)\s+/(.+?)/\s+(\S.*)$")


def read_known(path):
    """Reads 'name /pattern/ reason' lines. The pattern matches the error lines of the miss."""
    known = {}
    if not path.exists():
        return known
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        match = KNOWN_LINE.match(line)
        if not match:
            raise ListError(f"{path}:{number}: expected 'name /pattern/ reason'")
        try:
            pattern = re.compile(match.group(2))
        except re.error as error:
            raise ListError(f"{path}:{number}: bad pattern: {error}") from error
        known[match.group(1)] = {"pattern": pattern, "reason": match.group(3)}
    return known


def judge_known(result, pattern):
    """A listed test is a known failure only when it ran to its end and every
    error line of its log is its listed miss. Anything else is a failure."""
    if result["status"] != "failed":
        return False, result.get("reason") or result["status"]
    try:
        lines = Path(result["log"]).read_text(errors="replace").splitlines()
    except OSError as error:
        return False, f"cannot read the log: {error}"
    if not any(line.startswith("TEST FAILED") for line in lines):
        return False, f"did not reach its end ({result.get('reason', '')})"
    errors = [line.strip() for line in lines
              if not line.startswith("TEST FAILED") and is_error(line)]
    if not errors:
        return False, "failed with no error line"
    other = [line for line in errors if not pattern.search(line)]
    if other:
        return False, f"failed outside its listed miss: {other[0][:160]}"
    return True, f"{len(errors)} error line(s), all of the listed miss"


def bench_top(bench_file):
    with bench_file.open() as handle:
        first = handle.readline()
    match = TOP_LINE.match(first)
    if not match:
        raise ListError(f"{bench_file}: first line must be '// top: MODULE'")
    return match.group(1)


def tree_stamp(root, flags):
    """Hash of every source, bench and list file, and of the simulator flags."""
    digest = hashlib.sha256(" ".join(flags).encode())
    for folder in STAMPED_FOLDERS:
        for path in sorted((root / folder).rglob("*")):
            if path == root / TIMES.relative_to(REPO) or "__pycache__" in path.parts:
                continue
            if path.is_file():
                digest.update(str(path.relative_to(root)).encode() + b"\0")
                digest.update(path.read_bytes() + b"\0")
    return digest.hexdigest()


# -----------------------------------------------------------------------------
# Run times
# -----------------------------------------------------------------------------
def read_times(path):
    """Reads 'build|check|test NAME SECONDS' lines; a missing file gives no times."""
    times = {"build": {}, "check": {}, "test": {}}
    if not path.exists():
        return times
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        fields = line.split()
        if len(fields) != 3 or fields[0] not in times:
            raise ListError(f"{path}:{number}: expected 'build|check|test NAME SECONDS'")
        times[fields[0]][fields[1]] = float(fields[2])
    return times


def write_times(path, times, tests):
    """Writes the times of the jobs still listed, the longest first within each kind."""
    benches = {t["bench"] for t in tests}
    names = {t["name"] for t in tests}
    lines = ["# Generated by 'make test-times' (dv/run_tests.py --save-times) from the",
             "# last run of make test, keeping the entries of jobs that did not run.",
             "# CPU seconds (user and system), used to start the longest jobs first.",
             "# kind  name  seconds"]
    for kind, keep in (("build", benches), ("check", None), ("test", names)):
        entries = [(seconds, name) for name, seconds in times[kind].items()
                   if keep is None or name in keep]
        lines += [f"{kind} {name} {seconds:.1f}"
                  for seconds, name in sorted(entries, key=lambda e: (-e[0], e[1]))]
    path.write_text("\n".join(lines) + "\n")


def expected_seconds(known, name):
    """A job without a recorded time is taken to be as long as the longest."""
    return known.get(name, max(known.values(), default=0.0))


# -----------------------------------------------------------------------------
# Build and run
# -----------------------------------------------------------------------------
def compiler_cache(folder):
    """Settings of a build through ccache, or None when it is not installed."""
    if shutil.which("ccache") is None:
        return None
    return dict(CCACHE_DIR=str(folder), **CACHE_SETTINGS)


def run_limited(command, cwd, log_path, timeout, env=None):
    """Run a command in its own process group, killing the group on time-out.

    Gives the exit code, whether it timed out, and the CPU seconds (user and
    system) of the command and of every process below it that was waited for.
    """
    with open(log_path, "w") as log:
        process = subprocess.Popen(
            command, cwd=cwd, stdout=log, stderr=subprocess.STDOUT,
            stdin=subprocess.DEVNULL, start_new_session=True, env=env)
    expired = threading.Event()
    lock = threading.Lock()
    exited = False

    # The group is killed only while the command is not yet reaped, so that a
    # late timer never signals a process group that reused its number
    def expire():
        with lock:
            if not exited:
                expired.set()
                os.killpg(process.pid, signal.SIGKILL)

    timer = threading.Timer(timeout, expire)
    timer.start()
    os.waitid(os.P_PID, process.pid, os.WEXITED | os.WNOWAIT)
    with lock:
        exited = True
    timer.cancel()
    _, status, usage = os.wait4(process.pid, 0)
    process.returncode = os.waitstatus_to_exitcode(status)
    cpu = usage.ru_utime + usage.ru_stime
    if expired.is_set():
        return None, True, cpu
    return process.returncode, False, cpu


def build_bench(root, bench, out_dir, flags, timeout, makeflags, cache=None):
    bench_file = root / "dv" / bench / "bench.f"
    out_dir.mkdir(parents=True, exist_ok=True)
    log_path = out_dir / "build.log"
    if not bench_file.exists():
        log_path.write_text(f"missing {bench_file}\n")
        return {"ok": False, "reason": f"no bench file dv/{bench}/bench.f", "log": str(log_path)}
    try:
        top = bench_top(bench_file)
    except ListError as error:
        log_path.write_text(f"{error}\n")
        return {"ok": False, "reason": str(error), "log": str(log_path)}
    # Benches that share a top are given their own prefix, because ccache loses
    # one of two entries that are written at once under one key. A lost entry
    # of a precompiled header would miss every unit of that bench in the
    # mutant copies, since the header compiles to different bytes each time.
    command = ["verilator", *flags, "--top-module", top, "-f", str(bench_file.relative_to(root)),
               "--prefix", "V" + bench.replace("/", "_"), "-Mdir", str(out_dir / "obj"),
               "-o", "sim", "--output-groups", str(OUTPUT_GROUPS)]
    command += ["-MAKEFLAGS", f"OPT_FAST={OPT_FAST_BENCH.get(bench, OPT_FAST)}"]
    if cache is not None:
        command += ["-MAKEFLAGS", "OBJCACHE=ccache"]
    (out_dir / "command.txt").write_text(" ".join(command) + "\n")
    env = dict(os.environ, MAKEFLAGS=makeflags, **(cache or {}))
    stats_path = out_dir / "ccache_stats.log"
    stats_path.unlink(missing_ok=True)
    if cache is not None:
        env["CCACHE_STATSLOG"] = str(stats_path)
    start = time.monotonic()
    code, timed_out, cpu = run_limited(command, root, log_path, timeout, env)
    timing = job_timing(start, cpu)
    if cache is not None:
        timing.update(compile_counts(stats_path))
    binary = out_dir / "obj" / "sim"
    if timed_out:
        return {"ok": False, "reason": f"build time-out after {timeout} s", "log": str(log_path),
                **timing}
    if code != 0 or not binary.exists():
        return {"ok": False, "reason": f"build failed (exit {code})", "log": str(log_path),
                **timing}
    return {"ok": True, "binary": str(binary), "log": str(log_path), **timing}


def job_timing(start, cpu):
    """Wall and CPU seconds of a job, and its start and end within the run."""
    end = time.monotonic()
    return {"seconds": end - start, "cpu": cpu, "began": start - RUN_START,
            "ended": end - RUN_START}


def compile_counts(stats_path):
    """Compiles of a build and how many of them the cache did not hold."""
    compiles = misses = 0
    text = stats_path.read_text(errors="replace") if stats_path.exists() else ""
    for line in text.splitlines():
        if line.startswith("# "):
            compiles += 1
        elif line.strip() == "cache_miss":
            misses += 1
    return {"compiles": compiles, "compiled": misses}


def judge(log_text, code):
    lines = log_text.splitlines()
    for line in lines:
        if is_error(line):
            return False, line.strip()[:160]
    if code != 0:
        return False, f"simulator exit {code}"
    if not any(PASS_LINE.match(line) for line in lines):
        return False, "no TEST PASSED line"
    return True, ""


def run_test(root, test, binary, log_dir, timeout, coverage_dir):
    log_path = log_dir / f"{test['name']}.log"
    command = [binary, "+verilator+rand+reset+2", f"+verilator+seed+{test['seed']}",
               *test["plusargs"]]
    if coverage_dir is not None:
        command.append(f"+verilator+coverage+file+{coverage_dir / (test['name'] + '.dat')}")
    return run_judged(command, root, log_path, timeout, "the simulator")


# -----------------------------------------------------------------------------
# Scheduling
# -----------------------------------------------------------------------------
class Pool:
    """Starts the ready job of highest priority whenever a slot is free.

    The slots are the tokens of a GNU make jobserver on a named pipe, and every
    bench build runs make as its client, so the compile jobs of a build take
    the slots that no other job holds. A pool that joins the jobserver of the
    pool whose job started it takes no tokens and counts its own slots.
    """

    def __init__(self, slots, folder, jobserver=None):
        self.free = slots
        self.ready = []
        self.running = 0
        self.order = 0
        self.errors = []
        self.cond = threading.Condition()
        self.tokens = None
        if jobserver is None:
            jobserver = folder / "jobserver"
            folder.mkdir(parents=True, exist_ok=True)
            jobserver.unlink(missing_ok=True)
            os.mkfifo(jobserver)
            self.tokens = os.open(jobserver, os.O_RDWR)
            os.write(self.tokens, b"+" * slots)
        self.jobserver = jobserver
        self.makeflags = f"-j{slots} --jobserver-auth=fifo:{jobserver}"

    def add(self, priority, work, wanted=1, tie=0):
        with self.cond:
            heapq.heappush(self.ready, (-priority, -tie, self.order, work, wanted))
            self.order += 1
            self.cond.notify()

    def _take(self, slots, wait=True):
        if self.tokens is not None:
            for _ in range(slots):
                os.read(self.tokens, 1)
            return slots
        with self.cond:
            while wait and self.free == 0:
                self.cond.wait()
            slots = min(slots, self.free)
            self.free -= slots
            return slots

    def run(self):
        while True:
            with self.cond:
                while not self.ready and self.running:
                    self.cond.wait()
                if not self.ready:
                    break
            # Ranked once a slot is free, so that jobs added meanwhile compete
            self._take(1)
            with self.cond:
                *_, work, wanted = heapq.heappop(self.ready)
                self.running += 1
            slots = 1 + self._take(wanted - 1, wait=False)
            threading.Thread(target=self._work, args=(work, slots), daemon=True).start()
        if self.errors:
            raise self.errors[0]

    def _work(self, work, slots):
        try:
            work(slots)
        except Exception as error:  # reported after the pool drains
            with self.cond:
                self.errors.append(error)
        finally:
            if self.tokens is not None:
                os.write(self.tokens, b"+" * slots)
            with self.cond:
                if self.tokens is None:
                    self.free += slots
                self.running -= 1
                self.cond.notify()


def run_check(root, name, command, log_dir, timeout):
    """A check outside the test list, judged like a test."""
    return run_judged(command, root, log_dir / f"{name}.log", timeout)


def run_judged(command, root, log_path, timeout, program=""):
    """Runs a test or check within its time limit and judges its log."""
    start = time.monotonic()
    try:
        code, timed_out, cpu = run_limited(command, root, log_path, timeout)
    except OSError as error:
        what = f"cannot start {program}" if program else "cannot start"
        return {"status": "failed", "reason": f"{what}: {error}", "seconds": 0.0,
                "log": str(log_path)}
    timing = job_timing(start, cpu)
    if timed_out:
        return {"status": "timeout", "reason": f"wall-clock time-out after {timeout} s",
                "log": str(log_path), **timing}
    passed, reason = judge(log_path.read_text(errors="replace"), code)
    return {"status": "passed" if passed else "failed", "reason": reason,
            "log": str(log_path), **timing}


def run_suite(root, tests, checks, out_dir, flags, jobs, times, args, cache):
    """Builds each bench once and runs its tests as soon as it is built.

    Jobs start longest first by the recorded times, and a build ranks by its
    own time plus that of its longest test.
    """
    for stale in ("logs", "dat"):
        shutil.rmtree(out_dir / stale, ignore_errors=True)
    (out_dir / RUN_FILE).unlink(missing_ok=True)
    log_dir = out_dir / "logs"
    log_dir.mkdir(parents=True, exist_ok=True)
    coverage_dir = None
    if COVERAGE_FLAGS[0] in flags:
        coverage_dir = out_dir / "dat"
        coverage_dir.mkdir(parents=True, exist_ok=True)

    by_bench = {}
    for test in tests:
        by_bench.setdefault(test["bench"], []).append(test)
    test_seconds = {t["name"]: expected_seconds(times["test"], t["name"]) for t in tests}
    print(f"building {len(by_bench)} bench(es), running {len(tests)} test(s) on {jobs} slot(s)",
          flush=True)

    pool = Pool(max(1, jobs), out_dir, args.jobserver)
    builds = {}
    results = {}
    check_results = {}

    def check_job(name, command):
        def work(_slots):
            check_results[name] = run_check(root, name, command, log_dir, args.check_timeout)
        return work

    longest_test = max(times["test"].values(), default=0.0)
    for name, command in checks:
        pool.add(times["check"].get(name, longest_test), check_job(name, command), CHECK_SLOTS)

    def test_job(test, binary):
        def work(_slots):
            results[test["name"]] = run_test(root, test, binary, log_dir, args.timeout,
                                             coverage_dir)
        return work

    def build_job(bench):
        def work(_slots):
            build = build_bench(root, bench, out_dir / "bench" / bench.replace("/", "_"),
                                flags, args.build_timeout, pool.makeflags, cache)
            builds[bench] = build
            state = "built" if build["ok"] else "BUILD FAILED"
            print(f"  {state:12} {bench:16} {build.get('seconds', 0.0):7.1f} s"
                  f"{build_detail(build)}", flush=True)
            for test in by_bench[bench]:
                if build["ok"]:
                    pool.add(test_seconds[test["name"]], test_job(test, build["binary"]))
                else:
                    results[test["name"]] = {"status": "build_error", "reason": build["reason"],
                                             "seconds": 0.0, "log": build["log"]}
        return work

    # Without recorded times, the benches with the most tests are built first
    for bench, members in by_bench.items():
        longest = max(test_seconds[t["name"]] for t in members)
        pool.add(expected_seconds(times["build"], bench) + longest, build_job(bench),
                 tie=len(members))
    pool.run()
    return builds, check_results, results


def build_detail(build):
    detail = f", {build['cpu']:7.1f} CPU s" if "cpu" in build else ""
    if "compiles" in build:
        detail += f", {build['compiled']} of {build['compiles']} units compiled"
    return detail


BUILD_KEYS = ("ok", "seconds", "cpu", "began", "ended", "compiles", "compiled")


def save_run(out_dir, stamp, started, complete, flags, builds, checks, results):
    state = {"stamp": stamp, "started": started, "complete": complete, "flags": flags,
             "builds": {bench: {key: b[key] for key in BUILD_KEYS if key in b}
                        for bench, b in builds.items()},
             "checks": checks, "results": results}
    (out_dir / RUN_FILE).write_text(json.dumps(state, indent=2) + "\n")


def load_run(out_dir):
    try:
        return json.loads((out_dir / RUN_FILE).read_text())
    except (OSError, ValueError):
        return None


def print_results(tests, known, results):
    passed = failed = known_failed = 0
    for test in tests:
        name = test["name"]
        result = results[name]
        ok = result["status"] == "passed"
        if name in known:
            if ok:
                label = "FIXED"
                result["reason"] = "listed as a known failure but passed"
                failed += 1
            else:
                listed, result["reason"] = judge_known(result, known[name]["pattern"])
                if listed:
                    label = "KNOWN"
                    known_failed += 1
                else:
                    label = "FAIL"
                    failed += 1
        elif ok:
            label = "PASS"
            passed += 1
        else:
            label = "FAIL"
            failed += 1
        detail = f"  {result['reason']}" if result.get("reason") else ""
        cpu = f" {result['cpu']:7.1f} CPU s" if "cpu" in result else ""
        print(f"{label:6} {name:32} {result['seconds']:7.1f} s{cpu}{detail}")
        if label in ("FAIL", "KNOWN", "FIXED"):
            print(f"       log: {result['log']}")
        if name in known:
            print(f"       known: {known[name]['reason']}")
    return passed, failed, known_failed


def print_cpu(builds, checks, results):
    """CPU seconds of each kind of job, and the end of the last job of each."""
    for kind, jobs in (("builds", builds), ("checks", checks), ("tests", results)):
        timed = {name: job for name, job in jobs.items() if "cpu" in job}
        if not timed:
            continue
        last = max(timed, key=lambda name: timed[name]["ended"])
        print(f"cpu {kind}: {sum(job['cpu'] for job in timed.values()):.1f} s in {len(timed)} "
              f"job(s), {sum(job['seconds'] for job in timed.values()):.1f} wall s, the last "
              f"({last}) ending at {timed[last]['ended']:.1f} s")


# -----------------------------------------------------------------------------
# Coverage report
# -----------------------------------------------------------------------------
def coverage_report(root, out_dir, tests, started):
    import coverage_report as coverage_figures

    dat_files = [out_dir / "dat" / f"{t['name']}.dat" for t in tests]
    missing = [f.stem for f in dat_files if not f.exists()]
    dat_files = [f for f in dat_files if f.exists()]
    if not dat_files:
        print("coverage: no coverage data was written")
        return False
    try:
        ok = coverage_figures.report(root, dat_files, out_dir,
                                     root / "dv" / "coverage_waivers.txt", started)
    except (OSError, ValueError, KeyError, coverage_figures.ReportError) as error:
        print(f"coverage: {error}")
        return False
    if missing:
        print(f"coverage: {len(missing)} test(s) wrote no coverage data: {' '.join(missing)}")
        return False
    return ok


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", type=Path, default=REPO,
                        help="tree holding rtl/ and dv/ (default: this repository)")
    parser.add_argument("--list", type=Path, default=None, help="test list")
    parser.add_argument("--known", type=Path, default=None, help="known failures")
    parser.add_argument("--build", type=Path, default=REPO / "build",
                        help="build folder")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--timeout", type=int, default=900, help="wall limit of one test, s")
    parser.add_argument("--build-timeout", type=int, default=1800,
                        help="wall limit of one bench build, s")
    parser.add_argument("--check", nargs=2, action="append", default=[],
                        metavar=("NAME", "COMMAND"),
                        help="also run a check outside the list, judged like a test")
    parser.add_argument("--check-timeout", type=int, default=1800,
                        help="wall limit of a check, s")
    parser.add_argument("--cache", type=Path, default=None,
                        help="ccache folder, shared by every build that names it "
                             "(default: BUILD/ccache)")
    parser.add_argument("--jobserver", type=Path, default=None,
                        help="named pipe of the make jobserver to join, whose caller "
                             "holds the slots of this run (default: start one)")
    parser.add_argument("--times", type=Path, default=TIMES,
                        help="recorded run times that order the jobs")
    parser.add_argument("--plain", action="store_true",
                        help="build without coverage instrumentation")
    parser.add_argument("--coverage", action="store_true",
                        help="report the coverage of the last full run of this tree, "
                             "running the tests first when there is none")
    parser.add_argument("--save-times", action="store_true",
                        help="write the times of the last full run to the times file")
    parser.add_argument("--only", nargs="+", default=None, help="run only these tests")
    parser.add_argument("--json", type=Path, default=None, help="write results as JSON")
    args = parser.parse_args()

    root = args.root.resolve()
    test_list = args.list or root / "dv" / "tests.list"
    known_list = args.known or root / "dv" / "known_failures.txt"
    out_dir = args.build.resolve() / "test"
    flags = VERILATOR_FLAGS + ([] if args.plain else COVERAGE_FLAGS)
    try:
        tests = read_tests(test_list)
        known = read_known(known_list)
        times = read_times(args.times)
    except (OSError, ListError, ValueError) as error:
        print(f"error: {error}")
        print("0 passed, 1 failed")
        return 1

    if args.only:
        unknown = sorted(set(args.only) - {t["name"] for t in tests})
        if unknown:
            print(f"error: not in the test list: {' '.join(unknown)}")
            print("0 passed, 1 failed")
            return 1
        tests = [t for t in tests if t["name"] in args.only]
    for name in sorted(set(known) - {t["name"] for t in tests}):
        if not args.only:
            print(f"note: known failure '{name}' is not in the test list")

    if not tests:
        print("the test list is empty")
        print("0 passed, 0 failed")
        print("known failures: 0")
        print("no test ran")
        return 1

    stamp = tree_stamp(root, flags)
    last = load_run(out_dir)
    fresh = bool(last and last["stamp"] == stamp
                 and {t["name"] for t in tests} <= set(last["results"]))

    if args.save_times:
        if not last or last["stamp"] != stamp:
            print("error: no run of make test on this tree to take the times from")
            return 1
        for kind, done in (("build", last["builds"]), ("check", last["checks"]),
                           ("test", last["results"])):
            times[kind].update({name: job.get("cpu", job["seconds"])
                                for name, job in done.items()})
        write_times(args.times, times, tests)
        print(f"wrote the times of {len(last['builds'])} build(s), {len(last['checks'])} "
              f"check(s) and {len(last['results'])} test(s) to {args.times}")
        return 0

    # The coverage figures come from the test run when it covered this tree
    if args.coverage and args.plain:
        print("error: a coverage report needs an instrumented run")
        return 1
    if args.coverage and fresh:
        print(f"coverage: taking the data of the test run started "
              f"{time.strftime('%Y-%m-%d %H:%M:%S', time.localtime(last['started']))}, "
              f"which covered this tree")
        ok = coverage_report(root, out_dir, tests, last["started"])
        return 0 if ok else 1

    started = time.time()
    out_dir.mkdir(parents=True, exist_ok=True)
    checks = [] if args.coverage else [(name, shlex.split(command))
                                        for name, command in args.check]
    cache = compiler_cache((args.cache or args.build / "ccache").resolve())
    if cache is None:
        print("ccache is not installed: every bench is compiled from scratch")
    else:
        print(f"compiler cache: {cache['CCACHE_DIR']}")
    builds, check_results, results = run_suite(root, tests, checks, out_dir, flags, args.jobs,
                                               times, args, cache)
    save_run(out_dir, stamp, started, not args.only, flags, builds, check_results, results)
    passed, failed, known_failed = print_results(tests, known, results)
    print_cpu(builds, check_results, results)

    if args.json:
        args.json.write_text(json.dumps(results, indent=2) + "\n")

    if args.coverage:
        # Judged on the coverage figures only, because make test judges the tests
        print(f"tests of this coverage run: {passed} passed, {failed} failed, "
              f"{known_failed} known")
        if all(r["status"] == "build_error" for r in results.values()):
            print("coverage: no test ran")
            return 1
        return 0 if coverage_report(root, out_dir, tests, started) else 1

    checks_ok = True
    for name, result in sorted(check_results.items()):
        ok = result["status"] == "passed"
        checks_ok = checks_ok and ok
        detail = "" if ok else f"  {result['reason']}, log: {result['log']}"
        print(f"check {name}: {'passed' if ok else 'FAILED'} in {result['seconds']:.1f} s{detail}")
    print(f"{passed} passed, {failed} failed")
    print(f"known failures: {known_failed}")
    if all(r["status"] == "build_error" for r in results.values()):
        print("no test ran")
        return 1
    return 0 if failed == 0 and checks_ok else 1


if __name__ == "__main__":
    sys.exit(main())
