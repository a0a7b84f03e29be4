#!/usr/bin/env bash
# Elaborate each build in Yosys and reject latches, loops, undriven and multiply driven nets
set -euo pipefail
cd "$(dirname "$0")/.."
mkdir -p build/elab
status=0
for build in "$@"; do
  log="build/elab/${build}.log"
  echo "elab: yosys on the $build build"
  files=$(tr '\n' ' ' < "rtl/qps_${build}.f")
  if ! yosys -q -l "$log" -p "read_slang -DSYNTHESIS --top qps_switch_${build} ${files}; \
      hierarchy -check -top qps_switch_${build}; proc; flatten; opt_clean; opt_dff; \
      check -assert; select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$aldff t:\$aldffe" >/dev/null; then
    echo "elab: $build FAILED (see $log)"
    grep -E "Warning|Error|ERROR" "$log" | head -40 || true
    status=1
    continue
  fi
  echo "elab: $build clean"
done
exit "$status"
