#!/usr/bin/env python3
# =============================================================================
# prove.py : prove a mutant row equivalent with eqy
# =============================================================================
"""Applies a mutant row to a copy of rtl/ and runs each eqy proof of that row
(mutants/equiv/ROW-*.eqy) against the unchanged design."""

import argparse
import shutil
import subprocess
import sys
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
PROOFS = REPO / "mutants" / "equiv"

sys.path.insert(0, str(Path(__file__).resolve().parent))
import run  # noqa: E402


def prove(config, tree, folder, jobs):
    text = config.read_text().replace("{gold}", str(REPO)).replace("{gate}", str(tree))
    script = folder / config.name
    script.write_text(text)
    workdir = folder / config.stem
    if workdir.exists():
        shutil.rmtree(workdir)
    log = folder / f"{config.stem}.log"
    with log.open("w") as out:
        result = subprocess.run(["eqy", "-j", str(jobs), "-d", str(workdir), str(script)],
                                stdout=out, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL)
    lines = log.read_text().splitlines()
    proved = sum("Proved equivalence of partition" in line for line in lines)
    unproved = [line for line in lines if "Could not prove" in line or "ERROR" in line]

    # Only a PASS file with no unproved partition counts
    if result.returncode != 0 or unproved or not (workdir / "PASS").exists():
        reason = unproved[0] if unproved else f"eqy exit {result.returncode}, no PASS"
        return False, f"{proved} partitions proved, {reason}"
    return True, f"{proved} partitions proved"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("row", help="mutant id, for example M061")
    parser.add_argument("--build", type=Path, default=REPO / "build" / "mutants" / "prove")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--only", nargs="+", default=None,
                        help="only these proofs, for example M061-n")
    args = parser.parse_args()

    rows = [row for row in run.read_table() if row["id"] == args.row]
    if not rows:
        print(f"error: no row {args.row} in the table")
        return 1
    configs = sorted(PROOFS.glob(f"{args.row}-*.eqy"))
    if args.only:
        configs = [config for config in configs if config.stem in args.only]
    if not configs:
        print(f"error: no proof of {args.row} in {PROOFS.relative_to(REPO)}")
        return 1
    if shutil.which("eqy") is None:
        print("error: eqy is not installed")
        return 1

    folder = args.build.resolve() / args.row
    stale = run.apply_row(rows[0], folder / "tree")
    if stale:
        print(f"{args.row} STALE  {stale}")
        return 1

    passed = True
    for config in configs:
        equal, detail = prove(config, folder / "tree", folder, args.jobs)
        passed &= equal
        print(f"{config.stem:12} {'PROVED' if equal else 'NOT PROVED':11} {detail}")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
