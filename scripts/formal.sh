#!/usr/bin/env bash
# Run every SymbiYosys proof under dv/formal
set -u
cd "$(dirname "$0")/.."
export TMPDIR=/tmp

for tool in sby /usr/bin/time; do
  command -v "$tool" >/dev/null || { echo "formal: $tool not found"; exit 1; }
done

limit=${FORMAL_TIMEOUT:-600}
jobs=${FORMAL_JOBS:-4}
out=build/formal
mkdir -p "$out"

# Run one proof from its own folder, so the paths in the .sby file resolve, and record its status
run_proof() {
  local name=$1
  local start=$SECONDS
  local rc status cpu
  rm -rf "$out/$name"
  (cd dv/formal && /usr/bin/time -f "%U %S" -o "../../$out/$name.cpu" \
    timeout "$limit" sby -f -d "../../$out/$name" "$name.sby") >"$out/$name.log" 2>&1
  rc=$?
  cpu=$(awk 'NF == 2 { printf "%d", $1 + $2 }' "$out/$name.cpu" 2>/dev/null)
  status=$(grep -o 'DONE ([A-Z]*' "$out/$name.log" | tail -1 | cut -c7-)
  if [ "$rc" -eq 124 ]; then
    status=TIMEOUT
  elif [ -z "$status" ]; then
    status=ERROR
  elif [ "$rc" -ne 0 ] && [ "$status" = PASS ]; then
    status=ERROR
  fi
  echo "formal: $name $status ($((SECONDS - start)) s, ${cpu:-?} s CPU)" | tee "$out/$name.status"
}

# Start the proofs side by side, at most $jobs at a time
proofs=()
for proof in dv/formal/*.sby; do
  proofs+=("$(basename "$proof" .sby)")
done
echo "formal: ${#proofs[@]} proofs, $jobs at a time, $limit s each"
for name in "${proofs[@]}"; do
  rm -f "$out/$name.status"
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  run_proof "$name" &
done
wait

# Count the results in proof order, and treat a proof with no status line as failed
passed=0
failed=0
for name in "${proofs[@]}"; do
  if grep -q " PASS (" "$out/$name.status" 2>/dev/null; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    [ -f "$out/$name.status" ] || echo "formal: $name ERROR (no result)"
  fi
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
