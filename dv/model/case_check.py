# =============================================================================
# case_check.py : shared checks of generated kernel case files
# =============================================================================
"""Helpers of the model checks: committed case files against their generator,
and the closing verdict lines that the test runner judges."""

import argparse
import time
from pathlib import Path


def stale_cases(outputs, folder):
    """Names of generated files that are missing from folder or differ."""
    folder = Path(folder)
    return [name for name, text in outputs.items()
            if not (folder / name).exists() or (folder / name).read_text() != text]


def generate(description, outputs, folder, repo):
    """Command line of a case generator: writes every file, or with --check
    compares the committed ones, and returns the exit code."""
    parser = argparse.ArgumentParser(description=description)
    parser.add_argument("--check", action="store_true",
                        help="compare the committed files instead of writing them")
    args = parser.parse_args()
    files = outputs()
    if args.check:
        stale = stale_cases(files, folder)
        if stale:
            print(f"out of date: {', '.join(stale)}")
            return 1
        return 0
    for name, text in files.items():
        path = Path(folder) / name
        path.parent.mkdir(parents=True, exist_ok=True)
        path.write_text(text)
        print(f"wrote {path.relative_to(repo)}")
    return 0


def check_committed(failures, outputs, folder):
    """Records a failure when a committed case differs from the generator, and
    returns the stale names."""
    stale = stale_cases(outputs, folder)
    if stale:
        failures.append(f"committed cases out of date: {', '.join(stale)}")
    return stale


def verdict(failures, title, start):
    """Prints the run time and the verdict, and returns the exit code."""
    print(f"checks took {time.monotonic() - start:.1f} s")
    for failure in failures:
        print(f"TEST FAILED: {failure}")
    if failures:
        return 1
    print(f"TEST PASSED: {title}")
    return 0
