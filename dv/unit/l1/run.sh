#!/usr/bin/env bash
# L1 and miss handling unit test at both ends of the MSHR and way ranges
set -u
root="$(cd "$(dirname "${BASH_SOURCE[0]}")/../../.." && pwd)"
cd "${root}"

configs=(
  "default:MSHR_COUNT=16 L1_WAYS=8"
  "min:MSHR_COUNT=4 L1_WAYS=4"
)
seeds=(1 2 3)
passed=0
failed=0

# Compile in slots of the calling make's jobserver, or on every core without one
verilate_jobs=1
make_jobs=()
if [[ "${MAKEFLAGS:-}" != *--jobserver-auth=* ]]; then
  verilate_jobs=$(nproc)
  make_jobs=(-j "${verilate_jobs}")
fi

for entry in "${configs[@]}"; do
  name=${entry%%:*}
  params=()
  for p in ${entry#*:}; do params+=("-G${p}"); done
  build="build/unit_l1/${name}"
  mkdir -p "${build}"

  # Build with assertions on, from random initial state
  echo "unit l1: building ${name}"
  if ! verilator --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      --x-initial unique --x-assign unique "${params[@]}" -y rtl -y rtl/macros \
      rtl/flg_pkg.sv rtl/flg_lsu_if.sv dv/models/flg_l2_model.sv dv/unit/l1/flg_l1_tb.sv \
      rtl/checkers/flg_dcache_checker.sv rtl/checkers/flg_mshr_checker.sv rtl/checkers/flg_hold_checker.sv \
      rtl/checkers/flg_mshr_dc_arb_checker.sv \
      --top-module flg_l1_tb -Mdir "${build}" -o flg_l1_tb -j "${verilate_jobs}" >"${build}/build.log" 2>&1 ||
      ! make -C "${build}" -f Vflg_l1_tb.mk "${make_jobs[@]}" >>"${build}/build.log" 2>&1; then
    echo "unit l1: ${name} build FAILED, see ${build}/build.log"
    failed=$((failed + 2 * ${#seeds[@]}))
    continue
  fi

  # Run the cache phases and the way predictor phases of each seed
  for seed in "${seeds[@]}"; do
    for run in cache predictor; do
      log="${build}/${run}_seed_${seed}.log"
      args=(+verilator+rand+reset+2 "+seed=${seed}")
      [[ ${run} == predictor ]] && args+=(+predictor)
      timeout 600 "${build}/flg_l1_tb" "${args[@]}" >"${log}" 2>&1
      grep -E '^phase' "${log}" | sed "s/^/unit l1: ${name} ${run} seed ${seed}: /"
      if grep -q '^1 passed, 0 failed' "${log}"; then
        passed=$((passed + 1))
      else
        echo "unit l1: ${name} ${run} seed ${seed} FAILED, see ${log}"
        grep -m5 -E 'FAIL|Error' "${log}"
        failed=$((failed + 1))
      fi
    done
  done
done

echo "${passed} passed, ${failed} failed"
[[ ${failed} -eq 0 ]]
