#!/usr/bin/env python3
# =============================================================================
# planted.py : run the proofs against deliberate test bugs
# =============================================================================
"""Applies each deliberate test bug to a copy of rtl/ and checks that its proof fails."""

import argparse
import shutil
import subprocess
import sys
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
TIMEOUT = 400

# Deliberate test bugs, never part of the design: file, old text, new text, proof, task, property
BUGS = [
    ("rtl/mpu/cas_mpu_lookup.sv", "|first_ok && |last_ok", "|first_ok",
     "mpu/cas_mpu_lookup.sby", "lookup", "a_allow_contained"),
    ("rtl/mpu/cas_mpu_lookup.sv", "port.addr_last >= port.addr_first && ", "",
     "mpu/cas_mpu_lookup.sby", "lookup", "a_allow_contained"),
    ("rtl/mpu/cas_mpu_lookup.sv", "MPU_READ:  grants[region] = rgn_en[region] && rights[0]",
     "MPU_READ:  grants[region] = rgn_en[region] && rights[1]",
     "mpu/cas_mpu_lookup.sby", "lookup", "a_deny_exact"),
    ("rtl/mpu/cas_mpu_lookup.sv", "first_gran <= rgn_last[region];",
     "first_gran < rgn_last[region];", "mpu/cas_mpu_lookup.sby", "lookup", "a_deny_exact"),
    ("rtl/mpu/cas_mpu.sv", "(ls_pending || host_pending || dma_pending));",
     "(ls_pending || host_pending));", "mpu/cas_mpu.sby", "bmc", "a_no_write_while_pending"),
    ("rtl/mpu/cas_mpu.sv", "if ((on_mpu || on_irq) && mpu_rb.we && mpu_rb.host && lock_q)",
     "if (on_irq && mpu_rb.we && mpu_rb.host && lock_q)",
     "mpu/cas_mpu.sby", "bmc", "a_locked_host_write"),
    ("rtl/mpu/cas_mpu.sv", "stopped_q   <= stopped_q || double_fault;",
     "stopped_q   <= double_fault;", "mpu/cas_mpu.sby", "bmc", "a_fault_held"),
    ("rtl/mpu/cas_mpu.sv", "assign dma.allow = dma_allow_q;",
     "assign dma.allow = dma_check.allow;", "mpu/cas_mpu.sby", "bmc", "a_dma_answer"),
    ("rtl/fetch/cas_fetch_pkg.sv", "if (hit0 && !back1) begin", "if (hit0) begin",
     "loop/cas_loop.sby", "prove", "a_state_model"),
    ("rtl/fetch/cas_fetch_pkg.sv", "loop.count > loop_step(loop.elem);",
     "loop.count >= loop_step(loop.elem);", "loop/cas_loop.sby", "prove", "a_back_above_step"),
    ("rtl/fetch/cas_fetch_pkg.sv",
     "end else if (back0) begin\n      result.back    = 1'b1;\n"
     "      result.next_pc = loops[0].start_pc;",
     "end else if (back0) begin\n      result.back    = 1'b1;\n"
     "      result.next_pc = loops[0].end_pc;",
     "loop/cas_loop.sby", "prove", "a_next_pc"),
    ("rtl/fetch/cas_fetch_pkg.sv", "mask &= LANES'((9'd1 << loops[n].count[3:0]) - 9'd1);",
     "mask &= LANES'((9'd2 << loops[n].count[3:0]) - 9'd1);",
     "loop/cas_loop.sby", "prove", "a_tail_mask"),
    ("rtl/dtcm/cas_ecc_dec.sv", "flip[d] = (syndrome == column);",
     "flip[d] = (syndrome[5:0] == column[5:0]);", "ecc/cas_ecc.sby", "prove", "a_double"),
    ("rtl/dtcm/cas_ecc_dec.sv", "assign uncorrectable = (syndrome != '0) && !corrected;",
     "assign uncorrectable = (syndrome != '0) && !data_hit;", "ecc/cas_ecc.sby", "prove",
     "a_single"),
    ("rtl/dtcm/cas_ecc_enc.sv", "check[c] = ^(data & ECC_ROWS[c]);",
     "check[c] = ^(data & ECC_ROWS[c]) ^ data[c];", "ecc/cas_ecc.sby", "prove", "a_clean"),
    ("rtl/fetch/cas_icache.sv", "slot_full[h] && !slot_dropped[h] && !slot_error[h] && !drop[h]",
     "slot_full[h] && !slot_error[h] && !drop[h]", "icache/cas_icache.sby", "bmc", "a_taken_valid"),
    ("rtl/fetch/cas_icache.sv", "half_data[h] = slot_buffer[h];",
     "half_data[h] = slot_buffer[0];", "icache/cas_icache.sby", "bmc", "a_taken_data"),
    ("rtl/fetch/cas_icache.sv", "slot_full[h] && !slot_dropped[h] && !slot_error[h] && !drop[h]",
     "slot_full[h] && !slot_dropped[h] && !drop[h]", "icache/cas_icache.sby", "bmc",
     "a_taken"),
    ("rtl/fetch/cas_icache.sv", "f2_way_q[h]     <= way_hit[h][1];",
     "f2_way_q[h]     <= way_hit[h][0];", "icache/cas_icache.sby", "bmc", "a_taken_data"),
    ("rtl/fetch/cas_icache.sv", "install_way[h] = lru_q[h][install_set[h]];",
     "install_way[h] = 1'b0;", "icache/cas_icache.sby", "lru", "a_lru_victim"),
    ("rtl/fetch/cas_icache.sv", "valid_q[inv_target_q[0]][w][inv_set] <= 1'b0;",
     "valid_q[inv_target_q[0]][1-w][inv_set] <= 1'b0;", "icache/cas_icache.sby", "bmc",
     "a_taken_valid"),
]


def run_bug(number, bug, build):
    path, old, new, proof, task, prop = bug
    work = build / f"bug{number}"
    if work.exists():
        shutil.rmtree(work)
    shutil.copytree(REPO / "rtl", work / "rtl")
    shutil.copytree(REPO / "formal", work / "formal",
                    ignore=shutil.ignore_patterns("*.py", "__pycache__"))
    target = work / path
    text = target.read_text()
    if text.count(old) != 1:
        return False, f"text to replace found {text.count(old)} times in {path}"
    target.write_text(text.replace(old, new))
    sby = work / "formal" / proof
    try:
        result = subprocess.run(["sby", "-f", "-d", str(work / "out"), sby.name, task],
                                cwd=sby.parent, capture_output=True, text=True,
                                timeout=TIMEOUT)
    except subprocess.TimeoutExpired:
        return False, f"timed out after {TIMEOUT} s"
    failed = [line for line in result.stdout.splitlines() if "failed assertion" in line]
    if result.returncode == 0:
        return False, "proof passed with the bug in place"
    if not any(prop in line for line in failed):
        return False, f"proof ended with exit {result.returncode} but {prop} did not fail"
    return True, f"{prop} failed"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build/formal/planted", help="work folder")
    parser.add_argument("--only", default="", help="run only the bugs of proofs naming this text")
    args = parser.parse_args()
    build = (REPO / args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    caught = 0
    for number, bug in enumerate(BUGS, 1):
        if args.only not in bug[3]:
            continue
        passed, detail = run_bug(number, bug, build)
        caught += passed
        mark = "CAUGHT" if passed else "MISSED"
        print(f"{mark}  bug {number:2d}  {bug[0]}: {detail}", flush=True)
    chosen = sum(args.only in bug[3] for bug in BUGS)
    print(f"{caught} caught, {chosen - caught} missed")
    return 0 if caught == chosen else 1


if __name__ == "__main__":
    sys.exit(main())
