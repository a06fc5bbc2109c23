#!/usr/bin/env bash
# L1 and miss handling unit test at both ends of the MSHR and way ranges
set -u
root="$(cd "$(dirname "${BASH_SOURCE[0]}")/../../.." && pwd)"
cd "${root}"
source dv/unit/bench_common.sh

configs=(
  "default:MSHR_COUNT=16 L1_WAYS=8"
  "min:MSHR_COUNT=4 L1_WAYS=4"
)
seeds=(1 2 3)

for entry in "${configs[@]}"; do
  name=${entry%%:*}
  params=()
  for p in ${entry#*:}; do params+=("-G${p}"); done
  build="build/unit_l1/${name}"

  if ! bench_build "unit l1: ${name}" "${build}" flg_l1_tb flg_l1_tb "${checked_flags[@]}" "${params[@]}" \
      -y rtl -y rtl/macros rtl/flg_pkg.sv rtl/flg_lsu_if.sv dv/models/flg_l2_model.sv dv/unit/l1/flg_l1_tb.sv \
      rtl/checkers/flg_dcache_checker.sv rtl/checkers/flg_mshr_checker.sv rtl/checkers/flg_hold_checker.sv \
      rtl/checkers/flg_mshr_dc_arb_checker.sv; then
    failed=$((failed + 2 * ${#seeds[@]}))
    continue
  fi

  # Run the cache phases and the way predictor phases of each seed
  for seed in "${seeds[@]}"; do
    for run in cache predictor; do
      args=(+verilator+rand+reset+2 "+seed=${seed}")
      [[ ${run} == predictor ]] && args+=(+predictor)
      bench_run "unit l1: ${name} ${run} seed ${seed}" "${build}/${run}_seed_${seed}.log" '^phase' \
        "${build}/flg_l1_tb" "${args[@]}"
    done
  done
done

bench_finish
