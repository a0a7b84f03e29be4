#!/usr/bin/env bash
# Synthesize and time each build at the slow corner
set -euo pipefail
cd "$(dirname "$0")/.."
export TMPDIR=/tmp

if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "synth: FLOW_HOME does not point at OpenROAD-flow-scripts"
  exit 1
fi

root=$PWD
work="$root/build/syn"
cores="${NUM_CORES:-$(nproc)}"
limit="${SYNTH_TIME_LIMIT:-3600}"
status=0
mkdir -p "$work"

for build in "$@"; do
  flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk"
    QPS_BUILD="$build" WORK_HOME="$work" NUM_CORES="$cores")
  reports="$work/reports/asap7/qps_${build}/base"
  logs="$work/logs/asap7/qps_${build}/base"

  # Start from a clean synthesis so that RTL, config and SDC changes count
  echo "synth: $build build, yosys through the flow (log in $logs)"
  "${flow[@]}" clean_synth >/dev/null
  if ! timeout "$limit" "${flow[@]}" synth >"$work/${build}_synth.log" 2>&1; then
    echo "synth: $build synthesis FAILED or ran past ${limit} s (see $work/${build}_synth.log)"
    tail -20 "$work/${build}_synth.log"

    # Repeat the front end with full logging, because the flow's log level hides slang's messages
    echo "synth: $build front-end messages"
    timeout "$limit" "${flow[@]}" YOSYS_FLAGS= do-yosys-canonicalize 2>&1 |
      grep -E "(error|warning): " | sort | uniq -c | head -40 || true
    status=1
    continue
  fi

  echo "synth: $build build, timing at the slow corner"
  if ! timeout "$limit" "${flow[@]}" run RUN_SCRIPT="$root/syn/synth_timing.tcl" \
    RUN_LOG_NAME_STEM=qps_timing >"$work/${build}_timing.log" 2>&1; then
    echo "synth: $build timing FAILED or ran past ${limit} s (see $work/${build}_timing.log)"
    tail -20 "$work/${build}_timing.log"
    status=1
    continue
  fi

  if ! python3 syn/read_reports.py "$build" "$reports"; then
    status=1
  fi
done

exit "$status"
