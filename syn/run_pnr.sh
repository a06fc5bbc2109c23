#!/usr/bin/env bash
# Lay out one unit with the OpenROAD flow and print its figures
#
#   syn/run_pnr.sh                 run the flow through detailed route, then report
#   syn/run_pnr.sh --report-only   report a finished run
#   syn/run_pnr.sh --budget        write the unit's SDC from the block netlist of make synth
#   syn/run_pnr.sh --synth-only    synthesize the unit alone and time it at the slow corner
#
# UNIT picks the config syn/$UNIT.mk (default amo, because the L1 does not fit the memory of these machines).
# A layout or --synth-only also needs the unit's SDC syn/$UNIT.sdc.
# UNIT_SIZE=min builds the unit at the smallest sizes of the parameter ranges, where its config allows it.
# PNR_NETLIST lays out an existing netlist of the unit instead of synthesizing it again.
set -euo pipefail
cd "$(dirname "$0")/.."
export TMPDIR=/tmp
: "${FLOW_HOME:?FLOW_HOME is not set}"

unit=${UNIT:-amo}
config=$PWD/syn/$unit.mk
[ -f "$config" ] || { echo "pnr: no config $config"; exit 1; }
setting() { sed -n "s/^export $1 *= *//p" "$config"; }
design=$(setting DESIGN_NICKNAME)
module=$(setting DESIGN_NAME)
instance=$(setting UNIT_INSTANCE)

# Keep a reduced build apart from the default one
work=$PWD/build/pnr/$unit
case "${UNIT_SIZE:-}" in
  "") ;;
  min)
    grep -q 'UNIT_SIZE' "$config" || { echo "pnr: $config has no smallest build"; exit 1; }
    work=${work}_min
    ;;
  *) echo "pnr: unknown UNIT_SIZE '$UNIT_SIZE', only min is known"; exit 1 ;;
esac
export UNIT_SIZE=${UNIT_SIZE:-}

# Keep a unit synthesis apart from the layout of the same unit
default_variant=base
[ "${1:-}" = "--synth-only" ] && default_variant=synth
variant=${FLOW_VARIANT:-$default_variant}
mkdir -p "$work"
flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config" WORK_HOME="$work"
      FLOW_VARIANT="$variant" NUM_CORES="${NUM_CORES:-4}")

# Time the layout against the unit's own SDC, and lay out a given netlist when asked
if [ "${1:-}" != "--budget" ]; then
  [ -f "syn/$unit.sdc" ] || { echo "pnr: no syn/$unit.sdc, write it with --budget after make synth"; exit 1; }
  flow+=(SDC_FILE="$PWD/syn/$unit.sdc")
fi
if [ -n "${PNR_NETLIST:-}" ]; then
  [ -f "$PNR_NETLIST" ] || { echo "pnr: no netlist at $PNR_NETLIST"; exit 1; }
  grep -q "^module $module\b" "$PNR_NETLIST" || { echo "pnr: $PNR_NETLIST has no module $module"; exit 1; }
  echo "pnr: laying out the netlist $PNR_NETLIST"
  flow+=(SYNTH_NETLIST_FILES="$(realpath "$PNR_NETLIST")")
fi
reports=$work/reports/asap7/$design/$variant
logs=$work/logs/asap7/$design/$variant

# Write the SDC from the times at the unit's pins in the block netlist
if [ "${1:-}" = "--budget" ]; then
  [ -n "$instance" ] || { echo "pnr: $config names no UNIT_INSTANCE, so it has no pins in the block netlist"; exit 1; }
  netlist=${BLOCK_NETLIST:-$PWD/build/synth/flg_lsu.v}
  [ -f "$netlist" ] || { echo "pnr: no block netlist at $netlist, run make synth first"; exit 1; }
  platform=$FLOW_HOME/platforms/asap7/lib/NLDM
  libs="$(ls "$platform"/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_SS_nldm_*.lib.gz)"
  libs="$libs $(ls "$platform"/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib | head -1)"
  for macro in $(cat syn/macros.txt); do
    libs="$libs $platform/$macro.lib"
  done
  echo "pnr: timing $instance in $netlist"
  NETLIST=$netlist TOP=flg_lsu BLOCK_SDC=$PWD/syn/constraint.sdc UNIT=$instance LIBS="$libs" \
    OUT="$work/pin_times.txt" sta -no_splash -exit syn/unit_budget.tcl >"$work/budget.log" 2>&1 || {
    tail -5 "$work/budget.log"
    echo "pnr: FAILED, the block timing stopped"
    exit 1
  }
  python3 scripts/unit_sdc.py "$work/pin_times.txt" --design "$module" --instance "$instance" \
    --title "$(sed -n '1s/^# *//;1s/ layout on ASAP7//p' "$config") constraints" \
    --source "make synth" --output "syn/$unit.sdc"
  exit 0
fi

# Synthesize the unit alone and time its netlist at the slow corner, without placement
if [ "${1:-}" = "--synth-only" ]; then
  echo "pnr: synthesizing $unit alone (log in build/pnr/$unit/synth.log)"
  /usr/bin/time -v -o "$work/synth_time.txt" "${flow[@]}" synth >"$work/synth.log" 2>&1 || {
    tail -20 "$work/synth.log"
    echo "pnr: FAILED, the synthesis stopped (see build/pnr/$unit/synth.log)"
    exit 1
  }
  grep -E "Elapsed|Maximum resident" "$work/synth_time.txt"
  netlist=$work/results/asap7/$design/$variant/1_2_yosys.v
  [ -f "$netlist" ] || { echo "pnr: no netlist at $netlist"; exit 1; }
  platform=$FLOW_HOME/platforms/asap7/lib/NLDM
  libs="$(ls "$platform"/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_SS_nldm_*.lib.gz)"
  libs="$libs $(ls "$platform"/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib | head -1)"
  for macro in $(cat syn/macros.txt); do
    libs="$libs $platform/$macro.lib"
  done
  cat >"$work/synth_sta.tcl" <<TCL
foreach lib {$libs} { read_liberty \$lib }
read_verilog $netlist
link_design $module
read_sdc $PWD/syn/$unit.sdc
report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 -format end -digits 1
report_worst_slack -max -digits 1
report_tns -digits 1
TCL
  sta -no_splash -exit "$work/synth_sta.tcl" | tee "$work/synth_sta.txt"
  grep -q "worst slack" "$work/synth_sta.txt" || { echo "pnr: no slack in the report"; exit 1; }
  exit 0
fi

# Run the flow through detailed route and the final report, unless only the figures are asked for
if [ "${1:-}" != "--report-only" ]; then
  echo "pnr: running the flow on $unit${UNIT_SIZE:+ at size $UNIT_SIZE} (log in ${work#$PWD/}/flow.log)"
  /usr/bin/time -v -o "$work/time.txt" "${flow[@]}" finish >"$work/flow.log" 2>&1 || {
    tail -20 "$work/flow.log"
    echo "pnr: FAILED, the flow stopped (see ${work#$PWD/}/flow.log)"
    exit 1
  }
  grep -E "Elapsed|Maximum resident" "$work/time.txt"
fi

# Time the routed layout at every corner
echo "pnr: reporting the corners"
"${flow[@]}" run RUN_SCRIPT="$PWD/syn/pnr_report.tcl" >"$work/report.log" 2>&1 || {
  tail -20 "$work/report.log"
  echo "pnr: FAILED, the corner report stopped"
  exit 1
}
python3 scripts/pnr_report.py "$reports" "$logs" --time "$work/time.txt"
