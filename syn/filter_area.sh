#!/usr/bin/env bash
# Synthesize the line filters and the line comparators that they gate alone
set -u
cd "$(dirname "$0")/.."
export TMPDIR=/tmp
source syn/slow_libs.sh
command -v yosys >/dev/null || { echo "filter_area: yosys not found"; exit 1; }
[ -n "${FLOW_HOME:-}" ] || { echo "filter_area: FLOW_HOME is not set"; exit 1; }

out=${FILTER_AREA_DIR:-build/filter_area}
limit=${FILTER_AREA_LIMIT:-600}
memory_gb=${FILTER_AREA_MEMORY_GB:-6}
mkdir -p "$out/lib"

# Unpack the slow-corner RVT cell libraries
unpack_slow_libs filter_area "$out/lib" || exit 1

# Read the LQ sizes from the package and the default build
pkg_value() {
  sed -n "s/^ *localparam int $1 = \([0-9]*\);.*/\1/p" rtl/flg_pkg.sv
}
pa_width=$(pkg_value PA_WIDTH)
line_offset_width=$(pkg_value LINE_OFFSET_WIDTH)
lq_entries=$(sed -n 's/^ *parameter int LQ_ENTRIES = \([0-9]*\),.*/\1/p' rtl/flg_lq_ordering.sv)
if [ -z "$pa_width" ] || [ -z "$line_offset_width" ] || [ -z "$lq_entries" ]; then
  echo "filter_area: FAILED, cannot read PA_WIDTH, LINE_OFFSET_WIDTH or LQ_ENTRIES"
  exit 1
fi
line_width=$((pa_width - line_offset_width))
lq_slots=$((2 * lq_entries))

# Take each filter's parameters from its instance
instance_params() {
  local file=$1 name value params=""
  for name in LINE_TAG_WIDTH HASH_BITS; do
    value=$(sed -n "/u_filter/q; s/^ *\.$name *(\([0-9]*\)),*$/\1/p" "$file")
    if [ -z "$value" ]; then
      echo "filter_area: FAILED, cannot read $name of the filter instance in $file" >&2
      return 1
    fi
    params="$params -G $name=$value"
  done
  echo "$params"
}
lq_filter_params=$(instance_params rtl/flg_lq_ordering.sv) || exit 1
sb_filter_params=$(instance_params rtl/flg_sb.sv) || exit 1

# Name each build with its module and parameters: the LQ filter as the LQ instantiates it and
# the LQ line comparators whose search it gates, both over the two line slots of every entry,
# then the store buffer's filter and the same comparators at the store buffer's size. Each
# filter build holds the comparators' lookup operands as well.
sb_entries=$(sed -n 's/^ *parameter int SB_ENTRIES = \([0-9]*\),.*/\1/p' rtl/flg_sb.sv)
if [ -z "$sb_entries" ]; then
  echo "filter_area: FAILED, cannot read SB_ENTRIES"
  exit 1
fi
builds=(
  "lq_filter flg_line_tag_filter -G ENTRIES=$lq_slots -G QUERIES=2$lq_filter_params"
  "lq_line_match flg_lq_line_match -G SLOTS=$lq_slots -G QUERIES=2"
  "sb_filter flg_line_tag_filter -G ENTRIES=$sb_entries -G QUERIES=1$sb_filter_params"
  "sb_line_match flg_lq_line_match -G SLOTS=$sb_entries -G QUERIES=1"
)
only=${FILTER_AREA_ONLY:-.}

declare -A flops_of cells_of area_of
status=0
for build in "${builds[@]}"; do
  read -r name module params <<<"$build"
  [[ $name =~ $only ]] || continue
  log=$out/$name.log
  rm -f "$out/$name.stat"
  cat >"$out/$name.ys" <<YS
read_slang -D SYNTHESIS --ignore-assertions --top $module $params rtl/flg_pkg.sv rtl/$module.sv
synth -flatten -noabc -top $module
dfflibmap $libs
abc $libs -dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7*
opt_clean
tee -o $out/$name.stat stat $libs
YS
  echo "filter_area: $name $module ($params), limit ${limit}s and ${memory_gb} GB"
  start=$(date +%s)
  (
    ulimit -v $((memory_gb * 1024 * 1024))
    timeout "$limit" yosys -q -l "$log" -s "$out/$name.ys" >/dev/null 2>&1
  )
  rc=$?
  elapsed=$(($(date +%s) - start))
  if [ $rc -eq 124 ]; then
    echo "filter_area: $name FAILED, stopped at the time limit after ${elapsed}s without a result"
    status=1
    continue
  fi
  area=$(grep -E "Chip area for (top )?module" "$out/$name.stat" 2>/dev/null | tail -1 | awk '{print $NF}')
  cells=$(grep -E "^ +[0-9]+ +[0-9.E+-]+ +cells$" "$out/$name.stat" 2>/dev/null | tail -1 | awk '{print $1}')
  if [ $rc -ne 0 ] || [ -z "$area" ] || [ -z "$cells" ]; then
    echo "filter_area: $name FAILED (exit $rc after ${elapsed}s, see $log; a memory stop shows as an allocation error there)"
    status=1
    continue
  fi
  flops=$(grep -E "DFF" "$out/$name.stat" | awk '{s += $1} END {print s + 0}')
  flops_of[$name]=$flops
  cells_of[$name]=$cells
  area_of[$name]=$area
  echo "filter_area: $name cells $cells, flops $flops, area $area um2, ${elapsed}s"
done

# Hold each filter below the comparators whose search it gates
# The comparators hold no flops of their own, so a filter's flops are held below the line
# address bits that the comparators read from the entries.
checked=0
check_below() {
  local filter=$1 match=$2 slots=$3 label=$4
  if [[ ! $filter =~ $only ]] && [[ ! $match =~ $only ]]; then
    echo "filter_area: $label filter not checked, FILTER_AREA_ONLY='$only' selects neither $filter nor $match"
    return 0
  fi
  checked=$((checked + 1))
  if [ -z "${cells_of[$filter]:-}" ] || [ -z "${cells_of[$match]:-}" ]; then
    echo "filter_area: FAILED, the $label filter and its comparators were not both synthesized"
    return 1
  fi
  local line_bits=$((slots * line_width))
  echo "filter_area: $label filter against its comparators: flops ${flops_of[$filter]} against" \
    "${flops_of[$match]} (and $line_bits line-address bits read from $slots slots)," \
    "cells ${cells_of[$filter]} against ${cells_of[$match]}," \
    "area ${area_of[$filter]} against ${area_of[$match]} um2"
  local below
  below=$(awk -v fa="${area_of[$filter]}" -v ma="${area_of[$match]}" 'BEGIN {print (fa < ma) ? 1 : 0}')
  if [ "${flops_of[$filter]}" -ge "$line_bits" ] ||
    [ "${cells_of[$filter]}" -ge "${cells_of[$match]}" ] || [ "$below" -ne 1 ]; then
    echo "filter_area: FAILED, the $label filter is not below the comparators that it gates"
    return 1
  fi
  echo "filter_area: the $label filter is below its comparators in flops, cells and area"
}
check_below lq_filter lq_line_match "$lq_slots" LQ || status=1
check_below sb_filter sb_line_match "$sb_entries" "store buffer" || status=1

# Fail a selection that leaves nothing to compare
if [ "$checked" -eq 0 ]; then
  echo "filter_area: FAILED, FILTER_AREA_ONLY='$only' selects no filter to check"
  exit 1
fi
exit $status
