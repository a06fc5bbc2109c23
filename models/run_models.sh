#!/usr/bin/env bash
# Murphi model checks
set -euo pipefail

root="$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)"
out="${root}/build/models"
mkdir -p "${out}"

if ! command -v rumur >/dev/null 2>&1; then
  echo "rumur not found (Debian package rumur)" >&2
  exit 1
fi

passed=0
failed=0

# Build and run one model; expect is pass or the error text a variant must hit
check() {
  local name="$1" source="$2" expect="$3"
  local c_file="${out}/${name}.c" binary="${out}/${name}" log="${out}/${name}.log"
  echo "model ${name}: generating"
  rumur --quiet --deadlock-detection stuck --output "${c_file}" "${source}"
  cc -O2 -mcx16 -o "${binary}" "${c_file}" -lpthread
  echo "model ${name}: checking"
  local start=${SECONDS}
  timeout 300 "${binary}" >"${log}" 2>&1 || true
  local states
  states=$(grep -Eo '[0-9]+ states, [0-9]+ rules fired' "${log}" | tail -1 || true)
  if [[ "${expect}" == pass ]]; then
    if grep -q 'No error found' "${log}"; then
      echo "model ${name}: pass (${states}, $((SECONDS - start)) s)"
      passed=$((passed + 1))
      return
    fi
  elif grep -A2 'error trace for the error' "${log}" | tail -1 | grep -q -- "${expect}"; then
    echo "model ${name}: counterexample found as expected (${expect})"
    passed=$((passed + 1))
    return
  fi
  echo "model ${name}: FAIL, see ${log}"
  failed=$((failed + 1))
}

# Write a copy of a model with one constant changed
variant() {
  local source="$1" constant="$2" value="$3" target="$4"
  sed "s/^\(  ${constant}: \).*;/\1${value};/" "${source}" >"${target}"
  grep -q "^  ${constant}: ${value};" "${target}"
}

coherence="${root}/models/flg_coherence.m"
pipeline="${root}/models/flg_l1_pipeline.m"

check coherence "${coherence}" pass
check l1_pipeline "${pipeline}" pass

# Each variant drops one rule, and the model must show why it is needed
variant "${coherence}" HOLD_ANY_WAITER true "${out}/coherence_hold_any.m"
check coherence_hold_any "${out}/coherence_hold_any.m" "deadlock"
variant "${pipeline}" PROBE_FILTER false "${out}/pipeline_no_probe_filter.m"
check pipeline_no_probe_filter "${out}/pipeline_no_probe_filter.m" "not held"
variant "${pipeline}" MERGE_LOCK false "${out}/pipeline_no_merge_lock.m"
check pipeline_no_merge_lock "${out}/pipeline_no_merge_lock.m" "not held in M"
variant "${pipeline}" UPGRADE_FILL_PENDING false "${out}/pipeline_upgrade_readable.m"
check pipeline_upgrade_readable "${out}/pipeline_upgrade_readable.m" "way.tag"

echo "${passed} passed, ${failed} failed"
[[ ${failed} -eq 0 ]]
