#!/usr/bin/env python3
# =============================================================================
# run.py : apply each mutant to a copy of rtl/ and run its test
# =============================================================================
"""Runs the mutant table against copies of rtl/."""

import argparse
import concurrent.futures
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


def run_test(tree, test, jobs, timeout):
    result_file = tree / "result.json"
    command = [sys.executable, str(RUNNER), "--root", str(tree), "--build", str(tree / "build"),
               "--only", test, "--jobs", str(jobs), "--timeout", str(timeout),
               "--known", os.devnull, "--json", str(result_file)]
    log = subprocess.run(command, capture_output=True, text=True, stdin=subprocess.DEVNULL)
    (tree / "runner.log").write_text(log.stdout + log.stderr)
    # The simulator build of each copy is large: keep only the logs and the verdict
    shutil.rmtree(tree / "build" / "test" / "bench", ignore_errors=True)
    if not result_file.exists():
        return {"status": "runner_error", "reason": f"runner exit {log.returncode}"}
    return json.loads(result_file.read_text())[test]


def baseline(test, build, jobs, timeout):
    tree = build / "baseline" / test
    make_tree(tree)
    return run_test(tree, test, jobs, timeout)


def mutate(row, build, jobs, timeout):
    tree = build / row["id"]
    make_tree(tree)
    target = tree / row["file"]
    if not target.exists():
        return {"status": "stale", "reason": f"{row['file']} is gone"}
    lines = target.read_text().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index] != row["old"]:
        # Edits above the line move it: accept the old text once elsewhere in the file
        places = [number for number, text in enumerate(lines) if text == row["old"]]
        if len(places) != 1:
            return {"status": "stale", "reason": f"line {row['line']} no longer holds the old text"}
        index = places[0]
    lines[index] = row["new"]
    target.write_text("\n".join(lines))
    return run_test(tree, row["test"], jobs, timeout)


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
    parser.add_argument("--live-only", action="store_true", help="only rows marked live")
    parser.add_argument("--only", nargs="+", default=None, help="only these mutant ids")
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

    # A mutant counts only against a test that passes on the unchanged design
    tests = sorted({row["test"] for row in rows})
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        bases = dict(zip(tests, pool.map(
            lambda test: baseline(test, build, 1, args.timeout), tests)))
    for test, result in bases.items():
        state = "passes" if result["status"] == "passed" else f"FAILS ({result['reason']})"
        print(f"baseline {test}: {state}")

    runnable = [row for row in rows if bases[row["test"]]["status"] == "passed"]
    results = {row["id"]: {"status": "no_baseline", "reason": "its test fails unchanged"}
               for row in rows if row not in runnable}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(mutate, row, build, 1, args.timeout): row["id"]
                   for row in runnable}
        for future in concurrent.futures.as_completed(futures):
            results[futures[future]] = future.result()

    counts = {}
    for row in rows:
        result = results[row["id"]]
        verdict = VERDICTS.get(result["status"], "NO BASELINE")
        counts[verdict] = counts.get(verdict, 0) + 1
        detail = f"  {result.get('reason', '')}" if verdict != "SURVIVED" else ""
        print(f"{row['id']:6} {verdict:13} {row['unit']:8} {row['file']}:{row['line']}"
              f"  {row['test']}{detail}")

    killed = counts.get("killed", 0)
    print(f"{killed} killed, {len(rows) - killed} not killed "
          f"({', '.join(f'{count} {name.lower()}' for name, count in sorted(counts.items()))})")
    return 0 if killed == len(rows) else 1


if __name__ == "__main__":
    sys.exit(main())
