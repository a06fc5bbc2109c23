#!/usr/bin/env bash
# Synthesize one module alone with yosys and map it with ABC at the slow corner
#
#   MODULE=flg_sb syn/module_synth.sh            yosys's own ABC script
#   MODULE=flg_sb ABC=speed syn/module_synth.sh  the flow's ABC speed script
set -u
cd "$(dirname "$0")/.."
export TMPDIR=/tmp
source syn/slow_libs.sh
command -v yosys >/dev/null || { echo "module_synth: yosys not found"; exit 1; }
[ -n "${FLOW_HOME:-}" ] || { echo "module_synth: FLOW_HOME is not set"; exit 1; }

module=${MODULE:-flg_sb}
abc_mode=${ABC:-default}
limit=${MODULE_SYNTH_LIMIT:-3000}
out=build/module_synth/$module-$abc_mode
mkdir -p "$out/lib"

# Unpack the slow-corner RVT cell libraries
unpack_slow_libs module_synth "$out/lib" || exit 1

# Pick the ABC script, with the flow's driver, load and excluded cells for its speed script
case "$abc_mode" in
  default) abc_args="-D 2780" ;;
  speed)
    printf 'set_driving_cell BUFx2_ASAP7_75t_R\nset_load 3.898\n' >"$out/abc.constr"
    abc_args="-script $FLOW_HOME/scripts/abc_speed.script -D 2780 -constr $out/abc.constr"
    abc_args="$abc_args -dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*"
    ;;
  *) echo "module_synth: unknown ABC script $abc_mode"; exit 1 ;;
esac

# Read the block's file list, so that the module's children and interfaces are found
sources=$(grep -v '^\s*#' rtl/flg_lsu.f | grep -v '^\s*$' | tr '\n' ' ')

cat >"$out/run.ys" <<YS
read_slang --allow-toplevel-iface-ports --top $module $sources
hierarchy -top $module
synth -top $module -flatten -noabc
tee -o $out/generic_stat.txt stat
dfflibmap -liberty $out/lib/SEQ_RVT_SS_nldm_220123.lib
tee -o $out/depth.txt ltp -noff
abc $abc_args $libs
tee -o $out/mapped_stat.txt stat
YS

# Run it under a wall-clock limit and report the time and the cell counts
echo "module_synth: $module with the $abc_mode ABC script, limit $limit s (log in $out/yosys.log)"
/usr/bin/time -v -o "$out/time.txt" timeout "$limit" yosys -q -l "$out/yosys.log" "$out/run.ys"
status=$?
grep -E "Elapsed|User time|Maximum resident" "$out/time.txt"
if [ "$status" -eq 124 ]; then
  echo "module_synth: FAILED, stopped at the limit of $limit s"
  exit 1
elif [ "$status" -ne 0 ]; then
  echo "module_synth: FAILED, yosys stopped with status $status"
  exit 1
fi
grep -h "Time spent" "$out/yosys.log"
echo "module_synth: generic cells $(awk '/cells$/ { print $1; exit }' "$out/generic_stat.txt"), mapped cells $(awk '/cells$/ { print $1; exit }' "$out/mapped_stat.txt")"
grep -h "Longest topological path" "$out/depth.txt"
