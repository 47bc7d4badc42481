#!/usr/bin/env bash
# ============================================================================
# synth.sh : gatesyn synthesis of one build at the slow corner
# ============================================================================
# Usage: tools/synth.sh BUILD TOP FILE_LIST OUT_DIR [RESET]
set -euo pipefail

build=$1
top=$2
file_list=$3
out_dir=$4
reset=${5:-rst_n}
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

# Standard cells first, because the first library sets the time unit (ps).
args=(--top "$top" --sdc syn/cas_top.sdc --reset "$reset" --same-polarity --threads "$threads")
for lib in "${std_libs[@]}" "${macro_libs[@]}"; do
  args+=(--lib "$lib")
done
for pattern in "${dont_use[@]}"; do
  args+=(--dont-use "$pattern")
done

# ----------------------------------------------------------------------------
# Run
# ----------------------------------------------------------------------------
mkdir -p "$out_dir"
rm -rf "$out_dir/stages"
gatesyn "${args[@]}" -D CAS_ASAP7_MACROS -f "$file_list" \
  --stat "$out_dir/stat.txt" --stages "$out_dir/stages" -o "$out_dir/$top.v" \
  2>&1 | tee "$out_dir/synth.log"
