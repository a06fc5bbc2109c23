#!/usr/bin/env bash
# Lint the block with Verilator and slang at the default build and both range ends
set -u
cd "$(dirname "$0")/.."

configs=(
  "default:LQ_ENTRIES=72 SQ_ENTRIES=48 MSHR_COUNT=16 L1_WAYS=8"
  "min:LQ_ENTRIES=32 SQ_ENTRIES=24 MSHR_COUNT=4 L1_WAYS=4"
  "max:LQ_ENTRIES=96 SQ_ENTRIES=64 MSHR_COUNT=16 L1_WAYS=8"
)

for tool in verilator slang verible-verilog-format; do
  command -v "$tool" >/dev/null || { echo "lint: $tool not found"; exit 1; }
done

mkdir -p build/lint
failed=0
for entry in "${configs[@]}"; do
  name=${entry%%:*}
  params=${entry#*:}
  vparams=()
  sparams=()
  for p in $params; do
    vparams+=("-G$p")
    sparams+=("-G" "$p")
  done

  # Run Verilator with every warning on
  echo "lint: verilator $name"
  if ! verilator --lint-only -Wall --top-module flg_lsu "${vparams[@]}" \
      lint/verilator_waivers.vlt -f rtl/flg_lsu.f rtl/macros/*.sv >"build/lint/verilator_$name.log" 2>&1; then
    cat "build/lint/verilator_$name.log"
    echo "lint: verilator $name FAILED"
    failed=1
  fi

  # Run slang on the same build
  echo "lint: slang $name"
  if ! slang --top flg_lsu "${sparams[@]}" -f rtl/flg_lsu.f rtl/macros/*.sv >"build/lint/slang_$name.log" 2>&1; then
    cat "build/lint/slang_$name.log"
    echo "lint: slang $name FAILED"
    failed=1
  elif grep -q "warning:" "build/lint/slang_$name.log"; then
    cat "build/lint/slang_$name.log"
    echo "lint: slang $name has warnings"
    failed=1
  fi
done

# Check that every SystemVerilog file is in the formatter's output form
echo "lint: verible format"
while IFS= read -r source; do
  if ! verible-verilog-format "$source" | cmp -s - "$source"; then
    echo "lint: $source differs from verible-verilog-format output"
    failed=1
  fi
done < <(find rtl dv -name '*.sv' | sort)

if [ "$failed" -ne 0 ]; then
  echo "lint: FAILED"
  exit 1
fi
echo "lint: passed"
