#!/usr/bin/env bash
# ============================================================================
# synth.sh : gatesyn synthesis of one build at the slow corner
# ============================================================================
# Usage: tools/synth.sh BUILD TOP FILE_LIST OUT_DIR [RESET] [PARAMETERS] [BOXES] [EFFORT]
# RESET is none for a unit without a reset input. PARAMETERS is one word of
# NAME=VALUE pairs for the top, separated by spaces, and BOXES one word of
# modules to leave as black boxes. EFFORT is low, medium (the default) or high.
# The run itself is tools/synth.tcl, which also writes the timing reports.
set -euo pipefail

build=$1
top=$2
file_list=$3
out_dir=$4
reset=${5:-rst_n}
parameters=${6:-}
boxes=${7:-}
effort=${8:-medium}
threads=${JOBS:-$(nproc)}

if [[ -z "${FLOW_HOME:-}" || ! -f "$FLOW_HOME/Makefile" ]]; then
  echo "synth.sh: FLOW_HOME does not point to OpenROAD-flow-scripts" >&2
  exit 1
fi

# ----------------------------------------------------------------------------
# Libraries and cell limits from the flow settings
# ----------------------------------------------------------------------------
flow_value() {
  make -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$PWD/syn/config.mk" CAS_BUILD="$build" \
    "print-$1" | sed -n "s/^$1: //p"
}

read -r -a std_libs <<<"$(flow_value WC_NLDM_LIB_FILES)"
read -r -a macro_libs <<<"$(flow_value ADDITIONAL_LIBS)"
read -r -a dont_use <<<"$(flow_value DONT_USE_CELLS)"
if [[ ${#std_libs[@]} -eq 0 || ${#macro_libs[@]} -eq 0 ]]; then
  echo "synth.sh: the flow gave no library files" >&2
  exit 1
fi

# ----------------------------------------------------------------------------
# Run
# ----------------------------------------------------------------------------
# Standard cells first, because the first library sets the time unit (ps).
mkdir -p "$out_dir"
rm -rf "$out_dir/stages"
rm -f "$out_dir/$top.v" "$out_dir"/{results,estimate,paths,endpoints,checks,stat}.txt
gatesyn tools/synth.tcl "$top" "$file_list" "$out_dir" "$reset" "$threads" syn/cas_top.sdc \
  "${std_libs[*]} ${macro_libs[*]}" "${dont_use[*]}" "$parameters" "$boxes" "$effort" 2>&1 | tee "$out_dir/synth.log"

# ----------------------------------------------------------------------------
# Checks on the run
# ----------------------------------------------------------------------------
# A constraint line that failed is only a warning to the tool, and a report
# that failed leaves its file empty, so both fail the run here.
status=0
if grep -q "SDC-002" "$out_dir/synth.log"; then
  echo "synth.sh: a constraint line failed (see synth.log)" >&2
  status=1
fi
for report in results estimate paths endpoints stat; do
  if [[ ! -s "$out_dir/$report.txt" ]]; then
    echo "synth.sh: report $report.txt is missing or empty" >&2
    status=1
  fi
done
if [[ ! -s "$out_dir/$top.v" ]]; then
  echo "synth.sh: no netlist" >&2
  status=1
fi
exit $status
