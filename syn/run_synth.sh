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

stat=$work/reports/asap7/flg_lsu/full/synth_stat.txt

# Print the area by unit alone when asked
if [ "${1:-}" = "--area-only" ]; then
  exec python3 scripts/area_report.py "$stat"
fi

# Synthesize unless only the timing report is asked for
if [ "${1:-}" != "--sta-only" ]; then
  echo "synth: running yosys through the flow"
  "${flow[@]}" synth
fi

netlist=$work/results/asap7/flg_lsu/full/1_2_yosys.v
[ -f "$netlist" ] || { echo "synth: no netlist at $netlist"; exit 1; }

# Collect the slow-corner Liberty files of the RVT cells and the macros
platform=$FLOW_HOME/platforms/asap7
libs=""
for group in AO INVBUF OA SIMPLE; do
  libs="$libs $(ls "$platform"/lib/NLDM/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib* | head -1)"
done
libs="$libs $(ls "$platform"/lib/NLDM/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib | head -1)"
for macro in $(cat syn/macros.txt); do
  libs="$libs $platform/lib/NLDM/$macro.lib"
done
echo "synth: timing $netlist at the WC corner"

cat >"$work/sta.tcl" <<TCL
foreach lib {$libs} { read_liberty \$lib }
read_verilog $netlist
link_design flg_lsu
read_sdc $PWD/syn/constraint.sdc
report_checks -path_delay max -group_path_count 5 -format full_clock_expanded -digits 1
report_checks -path_delay max -group_path_count 20 -format end -digits 1
report_worst_slack -max -digits 1
report_tns -digits 1
TCL
sta -no_splash -exit "$work/sta.tcl" | tee "$work/sta_wc.txt"
grep -q "worst slack" "$work/sta_wc.txt" || { echo "synth: no slack in the report"; exit 1; }
echo "synth: report in build/synth/sta_wc.txt"

# Sum the area of each unit
python3 scripts/area_report.py "$stat" | tee "$work/area.txt"
