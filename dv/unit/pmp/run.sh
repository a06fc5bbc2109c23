#!/usr/bin/env bash
# PMP registers and check unit test against the reference rules
set -u
root="$(cd "$(dirname "${BASH_SOURCE[0]}")/../../.." && pwd)"
cd "${root}"
source dv/unit/bench_common.sh

build="build/unit_pmp"
seeds=(1 2 3)

if ! bench_build "unit pmp" "${build}" flg_pmp_tb flg_pmp_tb "${checked_flags[@]}" \
    rtl/flg_pkg.sv rtl/flg_lsu_if.sv rtl/flg_lsu_csr.sv rtl/flg_pmp.sv \
    rtl/checkers/flg_lsu_csr_checker.sv dv/unit/pmp/flg_pmp_tb.sv; then
  failed=${#seeds[@]}
  bench_finish
  exit 1
fi

for seed in "${seeds[@]}"; do
  bench_run "unit pmp: seed ${seed}" "${build}/seed_${seed}.log" '^phase' \
    "${build}/flg_pmp_tb" +verilator+rand+reset+2 "+seed=${seed}"
done

bench_finish
