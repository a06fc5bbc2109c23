#!/usr/bin/env bash
# Self-test of the L2 model with two behavioral L1s
set -u
root="$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)"
cd "${root}"
build=build/l2_model
mkdir -p "${build}"
passed=0
failed=0

# Compile in slots of the calling make's jobserver, or on every core without one
verilate_jobs=1
make_jobs=()
if [[ "${MAKEFLAGS:-}" != *--jobserver-auth=* ]]; then
  verilate_jobs=$(nproc)
  make_jobs=(-j "${verilate_jobs}")
fi

echo "l2 model: building"
if ! verilator --cc --exe --main --timing -Wno-fatal -Wno-lint -Wno-style rtl/flg_pkg.sv \
    dv/models/flg_l2_model.sv dv/models/flg_l2_model_tb.sv \
    --top-module flg_l2_model_tb -Mdir "${build}" -o l2_model_tb -j "${verilate_jobs}" >"${build}/build.log" 2>&1 ||
    ! make -C "${build}" -f Vflg_l2_model_tb.mk "${make_jobs[@]}" >>"${build}/build.log" 2>&1; then
  echo "l2 model: build FAILED, see ${build}/build.log"
  echo "0 passed, 1 failed"
  exit 1
fi

for seed in 1 2; do
  log="${build}/seed_${seed}.log"
  timeout 600 "${build}/l2_model_tb" "+seed=${seed}" +verilator+error+limit+100 >"${log}" 2>&1
  if grep -q '^1 passed, 0 failed' "${log}"; then
    echo "l2 model: seed ${seed} passed"
    passed=$((passed + 1))
  else
    echo "l2 model: seed ${seed} FAILED, see ${log}"
    failed=$((failed + 1))
  fi
done

echo "${passed} passed, ${failed} failed"
[[ ${failed} -eq 0 ]]
