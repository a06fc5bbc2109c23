#!/usr/bin/env bash
# Self-test of the L2 model with two behavioral L1s
set -u
root="$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)"
cd "${root}"
source dv/unit/bench_common.sh

build=build/l2_model
seeds=(1 2)

# Leave out checked_flags, because this self-test does not start from random state
if ! bench_build "l2 model" "${build}" flg_l2_model_tb l2_model_tb \
    rtl/flg_pkg.sv dv/models/flg_l2_model.sv dv/models/flg_l2_model_tb.sv; then
  failed=1
  bench_finish
  exit 1
fi

for seed in "${seeds[@]}"; do
  bench_run "l2 model: seed ${seed}" "${build}/seed_${seed}.log" '' \
    "${build}/l2_model_tb" "+seed=${seed}" +verilator+error+limit+100
done

bench_finish
