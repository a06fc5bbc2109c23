#!/usr/bin/env bash
# Elaborate the whole block in Yosys and check for latches, loops, undriven and multiply driven nets
set -u
cd "$(dirname "$0")/.."
export TMPDIR=/tmp
command -v yosys >/dev/null || { echo "elab: yosys not found"; exit 1; }

mkdir -p build/elab
files=$(grep -v '^\s*#' rtl/flg_lsu.f | grep -v '^\s*$' | tr '\n' ' ')
macros=$(ls rtl/macros/*.sv | tr '\n' ' ')
log=build/elab/yosys.log

cat >build/elab/elab.ys <<YS
read_slang --top flg_lsu $files $macros
hierarchy -top flg_lsu
proc
opt_clean
tee -o build/elab/latches.txt select -list t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
check -assert
stat
YS

echo "elab: yosys reading the design"
if ! yosys -q -l "$log" -s build/elab/elab.ys >/dev/null 2>&1; then
  grep -E "ERROR|Warning|Error|latch|loop|driver" "$log" | head -50
  echo "elab: FAILED (see $log)"
  exit 1
fi
grep -E "Number of cells" "$log" | tail -1
echo "elab: passed (no latch, no combinational loop, no undriven or multiply driven net)"
