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
  if ! rumur --quiet --threads 1 --deadlock-detection stuck --output "${c_file}" "${source}" ||
    ! cc -O2 -mcx16 -o "${binary}" "${c_file}" -lpthread; then
    echo "model ${name}: FAIL, does not build"
    failed=$((failed + 1))
    return
  fi
  echo "model ${name}: checking"
  local start=${SECONDS} status=0
  timeout 300 "${binary}" >"${log}" 2>&1 || status=$?
  if [[ ${status} -eq 124 ]]; then
    echo "model ${name}: FAIL, timed out after 300 s"
    failed=$((failed + 1))
    return
  fi
  local states
  states=$(grep -Eo '[0-9]+ states, [0-9]+ rules fired' "${log}" | tail -1 || true)
  if [[ "${expect}" == pass ]]; then
    if [[ ${status} -eq 0 ]] && grep -q 'No error found' "${log}"; then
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

# Write a copy of a model with some constants changed, each given as NAME=VALUE
variant() {
  local source="$1" target="$2"
  shift 2
  cp "${source}" "${target}"
  local setting constant value
  for setting in "$@"; do
    constant="${setting%%=*}"
    value="${setting#*=}"
    sed -i "s/^\(  ${constant}: \).*;/\1${value};/" "${target}"
    if ! grep -q "^  ${constant}: ${value};" "${target}"; then
      echo "model variant ${target}: no constant ${constant}" >&2
      return 1
    fi
  done
}

coherence="${root}/models/flg_coherence.m"
pipeline="${root}/models/flg_l1_pipeline.m"
ordering="${root}/models/flg_ordering.m"

check coherence "${coherence}" pass
check l1_pipeline "${pipeline}" pass

# Run each litmus shape of the ordering model
shapes=(mp corr sb lr_sc mp_aq corr_own_line mp_tso)
for shape in "${!shapes[@]}"; do
  variant "${ordering}" "${out}/ordering_${shapes[shape]}.m" "SHAPE=${shape}"
  check "ordering_${shapes[shape]}" "${out}/ordering_${shapes[shape]}.m" pass
done

# Each variant drops one rule, and the model must show why it is needed
variant "${coherence}" "${out}/coherence_hold_any.m" HOLD_ANY_WAITER=true
check coherence_hold_any "${out}/coherence_hold_any.m" "deadlock"
variant "${pipeline}" "${out}/pipeline_no_probe_filter.m" PROBE_FILTER=false
check pipeline_no_probe_filter "${out}/pipeline_no_probe_filter.m" "not held"
variant "${pipeline}" "${out}/pipeline_no_merge_lock.m" MERGE_LOCK=false
check pipeline_no_merge_lock "${out}/pipeline_no_merge_lock.m" "not held in M"
variant "${pipeline}" "${out}/pipeline_upgrade_readable.m" UPGRADE_FILL_PENDING=false
check pipeline_upgrade_readable "${out}/pipeline_upgrade_readable.m" "way.tag"
variant "${ordering}" "${out}/ordering_no_load_order.m" SHAPE=1 LOAD_ORDER=false
check ordering_no_load_order "${out}/ordering_no_load_order.m" "CoRR"
variant "${ordering}" "${out}/ordering_no_load_order_forwarded.m" SHAPE=5 LOAD_ORDER=false
check ordering_no_load_order_forwarded "${out}/ordering_no_load_order_forwarded.m" "CoRR"
variant "${ordering}" "${out}/ordering_no_pipe_marks.m" SHAPE=1 PIPE_MARKS=false
check ordering_no_pipe_marks "${out}/ordering_no_pipe_marks.m" "CoRR"
variant "${ordering}" "${out}/ordering_no_eviction_marks.m" SHAPE=5 EVICTION_MARKS=false
check ordering_no_eviction_marks "${out}/ordering_no_eviction_marks.m" "CoRR"
variant "${ordering}" "${out}/ordering_no_fence_order.m" SHAPE=0 FENCE_ORDER=false
check ordering_no_fence_order "${out}/ordering_no_fence_order.m" "MP"
variant "${ordering}" "${out}/ordering_no_epochs.m" SHAPE=0 FENCE_EPOCHS=false
check ordering_no_epochs "${out}/ordering_no_epochs.m" "MP"
variant "${ordering}" "${out}/ordering_no_acquire_order.m" SHAPE=4 ACQUIRE_ORDER=false
check ordering_no_acquire_order "${out}/ordering_no_acquire_order.m" "MP"
variant "${ordering}" "${out}/ordering_no_fence_drain.m" SHAPE=2 FENCE_DRAIN=false
check ordering_no_fence_drain "${out}/ordering_no_fence_drain.m" "SB"
variant "${ordering}" "${out}/ordering_no_lockout_wait.m" SHAPE=3 LOCKOUT_WAIT=false
check ordering_no_lockout_wait "${out}/ordering_no_lockout_wait.m" "lock-out window"

# A snoop to an absent line need not mark loads, because the eviction did
for shape in 0 1 5; do
  variant "${ordering}" "${out}/ordering_${shapes[shape]}_no_absent_snoop_marks.m" "SHAPE=${shape}" ABSENT_SNOOP_MARKS=false
  check "ordering_${shapes[shape]}_no_absent_snoop_marks" "${out}/ordering_${shapes[shape]}_no_absent_snoop_marks.m" pass
done

echo "${passed} passed, ${failed} failed"
[[ ${failed} -eq 0 ]]
