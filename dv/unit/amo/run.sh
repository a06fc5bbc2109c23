#!/usr/bin/env bash
# Atomics directed test on the whole block at the minimum sizes
set -u
root="$(cd "$(dirname "${BASH_SOURCE[0]}")/../../.." && pwd)"
cd "${root}"

build="build/unit_amo"
seeds=(1 2)
passed=0
failed=0

# Compile in slots of the calling make's jobserver, or on every core without one
verilate_jobs=1
make_jobs=()
if [[ "${MAKEFLAGS:-}" != *--jobserver-auth=* ]]; then
  verilate_jobs=$(nproc)
  make_jobs=(-j "${verilate_jobs}")
fi

# Build with coverage into its own folder when the coverage run asks for it
coverage_flags=()
if [[ -n "${FLG_COVERAGE_DIR:-}" ]]; then
  build="build/coverage/unit_amo"
  coverage_flags=(--coverage-line --coverage-user)
fi
mkdir -p "${build}"

# Build with assertions on, from random initial state
echo "unit amo: building"
if ! verilator --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    --x-initial unique --x-assign unique "${coverage_flags[@]}" -f rtl/flg_lsu_sim.f +incdir+dv/tb \
    dv/tb/flg_tb_mem_pkg.sv dv/tb/flg_tb_pkg.sv \
    dv/models/flg_l2_model.sv dv/models/flg_l2tlb_model.sv dv/unit/amo/flg_amo_tb.sv \
    --top-module flg_amo_tb -Mdir "${build}" -o flg_amo_tb -j "${verilate_jobs}" >"${build}/build.log" 2>&1 ||
    ! make -C "${build}" -f Vflg_amo_tb.mk "${make_jobs[@]}" OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0 \
      >>"${build}/build.log" 2>&1; then
  echo "unit amo: build FAILED, see ${build}/build.log"
  echo "0 passed, ${#seeds[@]} failed"
  exit 1
fi

for seed in "${seeds[@]}"; do
  log="${build}/seed_${seed}.log"
  coverage_file=()
  if [[ -n "${FLG_COVERAGE_DIR:-}" ]]; then
    coverage_file=("+verilator+coverage+file+${FLG_COVERAGE_DIR}/unit_amo_seed_${seed}.dat")
  fi
  timeout 600 "${build}/flg_amo_tb" +verilator+rand+reset+2 "+seed=${seed}" "${coverage_file[@]}" >"${log}" 2>&1
  grep -E '^phase|checks' "${log}" | sed "s/^/unit amo: seed ${seed}: /"
  if grep -q '^1 passed, 0 failed' "${log}"; then
    passed=$((passed + 1))
  else
    echo "unit amo: seed ${seed} FAILED, see ${log}"
    grep -m8 -E 'FAIL|Error|Assert' "${log}"
    failed=$((failed + 1))
  fi
done

echo "${passed} passed, ${failed} failed"
[[ ${failed} -eq 0 ]]
