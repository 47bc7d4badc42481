#!/usr/bin/env python3
# =============================================================================
# mutants.py : deliberate test bugs against the decode bench
# =============================================================================
"""Copy the tree, plant one deliberate test bug per copy, build the decode
bench on it and run a few tests. Every mutant must be caught: a failing test
or a firing assertion. A build error or a time-out counts as not caught."""

import argparse
import shutil
import subprocess
import sys
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]

# Deliberate test bugs, each applied to a copy of the tree only
MUTANTS = [
    ("no_ex2_bypass", "rtl/decode/cas_pipe.sv",
     "s_ex2[0].we   = ex2_q.slot[SLOT_S].sw_en && !ex2_q.slot[SLOT_S].sw_slow;",
     "s_ex2[0].we   = 1'b0;"),
    ("no_last_bypass", "rtl/decode/cas_operands.sv",
     "s_last_q <= s_write;", "s_last_q <= '0;"),
    ("no_held_refresh", "rtl/decode/cas_operands.sv",
     "s_held_q <= s_refresh;", "s_held_q <= s_held_q;"),
    ("no_wait_flag", "rtl/decode/cas_pipe.sv",
     "assign ex1_adv  = ex1_q.valid && !ex1_wait_q &&", "assign ex1_adv  = ex1_q.valid &&"),
    ("no_load_interlock", "rtl/decode/cas_scoreboard.sv",
     "assign s_pending = s_load | (s_tags & ~s_wb);", "assign s_pending = s_load;"),
    ("no_slow_interlock", "rtl/decode/cas_scoreboard.sv",
     "|(de_s_read & (s_slow1 | s_pending)) ||", "|(de_s_read & s_pending) ||"),
    ("no_sticky_wait", "rtl/decode/cas_scoreboard.sv",
     "(de_sticky_read && sticky_busy));", "1'b0);"),
    ("no_mask_check", "rtl/decode/cas_commit.sv",
     "(ex2.tail != loop_eval.tail_mask);", "1'b0;"),
    ("no_next_pc_check", "rtl/decode/cas_commit.sv",
     "ls_sync || next_pc != ex2.next_pc)", "ls_sync)"),
    ("no_double_write_rule", "rtl/decode/cas_steer.sv",
     "fb.no_stop || class_bad || slot_overflow || syl_bad || double_write;",
     "fb.no_stop || class_bad || slot_overflow || syl_bad;"),
    ("wrong_fault_order", "rtl/decode/cas_commit.sv",
     "end else if (ex2.illegal) begin", "end else if (1'b0) begin"),
    ("trap_epc_pc", "rtl/decode/cas_commit.sv",
     "trap_req.epc   = ex2.fallthrough;", "trap_req.epc   = ex2.pc;"),
    ("mulh_unsigned", "rtl/scalar/cas_scalar.sv",
     "assign mul_signed = (opcode == S_MULH);", "assign mul_signed = 1'b0;"),
    ("addm_no_wrap", "rtl/scalar/cas_scalar.sv",
     "alu = (addm_sum >= {16'd0, rs2[31:16]}) ? addm_wrap : addm_sum;",
     "alu = addm_sum;"),
    ("step_no_halt", "rtl/decode/cas_commit.sv",
     "pend_cause_q <= HALT_STEP;", "pend_cause_q <= HALT_DEBUG;"),
    ("vacs_upper_not_read", "rtl/decode/cas_dec_v.sv",
     "              read_b     = 1'b1;\n              vb_addr    = f_va + 5'(VACS_UPPER_OFFSET);",
     "              read_b     = 1'b0;\n              vb_addr    = f_va + 5'(VACS_UPPER_OFFSET);"),
    ("vacs_reads_pred", "rtl/decode/cas_dec_v.sv",
     "read_pred  = 1'b0;", "read_pred  = 1'b1;"),
    ("vacs_no_pair_rule", "rtl/decode/cas_dec_v.sv",
     "write_pair = 1'b1;\n              write_r", "write_pair = 1'b0;\n              write_r"),
    ("fft4_ports_swapped", "rtl/decode/cas_dec_v.sv",
     "d_addr     = f_va | 5'd1;\n              d1_addr    = f_vb | 5'd1;",
     "d_addr     = f_vb | 5'd1;\n              d1_addr    = f_va | 5'd1;"),
    ("fft4_x3_not_read", "rtl/decode/cas_dec_v.sv",
     "acc_pair   = 1'b1;\n              d_addr", "acc_pair   = 1'b0;\n              d_addr"),
    ("fft4_odd_vb_legal", "rtl/decode/cas_dec_v.sv",
     "mbz_ok     = !f_vd[0] && !f_va[0] && !f_vb[0];", "mbz_ok     = !f_vd[0] && !f_va[0];"),
    ("fft4_no_sticky_wait", "rtl/decode/cas_dec_v.sv",
     "sat        = 1'b1;\n              mbz_ok     = !f_vd[0] && !f_va[0]",
     "sat        = 1'b0;\n              mbz_ok     = !f_vd[0] && !f_va[0]"),
    ("fft4_no_hi_keep", "rtl/decode/cas_pipe.sv",
     "v_write[VW_V0_HI].data = keep_pair_q ?", "v_write[VW_V0_HI].data = 1'b0 ?"),
    ("fft4_keep_misses_write", "rtl/decode/cas_pipe.sv",
     "(keep_pair_q && !keep_pair_hit_q[0]) ? keep_read_q[0]", "keep_pair_q ? keep_read_q[0]"),
    ("fft4_hi_keep_misses_write", "rtl/decode/cas_pipe.sv",
     "assign v0_kept_hi = keep_pair_hit_q[1] ? keep_hi_data_q : keep_read_q[1];",
     "assign v0_kept_hi = keep_read_q[1];"),
    ("fft4_hi_keep_reads_vd", "rtl/decode/cas_operands.sv",
     "vrf_raddr[VRF_KEEP_HI] = ex1.slot[SLOT_V0].vw_addr | 5'd1;",
     "vrf_raddr[VRF_KEEP_HI] = ex1.slot[SLOT_V0].vw_addr;"),
]

TESTS = [
    ("random", ["+hold=10", "+stall=5"]),
    ("loop", ["+hold=5"]),
    ("fault", []),
    ("debug", []),
    ("scalar", []),
    ("vvacs", []),
    ("vfft4", []),
    ("loop", ["+units=300", "+fft=40", "+hold=5", "+stall=5"]),
]

FLAGS = ["--binary", "--timing", "--assert", "--x-assign", "unique", "--x-initial", "unique",
         "-Wno-fatal"]


def caught(log):
    return ("TEST FAILED" in log or "Assertion failed" in log or "%Error" in log) and \
        "TEST PASSED" not in log


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", type=Path, default=REPO / "build" / "decode" / "mutants")
    parser.add_argument("--seeds", type=int, default=3)
    parser.add_argument("--only", nargs="+", default=None)
    args = parser.parse_args()

    missed = 0
    for name, path, old, new in MUTANTS:
        if args.only and name not in args.only:
            continue
        tree = args.build.resolve() / name
        shutil.rmtree(tree, ignore_errors=True)
        for part in ("rtl", "dv"):
            shutil.copytree(REPO / part, tree / part)
        target = tree / path
        text = target.read_text()
        if text.count(old) != 1:
            print(f"MISSED   {name:22} patch does not apply")
            missed += 1
            continue
        target.write_text(text.replace(old, new))
        build = subprocess.run(
            ["verilator", *FLAGS, "--top-module", "tb_decode", "-f", "dv/decode/bench.f",
             "-Mdir", "obj", "-o", "sim", "--build-jobs", "2"],
            cwd=tree, capture_output=True, text=True, timeout=1800)
        if build.returncode != 0:
            print(f"MISSED   {name:22} build error")
            missed += 1
            continue
        hit = None
        for test, plusargs in TESTS:
            for seed in range(1, args.seeds + 1):
                run = subprocess.run(
                    [str(tree / "obj" / "sim"), f"+verilator+seed+{seed}", f"+test={test}",
                     *plusargs] + (["+user"] if test == "user" else []),
                    cwd=tree, capture_output=True, text=True, timeout=300)
                if caught(run.stdout + run.stderr):
                    hit = f"{test} seed {seed}"
                    break
            if hit:
                break
        if hit:
            print(f"CAUGHT   {name:22} by {hit}")
        else:
            print(f"MISSED   {name:22}")
            missed += 1
    print(f"{missed} mutant(s) missed")
    return 1 if missed else 0


if __name__ == "__main__":
    sys.exit(main())
