#!/usr/bin/env bash
# Run every SymbiYosys proof under dv/formal
set -u
cd "$(dirname "$0")/.."
export TMPDIR=/tmp

command -v sby >/dev/null || { echo "formal: sby not found"; exit 1; }

limit=${FORMAL_TIMEOUT:-600}
mkdir -p build/formal
passed=0
failed=0

# Name every proof, one a line
proofs=(
  stlf_select
  sb_store_once
  sb_store_reaches
  sb_write_owned
  dcache_state_m
  mshr_entry_bound
  replay_bound
  load_value
  load_value_cover
  lq_replay
  lq_replay_cover
  mshr_surround
  mshr_bound_cover
)

# Fail on a proof file that the list leaves out
for file in dv/formal/*.sby; do
  name=$(basename "$file" .sby)
  if [[ " ${proofs[*]} " != *" $name "* ]]; then
    echo "formal: $name is not in the proof list"
    failed=$((failed + 1))
  fi
done

for name in "${proofs[@]}"; do
  start=$SECONDS

  # Run the proof from its own folder, so the paths in the .sby file resolve
  (cd dv/formal && timeout "$limit" sby -f -d "../../build/formal/$name" "$name.sby") \
    >"build/formal/$name.log" 2>&1
  rc=$?
  status=$(grep -o 'DONE ([A-Z]*' "build/formal/$name.log" | tail -1 | cut -c7-)
  if [ "$rc" -eq 124 ]; then
    status=TIMEOUT
  elif [ -z "$status" ]; then
    status=ERROR
  fi

  if [ "$rc" -eq 0 ] && [ "$status" = PASS ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
  echo "formal: $name $status ($((SECONDS - start)) s)"
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
