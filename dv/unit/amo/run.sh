#!/usr/bin/env bash
# Atomics directed test on the whole block at the minimum sizes
set -u
root="$(cd "$(dirname "${BASH_SOURCE[0]}")/../../.." && pwd)"
cd "${root}"
source dv/unit/bench_common.sh

build="build/unit_amo"
seeds=(1 2)

# Build with coverage into its own folder when the coverage run asks for it
coverage_flags=()
if [[ -n "${FLG_COVERAGE_DIR:-}" ]]; then
  build="build/coverage/unit_amo"
  coverage_flags=(--coverage-line --coverage-user)
fi

if ! bench_build "unit amo" "${build}" flg_amo_tb flg_amo_tb "${checked_flags[@]}" "${coverage_flags[@]}" \
    -f rtl/flg_lsu_sim.f +incdir+dv/tb dv/tb/flg_tb_mem_pkg.sv dv/tb/flg_tb_pkg.sv \
    dv/models/flg_l2_model.sv dv/models/flg_l2tlb_model.sv dv/unit/amo/flg_amo_tb.sv \
    -- OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0; then
  failed=${#seeds[@]}
  bench_finish
  exit 1
fi

for seed in "${seeds[@]}"; do
  coverage_file=()
  if [[ -n "${FLG_COVERAGE_DIR:-}" ]]; then
    coverage_file=("+verilator+coverage+file+${FLG_COVERAGE_DIR}/unit_amo_seed_${seed}.dat")
  fi
  bench_run "unit amo: seed ${seed}" "${build}/seed_${seed}.log" '^phase|checks' \
    "${build}/flg_amo_tb" +verilator+rand+reset+2 "+seed=${seed}" "${coverage_file[@]}"
done

bench_finish
