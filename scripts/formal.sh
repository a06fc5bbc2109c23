#!/usr/bin/env bash
# Run the SymbiYosys proofs of one proof list under dv/formal
set -u
cd "$(dirname "$0")/.."
export TMPDIR=/tmp

for tool in sby /usr/bin/time; do
  command -v "$tool" >/dev/null || { echo "formal: $tool not found"; exit 1; }
done

set_name=${1:-ci}
limit=${FORMAL_TIMEOUT:-600}
jobs=${FORMAL_JOBS:-4}
out=build/formal
mkdir -p "$out"

# Read the proof lists, one proof name a line
read_list() {
  grep -v '^\s*#' "dv/formal/proofs_$1.txt" | awk 'NF { print $1 }'
}
for list in ci long; do
  [ -f "dv/formal/proofs_$list.txt" ] || { echo "formal: dv/formal/proofs_$list.txt is missing"; exit 1; }
done
case "$set_name" in
  ci | long) mapfile -t proofs < <(read_list "$set_name") ;;
  all) mapfile -t proofs < <(read_list ci; read_list long) ;;
  *) echo "formal: unknown proof list $set_name"; exit 1 ;;
esac
[ "${#proofs[@]}" -gt 0 ] || { echo "formal: the $set_name list is empty"; exit 1; }

# Keep only the proofs whose name matches FORMAL_ONLY, when it is set
if [ -n "${FORMAL_ONLY:-}" ]; then
  mapfile -t proofs < <(printf '%s\n' "${proofs[@]}" | grep -E -- "$FORMAL_ONLY")
  [ "${#proofs[@]}" -gt 0 ] || { echo "formal: no proof of the $set_name list matches $FORMAL_ONLY"; exit 1; }
fi

# Fail on a proof file that neither list names, or a listed proof with no file
listed=" $(read_list ci | tr '\n' ' ') $(read_list long | tr '\n' ' ') "
unlisted=0
for file in dv/formal/*.sby; do
  name=$(basename "$file" .sby)
  if [[ "$listed" != *" $name "* ]]; then
    echo "formal: $name is in no proof list"
    unlisted=$((unlisted + 1))
  fi
done
for name in "${proofs[@]}"; do
  [ -f "dv/formal/$name.sby" ] || { echo "formal: $name is listed but has no .sby file"; unlisted=$((unlisted + 1)); }
done

# Run one proof from its own folder, so the paths in the .sby file resolve, and record its status
run_proof() {
  local name=$1
  local start=$SECONDS
  local rc status cpu
  rm -rf "${out:?}/$name"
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
  if [ -n "${FLG_CPU_LEDGER:-}" ]; then
    printf '%s\tproof\tformal\t%s\t%s\t%s\n' "${FLG_CPU_TARGET:--}" "$name" "${cpu:-0}" "$((SECONDS - start))" >>"$FLG_CPU_LEDGER"
  fi
}

# Share the slots of make's jobserver when there is one. This script puts its own slot into the pool
# and takes one from it for every proof, so the proofs never oversubscribe the cores that make ci shares.
fifo=$(sed -n 's/.*--jobserver-auth=fifo:\([^ ]*\).*/\1/p' <<<"${MAKEFLAGS:-}")
if [ -n "$fifo" ] && [ -p "$fifo" ]; then
  exec 3<>"$fifo"
  printf + >&3
else
  fifo=
fi

# Start the proofs side by side, at most $jobs at a time
echo "formal: ${#proofs[@]} proofs of the $set_name list, $jobs at a time, $limit s each${fifo:+, each in a jobserver slot}"
for name in "${proofs[@]}"; do
  rm -f "$out/$name.status"
  [ -f "dv/formal/$name.sby" ] || continue
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  if [ -n "$fifo" ]; then
    IFS= read -r -N 1 -u 3 token
    { run_proof "$name"; printf %s "$token" >&3; } &
  else
    run_proof "$name" &
  fi
done
wait

# Take back the slot put into the pool
if [ -n "$fifo" ]; then
  IFS= read -r -N 1 -u 3 _
  exec 3>&-
fi

# Count the results in list order, and treat a proof with no status line as failed
passed=0
failed=$unlisted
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
