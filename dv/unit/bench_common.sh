# Shared steps of the unit bench scripts, sourced from the repository root

passed=0
failed=0

# Compile in slots of the calling make's jobserver, or on every core without one
verilate_jobs=1
make_jobs=()
if [[ "${MAKEFLAGS:-}" != *--jobserver-auth=* ]]; then
  verilate_jobs=$(nproc)
  make_jobs=(-j "${verilate_jobs}")
fi

# Verilator flags of every bench, and those that turn on assertions and random initial state
bench_flags=(--cc --exe --main --timing -Wno-fatal -Wno-lint -Wno-style)
checked_flags=(--assert --x-initial unique --x-assign unique)

# Verilate and compile one bench, with Verilator arguments before -- and make arguments after it
# Usage: bench_build LABEL BUILD_DIR TOP BINARY VERILATOR_ARG... [-- MAKE_ARG...]
bench_build() {
  local label=$1 build=$2 top=$3 binary=$4
  shift 4
  local verilator_args=()
  while [[ $# -gt 0 && $1 != -- ]]; do
    verilator_args+=("$1")
    shift
  done
  [[ $# -gt 0 ]] && shift

  mkdir -p "${build}"
  echo "${label}: building"
  if ! verilator "${bench_flags[@]}" "${verilator_args[@]}" --top-module "${top}" -Mdir "${build}" \
      -o "${binary}" -j "${verilate_jobs}" >"${build}/build.log" 2>&1 ||
      ! make -C "${build}" -f "V${top}.mk" "${make_jobs[@]}" "$@" >>"${build}/build.log" 2>&1; then
    echo "${label}: build FAILED, see ${build}/build.log"
    return 1
  fi
}

# Run one seed of a bench, print its lines that match PROGRESS, and count it
# Usage: bench_run LABEL LOG PROGRESS COMMAND...
bench_run() {
  local label=$1 log=$2 progress=$3
  shift 3

  timeout 600 "$@" >"${log}" 2>&1
  if [[ -n "${progress}" ]]; then
    grep -E "${progress}" "${log}" | sed "s/^/${label}: /"
  fi

  if grep -q '^1 passed, 0 failed' "${log}"; then
    echo "${label}: passed"
    passed=$((passed + 1))
  else
    echo "${label}: FAILED, see ${log}"
    grep -m8 -E 'FAIL|Error|Assert' "${log}"
    failed=$((failed + 1))
  fi
}

# Print the closing count and return the verdict
bench_finish() {
  echo "${passed} passed, ${failed} failed"
  [[ ${failed} -eq 0 ]]
}
