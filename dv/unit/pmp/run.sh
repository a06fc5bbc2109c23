#!/usr/bin/env bash
# PMP registers and check unit test against the reference rules
set -u
root="$(cd "$(dirname "${BASH_SOURCE[0]}")/../../.." && pwd)"
cd "${root}"

seeds=(1 2 3)
passed=0
failed=0
build="build/unit_pmp"
mkdir -p "${build}"

# Compile in slots of the calling make's jobserver, or on every core without one
verilate_jobs=1
make_jobs=()
if [[ "${MAKEFLAGS:-}" != *--jobserver-auth=* ]]; then
  verilate_jobs=$(nproc)
  make_jobs=(-j "${verilate_jobs}")
fi

# Build with assertions on, from random initial state
echo "unit pmp: building"
if ! verilator --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    --x-initial unique --x-assign unique \
    rtl/flg_pkg.sv rtl/flg_lsu_if.sv rtl/flg_lsu_csr.sv rtl/flg_pmp.sv \
    rtl/checkers/flg_lsu_csr_checker.sv dv/unit/pmp/flg_pmp_tb.sv \
    --top-module flg_pmp_tb -Mdir "${build}" -o flg_pmp_tb -j "${verilate_jobs}" >"${build}/build.log" 2>&1 ||
    ! make -C "${build}" -f Vflg_pmp_tb.mk "${make_jobs[@]}" >>"${build}/build.log" 2>&1; then
  echo "unit pmp: build FAILED, see ${build}/build.log"
  echo "0 passed, ${#seeds[@]} failed"
  exit 1
fi

for seed in "${seeds[@]}"; do
  log="${build}/seed_${seed}.log"
  timeout 600 "${build}/flg_pmp_tb" +verilator+rand+reset+2 "+seed=${seed}" >"${log}" 2>&1
  grep -E '^phase' "${log}" | sed "s/^/unit pmp: seed ${seed}: /"
  if grep -q '^1 passed, 0 failed' "${log}"; then
    passed=$((passed + 1))
  else
    echo "unit pmp: seed ${seed} FAILED, see ${log}"
    grep -m5 -E 'FAIL|Error' "${log}"
    failed=$((failed + 1))
  fi
done

echo "${passed} passed, ${failed} failed"
[[ ${failed} -eq 0 ]]
