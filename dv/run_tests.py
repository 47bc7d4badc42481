#!/usr/bin/env python3
# =============================================================================
# run_tests.py : build the benches and run the test list
# =============================================================================
"""Builds and runs the Cascais-DSP test list."""

import argparse
import concurrent.futures
import json
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent

VERILATOR_FLAGS = [
    "--binary",
    "--timing",
    "--assert",
    "--x-assign", "unique",
    "--x-initial", "unique",
    "-Wno-fatal",
]
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]

PASS_LINE = re.compile(r"^TEST PASSED\b")
ERROR_LINES = [
    re.compile(r"^\s*(\[[^\]]*\]\s*)?%(Error|Fatal)"),
    re.compile(r"^\s*\[ERROR\]"),
    re.compile(r"Assertion failed"),
    re.compile(r"^TEST FAILED"),
]
TOP_LINE = re.compile(r"^\s*//\s*top:\s*(\w+)\s*$")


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


def read_known(path):
    known = {}
    if not path.exists():
        return known
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        fields = line.split(None, 1)
        if len(fields) < 2:
            raise ListError(f"{path}:{number}: a known failure needs a name and a reason")
        known[fields[0]] = fields[1]
    return known


def bench_top(bench_file):
    with bench_file.open() as handle:
        first = handle.readline()
    match = TOP_LINE.match(first)
    if not match:
        raise ListError(f"{bench_file}: first line must be '// top: MODULE'")
    return match.group(1)


# -----------------------------------------------------------------------------
# Build and run
# -----------------------------------------------------------------------------
def run_limited(command, cwd, log_path, timeout):
    """Run a command in its own process group, killing the group on time-out."""
    with open(log_path, "w") as log:
        process = subprocess.Popen(
            command, cwd=cwd, stdout=log, stderr=subprocess.STDOUT,
            stdin=subprocess.DEVNULL, start_new_session=True)
        try:
            return process.wait(timeout=timeout), False
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None, True


def build_bench(root, bench, out_dir, build_jobs, coverage, timeout):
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
    command = ["verilator", *VERILATOR_FLAGS, *(COVERAGE_FLAGS if coverage else []),
               "--top-module", top, "-f", str(bench_file.relative_to(root)),
               "-Mdir", str(out_dir / "obj"), "-o", "sim", "--build-jobs", str(build_jobs)]
    (out_dir / "command.txt").write_text(" ".join(command) + "\n")
    code, timed_out = run_limited(command, root, log_path, timeout)
    binary = out_dir / "obj" / "sim"
    if timed_out:
        return {"ok": False, "reason": f"build time-out after {timeout} s", "log": str(log_path)}
    if code != 0 or not binary.exists():
        return {"ok": False, "reason": f"build failed (exit {code})", "log": str(log_path)}
    return {"ok": True, "binary": str(binary), "log": str(log_path)}


def judge(log_text, code):
    lines = log_text.splitlines()
    for line in lines:
        for pattern in ERROR_LINES:
            if pattern.search(line):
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
    start = time.monotonic()
    code, timed_out = run_limited(command, root, log_path, timeout)
    seconds = time.monotonic() - start
    if timed_out:
        return {"status": "timeout", "reason": f"wall-clock time-out after {timeout} s",
                "seconds": seconds, "log": str(log_path)}
    passed, reason = judge(log_path.read_text(errors="replace"), code)
    return {"status": "passed" if passed else "failed", "reason": reason,
            "seconds": seconds, "log": str(log_path)}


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
    parser.add_argument("--timeout", type=int, default=300, help="wall limit of one test, s")
    parser.add_argument("--build-timeout", type=int, default=1800,
                        help="wall limit of one bench build, s")
    parser.add_argument("--coverage", action="store_true",
                        help="coverage build, merged report")
    parser.add_argument("--only", nargs="+", default=None, help="run only these tests")
    parser.add_argument("--json", type=Path, default=None, help="write results as JSON")
    args = parser.parse_args()

    root = args.root.resolve()
    test_list = args.list or root / "dv" / "tests.list"
    known_list = args.known or root / "dv" / "known_failures.txt"
    try:
        tests = read_tests(test_list)
        known = read_known(known_list)
    except (OSError, ListError) as error:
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

    started = time.time()
    kind = "coverage" if args.coverage else "test"
    out_dir = args.build.resolve() / kind
    if out_dir.exists():
        for stale in ("logs", "dat"):
            shutil.rmtree(out_dir / stale, ignore_errors=True)
    log_dir = out_dir / "logs"
    log_dir.mkdir(parents=True, exist_ok=True)
    coverage_dir = None
    if args.coverage:
        coverage_dir = out_dir / "dat"
        coverage_dir.mkdir(parents=True, exist_ok=True)

    # Builds, one per bench
    benches = sorted({t["bench"] for t in tests})
    workers = max(1, min(len(benches), args.jobs))
    build_jobs = max(1, args.jobs // workers)
    print(f"building {len(benches)} bench(es) with {workers} worker(s)", flush=True)
    builds = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        futures = {
            pool.submit(build_bench, root, bench, out_dir / "bench" / bench.replace("/", "_"),
                        build_jobs, args.coverage, args.build_timeout): bench
            for bench in benches}
        for future in concurrent.futures.as_completed(futures):
            bench = futures[future]
            builds[bench] = future.result()
            state = "built" if builds[bench]["ok"] else "BUILD FAILED"
            print(f"  {state:12} {bench}", flush=True)

    # Tests
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {}
        for test in tests:
            build = builds[test["bench"]]
            if not build["ok"]:
                results[test["name"]] = {"status": "build_error", "reason": build["reason"],
                                         "seconds": 0.0, "log": build["log"]}
                continue
            futures[pool.submit(run_test, root, test, build["binary"], log_dir,
                                args.timeout, coverage_dir)] = test["name"]
        for future in concurrent.futures.as_completed(futures):
            results[futures[future]] = future.result()

    # Report
    passed = failed = known_failed = 0
    for test in tests:
        name = test["name"]
        result = results[name]
        ok = result["status"] == "passed"
        if name in known:
            if ok:
                label = "FIXED"
                result["reason"] = "listed as a known failure but passed"
            else:
                label = "KNOWN"
                known_failed += 1
        elif ok:
            label = "PASS"
            passed += 1
        else:
            label = "FAIL"
            failed += 1
        detail = f"  {result['reason']}" if result.get("reason") else ""
        print(f"{label:6} {name:32} {result['seconds']:7.1f} s{detail}")
        if label in ("FAIL", "KNOWN"):
            print(f"       log: {result['log']}")
        if label == "KNOWN":
            print(f"       known: {known[name]}")

    coverage_ok = True
    if args.coverage:
        coverage_ok = coverage_report(root, out_dir, tests, started)

    if args.json:
        args.json.write_text(json.dumps(results, indent=2) + "\n")

    print(f"{passed} passed, {failed} failed")
    print(f"known failures: {known_failed}")
    if all(r["status"] == "build_error" for r in results.values()):
        print("no test ran")
        return 1
    return 0 if failed == 0 and coverage_ok else 1


if __name__ == "__main__":
    sys.exit(main())
