#!/usr/bin/env bash
# Lint each shipped build with Verilator and slang
set -uo pipefail
cd "$(dirname "$0")/.."
mkdir -p build/lint

# Start every check at once, each with its own log
pids=()
names=()
for build in "$@"; do
  echo "lint: verilator -Wall on the $build build"
  verilator --lint-only -Wall scripts/waivers.vlt -f "rtl/qps_${build}.f" \
    --top-module "qps_switch_${build}" >"build/lint/verilator_$build.log" 2>&1 &
  pids+=($!)
  names+=("verilator_$build")
  echo "lint: slang on the $build build"
  slang -f "rtl/qps_${build}.f" --top "qps_switch_${build}" -Werror \
    >"build/lint/slang_$build.log" 2>&1 &
  pids+=($!)
  names+=("slang_$build")
done

# Print each log in order and collect the results
status=0
for index in "${!pids[@]}"; do
  if wait "${pids[$index]}"; then
    echo "lint: ${names[$index]} clean"
  else
    echo "lint: ${names[$index]} FAILED"
    status=1
  fi
  cat "build/lint/${names[$index]}.log"
done
[ "$status" -eq 0 ] && echo "lint: clean" || echo "lint: FAILED"
exit "$status"
