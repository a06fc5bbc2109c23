#!/usr/bin/env bash
# Synthesize the full block with the OpenROAD flow and report the worst setup path at the slow corner
set -euo pipefail
cd "$(dirname "$0")/.."
export TMPDIR=/tmp
: "${FLOW_HOME:?FLOW_HOME is not set}"

work=$PWD/build/synth
mkdir -p "$work"
flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$PWD/syn/config.mk"
      WORK_HOME="$work" FLOW_VARIANT=full NUM_CORES="$(nproc)")

echo "synth: running yosys through the flow"
"${flow[@]}" synth

netlist=$(ls "$work"/results/asap7/flg_lsu/full/1_synth.v 2>/dev/null || ls "$work"/results/asap7/flg_lsu/full/1_2_yosys.v)
echo "synth: timing $netlist at the WC corner"
"${flow[@]}" print-LIB_FILES >/dev/null 2>&1 || true
libs=$("${flow[@]}" --no-print-directory -s print-WC_LIB_FILES 2>/dev/null | sed -n 's/^WC_LIB_FILES = //p')
if [ -z "$libs" ]; then
  echo "synth: could not read the WC Liberty list from the flow"
  exit 1
fi

cat >"$work/sta.tcl" <<TCL
foreach lib {$libs} { read_liberty \$lib }
read_verilog $netlist
link_design flg_lsu
read_sdc $PWD/syn/constraint.sdc
report_checks -path_delay max -group_path_count 5 -format full_clock_expanded -digits 1
report_worst_slack -max -digits 1
report_tns -digits 1
TCL
sta -no_splash -exit "$work/sta.tcl" | tee "$work/sta_wc.txt"
grep -q "worst slack" "$work/sta_wc.txt" || { echo "synth: no slack in the report"; exit 1; }
echo "synth: report in build/synth/sta_wc.txt"
