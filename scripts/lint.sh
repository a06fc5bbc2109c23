#!/usr/bin/env bash
# Lint the block with Verilator and slang at the default build and both range ends
set -u
cd "$(dirname "$0")/.."

configs=(
  "default:LQ_ENTRIES=72 SQ_ENTRIES=48 MSHR_COUNT=16 L1_WAYS=8"
  "min:LQ_ENTRIES=32 SQ_ENTRIES=24 MSHR_COUNT=4 L1_WAYS=4"
  "max:LQ_ENTRIES=96 SQ_ENTRIES=64 MSHR_COUNT=16 L1_WAYS=8"
)

for tool in verilator slang verible-verilog-format; do
  command -v "$tool" >/dev/null || { echo "lint: $tool not found"; exit 1; }
done

mkdir -p build/lint
failed=0

# Run slang on one file list, and fail on any error or warning
run_slang() {
  local name=$1
  shift
  echo "lint: slang $name"
  if ! slang "$@" >"build/lint/slang_$name.log" 2>&1; then
    cat "build/lint/slang_$name.log"
    echo "lint: slang $name FAILED"
    failed=1
  elif grep -q "warning:" "build/lint/slang_$name.log"; then
    cat "build/lint/slang_$name.log"
    echo "lint: slang $name has warnings"
    failed=1
  fi
}
for entry in "${configs[@]}"; do
  name=${entry%%:*}
  params=${entry#*:}
  vparams=()
  sparams=()
  for p in $params; do
    vparams+=("-G$p")
    sparams+=("-G" "$p")
  done

  # Run Verilator with every warning on
  echo "lint: verilator $name"
  if ! verilator --lint-only -Wall --top-module flg_lsu "${vparams[@]}" \
      lint/verilator_waivers.vlt -f rtl/flg_lsu.f rtl/macros/*.sv >"build/lint/verilator_$name.log" 2>&1; then
    cat "build/lint/verilator_$name.log"
    echo "lint: verilator $name FAILED"
    failed=1
  fi

  # Run slang on the same build and on the testbench around it
  run_slang "$name" --top flg_lsu "${sparams[@]}" -f rtl/flg_lsu.f rtl/macros/*.sv
  run_slang "tb_$name" --top flg_tb_top "${sparams[@]}" -f rtl/flg_lsu_sim.f -f dv/tb/flg_tb.f
done

# Run slang on the multi-hart testbench and the unit benches
run_slang tb_harts2 --top flg_tb_mh_top -G NUM_HARTS=2 -f rtl/flg_lsu_sim.f -f dv/tb/flg_tb_mh.f
run_slang tb_harts4 --top flg_tb_mh_top -G NUM_HARTS=4 -f rtl/flg_lsu_sim.f -f dv/tb/flg_tb_mh.f
run_slang unit_amo --top flg_amo_tb -f rtl/flg_lsu_sim.f +incdir+dv/tb dv/tb/flg_tb_mem_pkg.sv \
  dv/tb/flg_tb_pkg.sv dv/models/flg_l2_model.sv dv/models/flg_l2tlb_model.sv dv/unit/amo/flg_amo_tb.sv
run_slang unit_l1 --top flg_l1_tb -y rtl -y rtl/macros --libext .sv rtl/flg_pkg.sv rtl/flg_lsu_if.sv \
  dv/models/flg_l2_model.sv dv/unit/l1/flg_l1_tb.sv rtl/checkers/flg_dcache_checker.sv \
  rtl/checkers/flg_mshr_checker.sv rtl/checkers/flg_hold_checker.sv \
  rtl/checkers/flg_mshr_dc_arb_checker.sv
run_slang unit_pmp --top flg_pmp_tb rtl/flg_pkg.sv rtl/flg_lsu_if.sv rtl/flg_lsu_csr.sv rtl/flg_pmp.sv \
  rtl/checkers/flg_lsu_csr_checker.sv dv/unit/pmp/flg_pmp_tb.sv
run_slang l2_model --top flg_l2_model_tb rtl/flg_pkg.sv dv/models/flg_l2_model.sv \
  dv/models/flg_l2_model_tb.sv

# Check that every SystemVerilog file is in the formatter's output form
echo "lint: verible format"
while IFS= read -r source; do
  if ! verible-verilog-format "$source" | cmp -s - "$source"; then
    echo "lint: $source differs from verible-verilog-format output"
    failed=1
  fi
done < <(find rtl dv -name '*.sv' | sort)

if [ "$failed" -ne 0 ]; then
  echo "lint: FAILED"
  exit 1
fi
echo "lint: passed"
