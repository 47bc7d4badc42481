#!/usr/bin/env bash
# ============================================================================
# boundary_timing.sh : whole-build times at the ports of the units
# ============================================================================
# Usage: tools/boundary_timing.sh BUILD TOP NETLIST REPORT UNITS
# Runs OpenSTA (sta) on syn/boundary_timing.tcl with the slow-corner libraries
# of the flow settings, on a netlist of the whole build that synthesis wrote
# with the units UNITS (one word, separated by spaces) kept in place. Fails if
# sta fails, or if the report is missing or does not end with its count line.
set -euo pipefail

build=$1
top=$2
netlist=$3
report=$4
units=$5

if [[ -z "${FLOW_HOME:-}" || ! -f "$FLOW_HOME/Makefile" ]]; then
  echo "boundary_timing.sh: FLOW_HOME does not point to OpenROAD-flow-scripts" >&2
  exit 1
fi
if [[ ! -s "$netlist" ]]; then
  echo "boundary_timing.sh: no netlist $netlist (make budgets-timing synthesizes it)" >&2
  exit 1
fi

flow_value() {
  make -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$PWD/syn/config.mk" CAS_BUILD="$build" \
    "print-$1" | sed -n "s/^$1: //p"
}

std_libs=$(flow_value WC_NLDM_LIB_FILES)
macro_libs=$(flow_value ADDITIONAL_LIBS)
if [[ -z "$std_libs" || -z "$macro_libs" ]]; then
  echo "boundary_timing.sh: the flow gave no library files" >&2
  exit 1
fi

rm -f "$report"
mkdir -p "$(dirname "$report")"
script=$(mktemp)
trap 'rm -f "$script"' EXIT
echo "source $PWD/syn/boundary_timing.tcl" >"$script"
log="${report%.*}.log"
status=0
CAS_LIBS="$std_libs $macro_libs" CAS_NETLIST="$netlist" CAS_TOP="$top" CAS_BUILD="$build" \
  CAS_UNITS="$units" CAS_SDC="$PWD/syn/cas_top.sdc" CAS_REPORT="$report" \
  CAS_BUDGETS="$PWD/syn/budgets.tcl" \
  sta -no_splash -exit "$script" >"$log" 2>&1 || status=$?
# The libraries' warnings on their own tables are left out of the display.
grep -v -E '^Warning 12(11|12|95):' "$log" || true
if [[ $status -ne 0 ]]; then
  echo "boundary_timing.sh: sta failed ($status)" >&2
  exit 1
fi

if [[ ! -s "$report" ]] || ! tail -n 1 "$report" | grep -qE '^end [0-9]+$'; then
  echo "boundary_timing.sh: report $report is missing or cut" >&2
  exit 1
fi
