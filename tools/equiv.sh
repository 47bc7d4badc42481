#!/usr/bin/env bash
# ============================================================================
# equiv.sh : eqcheck proof of a synthesized netlist against its RTL
# ============================================================================
# Usage: tools/equiv.sh BUILD TOP FILE_LIST SYNTH_DIR [NETLIST] [PARAMETERS] [RESET]
# NETLIST is the routed netlist, and the synthesized one when it is left out
# or empty. The inner stages of synthesis serve as hints in both cases.
# PARAMETERS are the top's, as given to synthesis. RESET, as NAME=VALUE,
# holds that input for the first cycles of both designs, so that the proof
# starts from the reset state and not from any power-up state.
set -euo pipefail

build=$1
top=$2
file_list=$3
synth_dir=$4
netlist=${5:-$synth_dir/$top.v}
read -r -a parameters <<<"${6:-}"
reset=${7:-}
root=$PWD

if [[ ! -s "$netlist" ]]; then
  echo "equiv.sh: no netlist at $netlist" >&2
  exit 1
fi
if [[ ! -d "$synth_dir/stages" ]]; then
  echo "equiv.sh: no synthesis stages in $synth_dir" >&2
  exit 1
fi

flow_value() {
  make -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" CAS_BUILD="$build" \
    "print-$1" | sed -n "s/^$1: //p"
}
read -r -a std_libs <<<"$(flow_value WC_NLDM_LIB_FILES)"
read -r -a macro_libs <<<"$(flow_value ADDITIONAL_LIBS)"

# ----------------------------------------------------------------------------
# Inputs one folder below the working folder, with no links
# ----------------------------------------------------------------------------
work=$(realpath -m "$(dirname "$netlist")/equiv")
rm -rf "$work"
mkdir -p "$work/in"
cp -r "$synth_dir/stages" "$work/in/stages"

ref_args=(--top "$top" -D CAS_ASAP7_MACROS -f "$file_list" -o "$work/in/ref.v")
for lib in "${macro_libs[@]}"; do
  ref_args+=(--lib "$lib")
done
for parameter in "${parameters[@]}"; do
  ref_args+=(-G "$parameter")
done
gatesyn ref "${ref_args[@]}" --findings "$work/findings.txt"

# An x in the reference, such as an undriven output, is matched by no
# netlist while x is free, so the findings that hold x are shown.
x_findings=$(grep -E '^(x|undriven|full_case|parallel_case) ' "$work/findings.txt" || true)
if [[ -n "$x_findings" ]]; then
  echo "equiv.sh: the reference holds x:"
  echo "$x_findings" | sed 's/^/  /'
fi

cp "$netlist" "$work/in/net.v"

# ----------------------------------------------------------------------------
# Job
# ----------------------------------------------------------------------------
lib_list=$(printf "'%s', " "${std_libs[@]}" "${macro_libs[@]}")
cat >"$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
report_json: 'report.json'
log_file: 'equiv.log'
budget_wall_s: ${EQUIV_WALL_S:-3600}
threads: ${JOBS:-3}
JOB
if [[ -n "$reset" ]]; then
  printf "reset: {'%s': %s}\nreset_cycles: 2\n" "${reset%%=*}" "${reset#*=}" >>"$work/job.yaml"
fi

# ----------------------------------------------------------------------------
# Proof
# ----------------------------------------------------------------------------
cd "$work"
start=$SECONDS
status=0
eqcheck --config job.yaml || status=$?
elapsed=$((SECONDS - start))
if [[ $status -eq 0 ]]; then
  verdict="proved"
else
  verdict="not proved (eqcheck exit $status)"
fi
echo "$top $build $verdict in $elapsed s, reset ${reset:-none}" | tee time.txt
exit $status
