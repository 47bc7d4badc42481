#!/usr/bin/env python3
# =============================================================================
# run.py : run every proof task and the SVA copies in simulation
# =============================================================================
"""Runs the SymbiYosys tasks under formal/ and the simulation copies of their properties."""

import argparse
import concurrent.futures
import os
import re
import signal
import subprocess
import sys
import time
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
FORMAL = REPO / "formal"

PROOF_TIMEOUT = 600
SIM_TIMEOUT = 300

# Each simulation copy runs on a unit bench: name, bench list, top, seed, plusargs, bound files
SIMS = [
    ("loop_loops", "dv/fetch/bench.f", "tb_fetch", 1, ["+test=loops"],
     ["formal/loop/cas_loop_sva.sv", "formal/loop/cas_loop_sva_bind.sv"]),
    ("loop_random", "dv/fetch/bench.f", "tb_fetch", 2, ["+test=random"],
     ["formal/loop/cas_loop_sva.sv", "formal/loop/cas_loop_sva_bind.sv"]),
    ("mpu_random", "dv/lsu/bench.f", "tb_lsu", 1, [],
     ["formal/mpu/cas_mpu_sva.sv", "formal/mpu/cas_mpu_lookup_sva.sv",
      "formal/mpu/cas_mpu_sva_bind.sv"]),
    ("ecc_code", "formal/ecc/cas_ecc_sva.f", "cas_ecc_sva", 1, [], []),
    ("icache_random", "dv/icache/bench.f", "tb_icache", 1, ["+test=random", "+seed=1"],
     ["formal/icache/cas_icache_track.sv", "formal/icache/cas_icache_track_bind.sv",
      "formal/icache/cas_icache_lru.sv", "formal/icache/cas_icache_lru_bind.sv"]),
    ("icache_core_reset", "dv/icache/bench.f", "tb_icache", 4, ["+test=core_reset", "+seed=4"],
     ["formal/icache/cas_icache_track.sv", "formal/icache/cas_icache_track_bind.sv",
      "formal/icache/cas_icache_lru.sv", "formal/icache/cas_icache_lru_bind.sv"]),
    ("icache_replace", "dv/icache/bench.f", "tb_icache", 7, ["+test=replace", "+seed=7"],
     ["formal/icache/cas_icache_track.sv", "formal/icache/cas_icache_track_bind.sv",
      "formal/icache/cas_icache_lru.sv", "formal/icache/cas_icache_lru_bind.sv"]),
]

HITS_LINE = re.compile(r"^SVA-HITS (\S+) (\S+) (\d+)\s*$")


# -----------------------------------------------------------------------------
# Proof tasks
# -----------------------------------------------------------------------------
def sby_sections(path):
    sections = {}
    name = None
    for raw in path.read_text().splitlines():
        line = raw.strip()
        match = re.fullmatch(r"\[(\w+)\]", line)
        if match:
            name = match.group(1)
            sections[name] = []
        elif name and line and not line.startswith("#"):
            sections[name].append(line)
    return sections


def task_options(lines, task):
    options = {}
    for line in lines:
        if ":" in line:
            tags, _, rest = line.partition(":")
            if task not in tags.split():
                continue
            line = rest.strip()
        key, _, value = line.partition(" ")
        options[key] = value.strip()
    return options


def find_proofs():
    proofs = []
    for path in sorted(FORMAL.glob("*/*.sby")):
        sections = sby_sections(path)
        tasks = sections.get("tasks") or [""]
        for task in tasks:
            options = task_options(sections.get("options", []), task)
            proofs.append({
                "file": path,
                "task": task,
                "mode": options.get("mode", "?"),
                "depth": options.get("depth", "?"),
            })
    return proofs


def run_limited(command, cwd, log, timeout):
    with open(log, "w") as out:
        process = subprocess.Popen(command, cwd=cwd, stdout=out, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            return process.wait(timeout=timeout), False
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None, True


def run_proof(proof, build):
    unit = proof["file"].parent.name
    name = f"{unit}/{proof['file'].stem}" + (f":{proof['task']}" if proof["task"] else "")
    work = build / f"{unit}_{proof['file'].stem}_{proof['task'] or 'default'}"
    log = build / f"{work.name}.log"
    command = ["sby", "-f", "-d", str(work), proof["file"].name]
    if proof["task"]:
        command.append(proof["task"])
    start = time.monotonic()
    try:
        code, timed_out = run_limited(command, proof["file"].parent, log, PROOF_TIMEOUT)
    except OSError as error:
        return name, False, f"could not start: {error}", 0.0
    seconds = time.monotonic() - start
    status_file = work / "status"
    status = status_file.read_text().split()[0] if status_file.exists() else "NONE"
    if timed_out:
        verdict = f"timed out after {PROOF_TIMEOUT} s"
    elif code == 0 and status == "PASS":
        verdict = None
    else:
        verdict = f"status {status}, exit {code}, see {log.relative_to(REPO)}"
    mode = "k-induction" if proof["mode"] == "prove" else proof["mode"]
    detail = f"{mode} depth {proof['depth']}"
    return name, verdict is None, verdict or detail, seconds


# -----------------------------------------------------------------------------
# Simulation copies
# -----------------------------------------------------------------------------
def run_sim(sim, build, template):
    name, bench, top, seed, plusargs, bound = sim
    label = f"sva/{name}"
    if not template:
        return label, False, "no simulator command given (--sim)", 0.0, []
    folder = build / f"sva_{name}"
    folder.mkdir(parents=True, exist_ok=True)
    files = []
    for raw in (REPO / bench).read_text().splitlines():
        line = raw.strip()
        if line and not line.startswith("//") and not line.startswith("#"):
            files.append(str(REPO / line))
    files += [str(REPO / path) for path in bound]
    listing = folder / "files.f"
    listing.write_text("\n".join(files) + "\n")
    command = template.format(files=listing, top=top, seed=seed).split() + plusargs
    log = folder / "sim.log"
    start = time.monotonic()
    try:
        code, timed_out = run_limited(command, folder, log, SIM_TIMEOUT)
    except OSError as error:
        return label, False, f"could not start: {error}", 0.0, []
    seconds = time.monotonic() - start
    text = log.read_text(errors="replace").splitlines()
    hits = [HITS_LINE.match(line) for line in text]
    hits = [match.groups() for match in hits if match]
    passed_line = any(line.startswith("TEST PASSED") for line in text)
    failed_line = any(line.startswith("TEST FAILED") for line in text)
    if timed_out:
        return label, False, f"timed out after {SIM_TIMEOUT} s", seconds, hits
    if code != 0 or failed_line or not passed_line:
        return label, False, f"exit {code}, see {log.relative_to(REPO)}", seconds, hits
    if not hits:
        detail = "no exercise counts printed, so the checkers did not run"
        return label, False, detail, seconds, hits
    idle = [f"{unit}.{item}" for unit, item, count in hits if int(count) == 0]
    detail = f"simulation seed {seed}"
    if idle:
        detail += ", not exercised in this run: " + ", ".join(idle)
    return label, True, detail, seconds, hits


# A property counts as exercised if any run of its checker reached it
def exercise_results(all_hits):
    totals = {}
    for unit, item, count in all_hits:
        totals.setdefault(unit, {}).setdefault(item, 0)
        totals[unit][item] += int(count)
    results = []
    for unit, items in sorted(totals.items()):
        idle = [item for item, count in items.items() if count == 0]
        if idle:
            results.append((f"sva/{unit}", False, "never exercised: " + ", ".join(idle)))
        else:
            results.append((f"sva/{unit}", True, f"all {len(items)} exercise counts above zero"))
    return results


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build/formal", help="work folder")
    parser.add_argument("--jobs", type=int, default=2, help="tasks run at once")
    parser.add_argument("--sim", default="",
                        help="simulator command with {files}, {top} and {seed}")
    parser.add_argument("--only", default="", help="run only names containing this text")
    args = parser.parse_args()

    build = (REPO / args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)

    jobs = [("proof", proof) for proof in find_proofs()]
    jobs += [("sim", sim) for sim in SIMS]
    if args.only:
        jobs = [job for job in jobs if args.only in str(job[1])]
    if not jobs:
        sys.exit("error: nothing to run")

    start = time.monotonic()
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = []
        for kind, item in jobs:
            if kind == "proof":
                futures.append(pool.submit(run_proof, item, build))
            else:
                futures.append(pool.submit(run_sim, item, build, args.sim))
        all_hits = []
        for future in futures:
            name, passed, detail, seconds, *hits = future.result()
            if hits:
                all_hits += hits[0]
            results.append(passed)
            mark = "PASS" if passed else "FAIL"
            print(f"{mark}  {name:34s} {detail}  ({seconds:.1f} s)", flush=True)

    for name, passed, detail in exercise_results(all_hits):
        results.append(passed)
        mark = "PASS" if passed else "FAIL"
        print(f"{mark}  {name:34s} {detail}", flush=True)

    passed = sum(results)
    failed = len(results) - passed
    print(f"{passed} passed, {failed} failed in {time.monotonic() - start:.0f} s")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
