#!/usr/bin/env bash
# Elaborate the whole block in Yosys and check for latches, loops, undriven and multiply driven nets
set -u
cd "$(dirname "$0")/.."
export TMPDIR=/tmp
command -v yosys >/dev/null || { echo "elab: yosys not found"; exit 1; }

out=${ELAB_DIR:-build/elab}
mkdir -p "$out"
files=$(grep -v '^\s*#' rtl/flg_lsu.f | grep -v '^\s*$' | tr '\n' ' ')
macros=$(ls rtl/macros/*.sv | tr '\n' ' ')
log=$out/yosys.log

# Keep the hierarchy as the synthesis flow does, so a net driven by two child ports is seen
cat >"$out/elab.ys" <<YS
read_slang -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions --top flg_lsu $files $macros
hierarchy -check -top flg_lsu
proc
opt_clean
tee -o $out/latches.txt select -list t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
tee -o $out/check_hier.txt check -assert
flatten
opt_clean
tee -o $out/check_flat.txt check -assert
stat
YS

echo "elab: yosys reading the design with its hierarchy kept"
if ! yosys -q -l "$log" -s "$out/elab.ys" >/dev/null 2>&1; then
  grep -E "ERROR|Warning|Error|latch|loop|driver" "$log" | head -50
  echo "elab: FAILED (see $log)"
  exit 1
fi
for stage in hier flat; do
  grep -q "Found and reported 0 problems" "$out/check_$stage.txt" || {
    echo "elab: FAILED, no clean check report for the $stage design"
    exit 1
  }
done
grep -E "Number of cells" "$log" | tail -1
echo "elab: passed on the hierarchical and the flattened design (no latch, no combinational loop, no undriven or multiply driven net)"
