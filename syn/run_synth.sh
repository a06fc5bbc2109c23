#!/usr/bin/env bash
# Block synthesis by units
set -euo pipefail
cd "$(dirname "$0")/.."
export TMPDIR=/tmp
: "${FLOW_HOME:?FLOW_HOME is not set}"

work=$PWD/build/synth
mode=${1:-}
[ -z "$mode" ] && [ "${SYNTH_JOIN_ONLY:-0}" = 1 ] && mode=--join-only
limit=${SYNTH_UNIT_LIMIT:-7000}
abc_limit=1200
joined=$work/flg_lsu.v
mkdir -p "$work/units" "$work/top"

# Print the area table alone when asked
if [ "$mode" = "--area-only" ]; then
  exec python3 scripts/area_report.py "$joined"
fi

# List the units as instance, config, module and nickname
mapfile -t units < <(python3 syn/unit_netlist.py list)
[ "${#units[@]}" -gt 0 ] || { echo "synth: FAILED, no unit list"; exit 1; }
netlist_of() { echo "$work/units/$2/results/asap7/$4/synth/1_2_yosys.v"; }
top_netlist=$work/top/results/asap7/flg_lsu/top/1_2_yosys.v

# Run as many flows at once as the cores and the memory hold, at 1.5 GB a run
if [ -z "${SYNTH_JOBS:-}" ]; then
  memory_gb=$(awk '/MemAvailable/ {print int($2 / 1048576)}' /proc/meminfo)
  SYNTH_JOBS=$(nproc)
  [ $((memory_gb * 2 / 3)) -lt "$SYNTH_JOBS" ] && SYNTH_JOBS=$((memory_gb * 2 / 3))
  [ "$SYNTH_JOBS" -ge 1 ] || SYNTH_JOBS=1
fi

# Report one finished flow run: time, peak memory and ABC time
report_run() {
  local name=$1 dir=$2 status=$3 elapsed peak
  elapsed=$(sed -n 's/.*Elapsed (wall clock) time (h:mm:ss or m:ss): //p' "$dir/time.txt" 2>/dev/null)
  peak=$(awk '/Maximum resident set size/ {printf "%.2f GB", $NF / 1048576}' "$dir/time.txt" 2>/dev/null)
  if [ "$status" -ne 0 ]; then
    echo "synth: $name FAILED with exit $status after ${elapsed:-unknown time} (see ${dir#$PWD/}/synth.log)"
  else
    echo "synth: $name finished in $elapsed, peak ${peak:-unknown}, $(python3 syn/unit_netlist.py abc "$name" "$dir/synth.log" 2>&1 | sed "s/^$name //")"
  fi
}

# Synthesize one flow run in its own folder under the time limit
run_flow() {
  local name=$1 dir=$2
  shift 2
  rm -rf "$dir/results" "$dir/logs" "$dir/reports" "$dir/objects" "$dir/status"
  mkdir -p "$dir"

  # Stamp every line with the time, so that the ABC time of each module can be read from the log
  {
    status=0
    /usr/bin/time -v -o "$dir/time.txt" timeout "$limit" make -f "$FLOW_HOME/Makefile" WORK_HOME="$dir" \
      FLOW_VARIANT=synth NUM_CORES=1 "$@" synth || status=$?
    echo "$status" >"$dir/status"
  } 2>&1 | python3 syn/unit_netlist.py stamp >"$dir/synth.log"
  report_run "$name" "$dir" "$(cat "$dir/status")"
}

if [ "$mode" != "--join-only" ]; then
  # Write the stubs and the file list of the top run
  files=$(python3 syn/unit_netlist.py stubs --output "$work/top/flg_unit_stubs.sv")

  # Start the slowest units of the last run first
  order=()
  for unit in "${units[@]}"; do
    read -r instance config _ _ <<<"$unit"
    seconds=$(awk '/Elapsed \(wall clock\)/ {n = split($NF, t, ":"); s = 0; for (i = 1; i <= n; i++) s = s * 60 + t[i]; print int(s)}' \
      "$work/units/$config/time.txt" 2>/dev/null || true)
    order+=("${seconds:-0} $unit")
  done
  mapfile -t units < <(printf '%s\n' "${order[@]}" | sort -rn -s -k1,1 | cut -d' ' -f2-)

  echo "synth: ${SYNTH_UNITS:-${#units[@]} units and the top}, $SYNTH_JOBS flow runs at once, limit ${limit}s a run"
  start=$SECONDS
  for unit in "${units[@]}"; do
    read -r instance config module nickname <<<"$unit"
    [ -z "${SYNTH_UNITS:-}" ] || [[ " $SYNTH_UNITS " == *" $config "* ]] || continue
    while [ "$(jobs -rp | wc -l)" -ge "$SYNTH_JOBS" ]; do wait -n || true; done
    echo "synth: starting $instance ($module)"
    run_flow "$instance" "$work/units/$config" DESIGN_CONFIG="$PWD/syn/$config.mk" &
  done

  # Synthesize the top's own logic with the units as stubs, keeping every stub as a module
  if [ -z "${SYNTH_UNITS:-}" ] || [[ " $SYNTH_UNITS " == *" top "* ]]; then
    while [ "$(jobs -rp | wc -l)" -ge "$SYNTH_JOBS" ]; do wait -n || true; done
    echo "synth: starting the top with unit stubs"
    run_flow top "$work/top" DESIGN_CONFIG="$PWD/syn/config.mk" FLOW_VARIANT=top \
      VERILOG_FILES="$files" SYNTH_MINIMUM_KEEP_SIZE= &
  fi
  wait
  echo "synth: every flow run ended after $(((SECONDS - start) / 60)) min $(((SECONDS - start) % 60)) s"
fi

# List the ABC time of every run and the units over the limit
echo "synth: ABC mapping time of every run"
slow=0
for unit in "${units[@]}" "top top flg_lsu flg_lsu"; do
  read -r instance config _ _ <<<"$unit"
  dir=$work/units/$config
  [ "$config" = top ] && dir=$work/top
  line=$(python3 syn/unit_netlist.py abc "$instance" "$dir/synth.log" 2>&1) || {
    echo "  $instance: no ABC time in its log"
    continue
  }
  echo "  $line"
  seconds=$(echo "$line" | awk '{print $3}')
  if [ "$seconds" -gt "$abc_limit" ]; then
    echo "synth: $instance took over $((abc_limit / 60)) min in ABC and must be restructured"
    slow=$((slow + 1))
  fi
done
echo "synth: $slow units over $((abc_limit / 60)) min in ABC"

# Check that every run finished with a netlist
status=0
stubs=()
netlists=()
for unit in "${units[@]}"; do
  read -r instance config module nickname <<<"$unit"
  dir=$work/units/$config
  netlist=$(netlist_of $unit)
  if [ "$(cat "$dir/status" 2>/dev/null)" != 0 ] || [ ! -f "$netlist" ]; then
    echo "synth: FAILED, $instance did not finish with a netlist (status $(cat "$dir/status" 2>/dev/null || echo missing), netlist ${netlist#$PWD/})"
    status=1
    stubs+=(--keep-stub "$instance")
  fi
  netlists+=("$netlist")
done
[ "$(cat "$work/top/status" 2>/dev/null)" = 0 ] || { echo "synth: FAILED, the top run did not finish"; exit 1; }
[ -f "$top_netlist" ] || { echo "synth: FAILED, no top netlist at $top_netlist"; exit 1; }
if [ "$status" != 0 ] && [ "${SYNTH_PARTIAL:-0}" != 1 ]; then
  exit 1
fi

# Join the top and the unit netlists, in the order of the unit list
echo "synth: joining the netlists"
mapfile -t units < <(python3 syn/unit_netlist.py list)
netlists=()
for unit in "${units[@]}"; do netlists+=("$(netlist_of $unit)"); done
python3 syn/unit_netlist.py join --top-netlist "$top_netlist" --output "$joined" "${stubs[@]}" "${netlists[@]}"

# Collect the slow-corner Liberty files of the RVT cells and the macros
platform=$FLOW_HOME/platforms/asap7/lib/NLDM
libs=""
for group in AO INVBUF OA SIMPLE SEQ; do
  lib=$(ls "$platform"/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib* 2>/dev/null | head -1)
  [ -n "$lib" ] || { echo "synth: FAILED, no $group Liberty file in $platform"; exit 1; }
  libs="$libs $lib"
done
for macro in $(cat syn/macros.txt); do
  [ -f "$platform/$macro.lib" ] || { echo "synth: FAILED, no Liberty file for $macro"; exit 1; }
  libs="$libs $platform/$macro.lib"
done

# Time the joined block at the slow corner
echo "synth: timing $joined at the WC corner"
cat >"$work/sta.tcl" <<TCL
foreach lib {$libs} { read_liberty \$lib }
read_verilog $joined
link_design flg_lsu
read_sdc $PWD/syn/constraint.sdc
check_setup -verbose -unconstrained_endpoints -multiple_clock -no_clock -loops
report_checks -path_delay max -group_path_count 5 -format full_clock_expanded -fields {fanout} -digits 1
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 -format summary -digits 1
report_checks -path_delay min -group_path_count 5 -endpoint_path_count 1 -format summary -digits 1
report_worst_slack -max -digits 1
report_worst_slack -min -digits 1
report_tns -digits 1
TCL
sta -no_splash -exit "$work/sta.tcl" >"$work/sta_wc.txt" 2>&1 || {
  tail -20 "$work/sta_wc.txt"
  echo "synth: FAILED, the timing run stopped"
  exit 1
}
if grep -E "^(Warning|Error).*(not found|unknown|undefined|no liberty|port .* not)" "$work/sta_wc.txt" | head -5 | grep .; then
  echo "synth: FAILED, the joined netlist does not link cleanly"
  exit 1
fi
for key in "worst slack max" "worst slack min" "tns max"; do
  grep -q "^$key" "$work/sta_wc.txt" || { echo "synth: FAILED, no '$key' line in build/synth/sta_wc.txt"; exit 1; }
done

# Print the worst paths and the slack
echo "synth: worst setup paths (start point, end point, slack in ps)"
awk '/^Startpoint +Endpoint +Slack/ {n++; next} n == 1 && /^-/ {next} n == 1 && NF == 0 {exit} n == 1 {print "  " $0; if (++shown == 5) exit}' "$work/sta_wc.txt"
grep -E "^(worst slack|tns)" "$work/sta_wc.txt" | sed 's/^/synth: /'
echo "synth: report in build/synth/sta_wc.txt"

# Sum the area of each unit
if [ "$status" != 0 ]; then
  echo "synth: FAILED, a partial join: ${stubs[*]}"
  exit 1
fi
python3 scripts/area_report.py "$joined" | tee "$work/area.txt"
