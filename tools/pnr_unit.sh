#!/bin/bash
# usage: tools/pnr_unit.sh UNIT TOP OUT_DIR FILELIST SDC CORES [NAME=VALUE ..]
# The script exits 0 whatever the unit's figures are, so that make goes on to
# the next unit. The report judges OUT_DIR/result.txt.
set -u
unit=$1
top=$2
out=$3
filelist=$4
sdc=$5
cores=$6
shift 6
defines=("$@")

root=$(pwd)
kit=$PDK_ROOT/ihp-sg13g2/libs.ref
stdcell_lib=$kit/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
macro_libs=()
for macro in $SRAM_MACROS; do
  macro_libs+=("$kit/sg13g2_sram/lib/${macro}_slow_1p08V_125C.lib")
done
result=$out/result.txt
start=$(date +%s)

record() {
  echo "$1=$2" >> "$result"
}

finish() {
  record minutes $(((($(date +%s) - start) + 30) / 60))
  record stopped "$1"
  exit 0
}

rm -rf "$out"
mkdir -p "$out/synth" "$out/eq/in" "$out/flow"
record unit "$unit"
record top "$top"
record defines "${defines[*]:-none}"

# synthesis of the unit alone
if ! TMPDIR=/tmp gatesyn tools/synth.tcl "$top" "$filelist" "$sdc" "$out/synth" "${defines[@]}" \
  > "$out/synth/synth.log" 2>&1; then
  finish synthesis
fi
cells=$(awk -v top="$top" '$0 == "=== " top " ===" { in_top = 1 }
  in_top && $NF == "cells" && !cells { cells = $1 } END { print cells }' "$out/synth/synth.log")
synth_wns=$(awk '/^timing: wns / { print $3 }' "$out/synth/synth.log")
test -n "$cells" -a -n "$synth_wns" || finish synthesis-log
record cells "$cells"
record synth_setup_slow "$synth_wns"
test "$cells" -lt 40000 || finish cell-limit

# reference of the RTL
ref_defines=()
for define in "${defines[@]}"; do ref_defines+=(-D "$define"); done
if ! gatesyn ref --top "$top" "${ref_defines[@]}" --lib "$stdcell_lib" \
  $(printf -- '--lib %s ' "${macro_libs[@]}") -o "$out/eq/in/ref.v" \
  --findings "$out/eq/in/findings.txt" -f "$filelist" > "$out/eq/ref.log" 2>&1; then
  finish reference
fi
record ref_findings "$(grep -cv '^\(wire\|memory\|module\|file\|box\) ' "$out/eq/in/findings.txt")"

# place and route up to the final netlist; the GDS is not written
flow=(env -u MAKEFLAGS -u MFLAGS make -C "$out/flow" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk"
  PNR_UNIT="$unit" WORK_HOME="$root/$out/flow" OPENROAD_EXE="$(command -v laypnr)"
  SYNTH_NETLIST_FILES="$root/$out/synth/$top.v" NUM_CORES="$cores")
results=$root/$out/flow/results/ihp-sg13g2/$unit/base
if ! "${flow[@]}" "$results/6_final.v" > "$out/flow.log" 2>&1 \
  || ! "${flow[@]}" "$results/6_final.sdc" >> "$out/flow.log" 2>&1; then
  finish layout
fi

# sign-off figures of the routed unit
if ! "${flow[@]}" RUN_SCRIPT="$root/tools/pnr_check.tcl" run > "$out/check.log" 2>&1; then
  finish checks
fi
for name in setup_slow hold_slow setup_fast hold_fast placed_cells wiring_faults drc; do
  value=$(awk -v name="$name" '$1 == "pnr-check:" && $2 == name { print $3 }' "$out/check.log")
  test -n "$value" || finish checks-log
  record "$name" "$value"
done

# equivalence of the routed netlist with the RTL
cp "$results/6_final.v" "$out/eq/in/routed.v"
cp -r "$out/synth/stages" "$out/eq/in/stages"
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/routed.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: $top"
  echo "verilog_design2_top: $top"
  echo "liberty_files: [$(printf '%s\n' "$stdcell_lib" "${macro_libs[@]}" | paste -sd, | sed 's/,/, /g')]"
  echo "mode: replace"
  echo "golden_x: free"
  echo "coarse_cells: true"
  echo "clock: [clk]"
  echo "hints: [in/stages]"
  echo "ignored_cells: [sg13g2_fill_1, sg13g2_fill_2, sg13g2_decap_4, sg13g2_decap_8, sg13g2_antennanp]"
  echo "threads: $cores"
  echo "budget_wall_s: 1800"
  echo "log_file: eq.log"
} > "$out/eq/job.yaml"
(cd "$out/eq" && eqcheck --config job.yaml > eq.out 2>&1)
record equivalence $?
finish done
