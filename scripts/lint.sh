#!/usr/bin/env bash
# Lint each shipped build with Verilator and slang
set -euo pipefail
cd "$(dirname "$0")/.."
status=0
for build in "$@"; do
  echo "lint: verilator -Wall on the $build build"
  if ! verilator --lint-only -Wall scripts/waivers.vlt -f "rtl/qps_${build}.f" \
      --top-module "qps_switch_${build}"; then
    status=1
  fi
  echo "lint: slang on the $build build"
  if ! slang -f "rtl/qps_${build}.f" --top "qps_switch_${build}" -Werror; then
    status=1
  fi
done
[ "$status" -eq 0 ] && echo "lint: clean" || echo "lint: FAILED"
exit "$status"
