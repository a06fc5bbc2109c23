#!/usr/bin/env bash
# Synthesize the line filter alone at its load queue and store buffer sizes
set -u
cd "$(dirname "$0")/.."
export TMPDIR=/tmp
command -v yosys >/dev/null || { echo "filter_area: yosys not found"; exit 1; }
[ -n "${FLOW_HOME:-}" ] || { echo "filter_area: FLOW_HOME is not set"; exit 1; }

out=${FILTER_AREA_DIR:-build/filter_area}
limit=${FILTER_AREA_LIMIT:-600}
memory_gb=${FILTER_AREA_MEMORY_GB:-6}
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
mkdir -p "$out/lib"

# Unpack the slow-corner RVT cell libraries
libs=""
for group in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
  SIMPLE_RVT_SS_nldm_211120 SEQ_RVT_SS_nldm_220123; do
  src=$lib_dir/asap7sc7p5t_$group.lib
  dst=$out/lib/$group.lib
  if [ -f "$src.gz" ]; then
    gunzip -c "$src.gz" >"$dst"
  elif [ -f "$src" ]; then
    cp "$src" "$dst"
  else
    echo "filter_area: missing cell library $src"
    exit 1
  fi
  libs="$libs -liberty $dst"
done

# Name each build with its module and parameters: the bucket-map filter and the
# counting filter, each at the load queue's and the store buffer's size, and both
# with a quarter of the load queue's slots, because the full bucket-map build
# does not finish within the limits
builds=(
  "lq36_map flg_line_filter -G ENTRIES=36 -G FILLS=4 -G QUERIES=2 -G HASHES=4 -G BUCKETS=256"
  "lq36_count flg_line_count_filter -G ENTRIES=36 -G TAKES=4 -G DRAINS=4 -G QUERIES=2 -G HASHES=4 -G BUCKETS=256"
  "lq_map flg_line_filter -G ENTRIES=144 -G FILLS=4 -G QUERIES=2 -G HASHES=4 -G BUCKETS=256"
  "lq_count flg_line_count_filter -G ENTRIES=144 -G TAKES=4 -G DRAINS=4 -G QUERIES=2 -G HASHES=4 -G BUCKETS=256"
  "sb_map flg_line_filter -G ENTRIES=16 -G FILLS=1 -G QUERIES=1 -G HASHES=3 -G BUCKETS=64"
  "sb_count flg_line_count_filter -G ENTRIES=16 -G TAKES=1 -G DRAINS=1 -G QUERIES=1 -G HASHES=3 -G BUCKETS=64"
)
only=${FILTER_AREA_ONLY:-.}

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
  if [ $rc -ne 0 ] || [ -z "$area" ]; then
    echo "filter_area: $name FAILED (exit $rc after ${elapsed}s, see $log; a memory stop shows as an allocation error there)"
    status=1
    continue
  fi
  flops=$(grep -E "DFF" "$out/$name.stat" | awk '{s += $1} END {print s + 0}')
  echo "filter_area: $name cells $cells, flops $flops, area $area um2, ${elapsed}s"
done
exit $status
