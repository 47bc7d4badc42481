#!/usr/bin/env bash
# ============================================================================
# gate_sim.sh : Poppy run of a testbench around a netlist
# ============================================================================
# Usage: tools/gate_sim.sh NETLIST BENCH_TOP FILE_LIST LOG [ARGS...]
# ARGS go to Poppy as they are (defines such as +define+CAS_TB_BUILD_N, and
# plusargs of the test).
set -euo pipefail

netlist=$1
bench_top=$2
file_list=$3
log=$4
shift 4

if [[ ! -s "$netlist" ]]; then
  echo "gate_sim.sh: no netlist at $netlist (run make synth first)" >&2
  exit 1
fi
if [[ -z "${FLOW_HOME:-}" ]]; then
  echo "gate_sim.sh: FLOW_HOME does not point to OpenROAD-flow-scripts" >&2
  exit 1
fi

# ----------------------------------------------------------------------------
# ASAP7 cell models
# ----------------------------------------------------------------------------
# dff.v repeats the flops of the SEQ file for Verilator and is left out.
cell_dir=$FLOW_HOME/platforms/asap7/verilog/stdcell
shopt -s nullglob
cells=("$cell_dir"/*RVT*.v "$cell_dir/empty.v")
if [[ ${#cells[@]} -lt 2 || ! -f "$cell_dir/empty.v" ]]; then
  echo "gate_sim.sh: no ASAP7 cell models in $cell_dir" >&2
  exit 1
fi

# ----------------------------------------------------------------------------
# Run from X, without cell delays
# ----------------------------------------------------------------------------
mkdir -p "$(dirname "$log")"
status=0
poppy sim -nospecify --timescale 1ns/1ps -f "$file_list" "${cells[@]}" "$netlist" \
  --top "$bench_top" --seed 1 "$@" >"$log" 2>&1 || status=$?

# ----------------------------------------------------------------------------
# Verdict
# ----------------------------------------------------------------------------
grep -iE "^(TEST PASSED|TEST FAILED)|error" "$log" | head -20 || true
if [[ $status -ne 0 ]]; then
  echo "gate_sim.sh: the simulator exited with $status (see $log)" >&2
  exit 1
fi
if grep -qE "^TEST FAILED|^\[ERROR\]|Assertion failed" "$log"; then
  echo "gate_sim.sh: the test failed (see $log)" >&2
  exit 1
fi
if ! grep -q "^TEST PASSED" "$log"; then
  echo "gate_sim.sh: no pass line in $log" >&2
  exit 1
fi
