#!/usr/bin/env bash
# Elaborate each build in Yosys and reject latches, loops, undriven and multiply driven nets
set -uo pipefail
cd "$(dirname "$0")/.."
mkdir -p build/elab

# Elaborate one build
elab_one() {
  local build=$1 log="build/elab/$1.log" files
  files=$(tr '\n' ' ' < "rtl/qps_${build}.f")
  yosys -q -l "$log" -p "read_slang -DSYNTHESIS --top qps_switch_${build} ${files}; \
      hierarchy -check -top qps_switch_${build}; proc; flatten; opt_clean; opt_dff; \
      check -assert; select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$aldff t:\$aldffe" >/dev/null
}

# Elaborate the builds side by side
pids=()
for build in "$@"; do
  echo "elab: yosys on the $build build"
  elab_one "$build" &
  pids+=($!)
done

status=0
index=0
for build in "$@"; do
  if wait "${pids[$index]}"; then
    echo "elab: $build clean"
  else
    echo "elab: $build FAILED (see build/elab/$build.log)"
    grep -E "Warning|Error|ERROR" "build/elab/$build.log" | head -40 || true
    status=1
  fi
  index=$((index + 1))
done
exit "$status"
