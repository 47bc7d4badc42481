#!/usr/bin/env python3
# =============================================================================
# run.py : apply each mutant to a copy of rtl/ and run its test
# =============================================================================
"""Runs the mutant table against copies of rtl/."""

import argparse
import json
import os
import shutil
import subprocess
import sys
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
TABLE = REPO / "mutants" / "table.tsv"
RUNNER = REPO / "dv" / "run_tests.py"
COLUMNS = ["id", "unit", "file", "line", "old", "new", "test", "live"]

sys.path.insert(0, str(RUNNER.parent))
import run_tests  # noqa: E402


def read_table():
    if not TABLE.exists():
        return []
    lines = TABLE.read_text().splitlines()
    if not lines or lines[0].split("\t") != COLUMNS:
        sys.exit(f"error: {TABLE.relative_to(REPO)} must start with the header "
                 f"{' '.join(COLUMNS)}")
    rows = []
    for number, raw in enumerate(lines[1:], 2):
        if not raw.strip():
            continue
        fields = raw.split("\t")
        if len(fields) != len(COLUMNS):
            sys.exit(f"error: table line {number} has {len(fields)} columns")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def make_tree(folder):
    """A tree beside the repository: its own rtl/, everything else linked."""
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    shutil.copytree(REPO / "rtl", folder / "rtl")
    for entry in REPO.iterdir():
        if entry.name not in ("rtl", "build", ".git"):
            (folder / entry.name).symlink_to(entry)


def run_test(tree, test, jobserver, timeout, cache):
    result_file = tree / "result.json"
    command = [sys.executable, str(RUNNER), "--root", str(tree), "--build", str(tree / "build"),
               "--only", test, "--jobs", "1", "--jobserver", str(jobserver),
               "--timeout", str(timeout), "--cache", str(cache), "--known", os.devnull,
               "--json", str(result_file)]
    log = subprocess.run(command, capture_output=True, text=True, stdin=subprocess.DEVNULL)
    (tree / "runner.log").write_text(log.stdout + log.stderr)
    # The simulator build of each copy is large: keep only the logs and the verdict
    shutil.rmtree(tree / "build" / "test" / "bench", ignore_errors=True)
    if not result_file.exists():
        return {"status": "runner_error", "reason": f"runner exit {log.returncode}"}
    result = json.loads(result_file.read_text())[test]
    run = run_tests.load_run(tree / "build" / "test")
    if run and len(run["builds"]) == 1:
        result["build"] = next(iter(run["builds"].values()))
    return result


def cost(result):
    """What a copy compiled, and the CPU seconds of its build and test."""
    build = result.get("build")
    if not build or "cpu" not in build or "cpu" not in result:
        return ""
    units = f", {build['compiled']}/{build['compiles']} units" if "compiles" in build else ""
    return (f"  [build {build['seconds']:.0f} s {build['cpu']:.0f} CPU s{units}, "
            f"test {result['seconds']:.0f} s {result['cpu']:.0f} CPU s]")


def baseline(test, build, jobserver, timeout, cache):
    tree = build / "baseline" / test
    make_tree(tree)
    return run_test(tree, test, jobserver, timeout, cache)


def reused_baselines(test_build, tests):
    """Verdicts of the last test run, when it ran on this very tree."""
    last = run_tests.load_run(test_build.resolve() / "test")
    if not last:
        return {}, "no test run"
    if last["stamp"] != run_tests.tree_stamp(REPO, last["flags"]):
        return {}, "the tree changed after the test run"
    return {test: last["results"][test] for test in tests if test in last["results"]}, ""


def expected_seconds(tests, times):
    """Bench build and test time of each test, from the recorded times, and
    the number of tests of its bench, which ranks the jobs without times."""
    listed = run_tests.read_tests(REPO / "dv" / "tests.list")
    benches = {t["name"]: t["bench"] for t in listed}
    sizes = {}
    for test in listed:
        sizes[test["bench"]] = sizes.get(test["bench"], 0) + 1
    return {test: (run_tests.expected_seconds(times["build"], benches.get(test, ""))
                   + run_tests.expected_seconds(times["test"], test),
                   sizes.get(benches.get(test), 0)) for test in tests}


def apply_row(row, tree):
    """Writes a copy of the design to tree with the row's new text in place of
    its old text, and returns why the row no longer applies, or ""."""
    make_tree(tree)
    target = tree / row["file"]
    if not target.exists():
        return f"{row['file']} is gone"
    lines = target.read_text().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index] != row["old"]:
        # Edits above the line move it: accept the old text once elsewhere in the file
        places = [number for number, text in enumerate(lines) if text == row["old"]]
        if len(places) != 1:
            return f"line {row['line']} no longer holds the old text"
        index = places[0]
    lines[index] = row["new"]
    target.write_text("\n".join(lines))
    return ""


def mutate(row, build, jobserver, timeout, cache):
    tree = build / row["id"]
    stale = apply_row(row, tree)
    if stale:
        return {"status": "stale", "reason": stale}
    return run_test(tree, row["test"], jobserver, timeout, cache)


VERDICTS = {
    "failed": "killed",
    "passed": "SURVIVED",
    "build_error": "BUILD ERROR",
    "timeout": "TIME-OUT",
    "stale": "STALE",
    "runner_error": "RUNNER ERROR",
}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", type=Path, default=REPO / "build" / "mutants")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--timeout", type=int, default=300, help="wall limit of one test, s")
    parser.add_argument("--cache", type=Path, default=REPO / "build" / "ccache",
                        help="ccache folder of the test run, whose objects the copies reuse")
    parser.add_argument("--live-only", action="store_true", help="only rows marked live")
    parser.add_argument("--only", nargs="+", default=None, help="only these mutant ids")
    parser.add_argument("--baseline", type=Path, default=None,
                        help="build folder of a test run whose verdicts serve as "
                             "baselines when it ran on this tree")
    args = parser.parse_args()

    rows = read_table()
    if args.live_only:
        rows = [row for row in rows if row["live"] == "yes"]
    if args.only:
        rows = [row for row in rows if row["id"] in args.only]
    if not rows:
        print("no mutant to run: the table has no matching row")
        return 1

    build = args.build.resolve()
    build.mkdir(parents=True, exist_ok=True)
    cache = args.cache.resolve()

    # A mutant counts only against a test that passes on the unchanged design.
    # A baseline is run only when the test run did not cover this tree.
    tests = sorted({row["test"] for row in rows})
    bases, reason = ({}, "no test run given")
    if args.baseline:
        bases, reason = reused_baselines(args.baseline, tests)
    if bases:
        print(f"baselines of {len(bases)} test(s) taken from the test run in {args.baseline}")
    elif reason:
        print(f"baselines are run here: {reason}")
    try:
        seconds = expected_seconds(tests, run_tests.read_times(run_tests.TIMES))
    except (OSError, ValueError, run_tests.ListError) as error:
        print(f"error: {error}")
        return 1

    # Every job is queued longest first, and a row waits for no baseline. A
    # job holds one slot, and its build takes the free slots of the pool's
    # jobserver for the units that the cache does not hold.
    pool = run_tests.Pool(max(1, args.jobs), build)
    outcomes = {}

    def job(key, function, *arguments):
        def work(_slots):
            outcomes[key] = function(*arguments, build, pool.jobserver, args.timeout, cache)
        return work

    for test in tests:
        if test not in bases:
            pool.add(seconds[test][0], job(("baseline", test), baseline, test),
                     tie=seconds[test][1])
    for row in rows:
        pool.add(seconds[row["test"]][0], job(("row", row["id"]), mutate, row),
                 tie=seconds[row["test"]][1])
    pool.run()
    bases.update({name: result for (kind, name), result in outcomes.items()
                  if kind == "baseline"})
    for test in tests:
        result = bases[test]
        state = "passes" if result["status"] == "passed" else f"FAILS ({result['reason']})"
        print(f"baseline {test}: {state}")

    results = {}
    for row in rows:
        if bases[row["test"]]["status"] == "passed":
            results[row["id"]] = outcomes[("row", row["id"])]
        else:
            results[row["id"]] = {"status": "no_baseline", "reason": "its test fails unchanged"}

    counts = {}
    for row in rows:
        result = results[row["id"]]
        verdict = VERDICTS.get(result["status"], "NO BASELINE")
        counts[verdict] = counts.get(verdict, 0) + 1
        detail = f"  {result.get('reason', '')}" if verdict != "SURVIVED" else ""
        print(f"{row['id']:6} {verdict:13} {row['unit']:8} {row['file']}:{row['line']}"
              f"  {row['test']}{detail}{cost(result)}")

    jobs = [result for result in outcomes.values() if "cpu" in result.get("build", {})]
    print(f"cpu: {sum(job['build']['cpu'] + job.get('cpu', 0.0) for job in jobs):.1f} s in "
          f"the builds and tests of {len(jobs)} copies")
    (build / "results.json").write_text(json.dumps(
        {f"{kind} {name}": result for (kind, name), result in outcomes.items()}, indent=2) + "\n")

    killed = counts.get("killed", 0)
    print(f"{killed} killed, {len(rows) - killed} not killed "
          f"({', '.join(f'{count} {name.lower()}' for name, count in sorted(counts.items()))})")
    return 0 if killed == len(rows) else 1


if __name__ == "__main__":
    sys.exit(main())
