#!/usr/bin/env bash
# Lay out each unit configuration with the stock flow
set -uo pipefail
cd "$(dirname "$0")/.."
export TMPDIR=/tmp

if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "pnr: FLOW_HOME does not point at OpenROAD-flow-scripts"
  exit 1
fi

# Unit configurations as build:unit[:port]. Downstream ports 1 to N differ
# only in their port number, so port 1 stands for all of them.
all_units=(
  storage:qps_buffer
  storage:qps_egress:0
  storage:qps_egress:1
  storage:qps_ingress:0
  storage:qps_ingress:1
  storage:qps_route:0
  storage:qps_route:1
  storage:qps_tlp_gen
  storage:qps_config
  storage:qps_contain
  accel:qps_buffer
  accel:qps_egress:0
  accel:qps_egress:1
  accel:qps_ingress:0
  accel:qps_ingress:1
  accel:qps_route:0
  accel:qps_route:1
  accel:qps_tlp_gen
  accel:qps_config
  accel:qps_contain
)
units=("$@")
[ ${#units[@]} -gt 0 ] || units=("${all_units[@]}")

root=$PWD
work="$root/build/pnr"
cores="${NUM_CORES:-$(nproc)}"
limit="${PNR_TIME_LIMIT:-21600}"
status=0
nicknames=()
mkdir -p "$work"

for unit in "${units[@]}"; do
  IFS=: read -r build name port <<<"$unit"
  nickname="${name}_${build}${port:+_port$port}"
  flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/pnr.mk" QPS_BUILD="$build"
    QPS_UNIT="$name" QPS_PORT="$port" WORK_HOME="$work" NUM_CORES="$cores")
  log="$work/${nickname}.log"
  nicknames+=("$nickname")

  # Synthesize the unit
  echo "pnr: $nickname, synthesis (log in $log)"
  start=$SECONDS
  if ! timeout "$limit" "${flow[@]}" synth >>"$log" 2>&1; then
    echo "pnr: $nickname synthesis FAILED or ran past ${limit} s"
    tail -5 "$log"
    status=1
    continue
  fi

  # Lower the utilization where the die edge at 40% would not hold every port
  # bit. Pins go two tracks apart on M4 and M5, about 9.9 per um of edge.
  stat="$work/reports/asap7/$nickname/base/synth_stat.txt"
  pins=$(awk '/port bits$/ {print $1; exit}' "$stat")
  area=$(awk '/Chip area for/ {area = $NF} END {print area}' "$stat")
  if [ -z "$pins" ] || [ -z "$area" ]; then
    echo "pnr: $nickname, port bits or area missing from $stat"
    status=1
    continue
  fi
  utilization=$(python3 -c "side = 1.25 * $pins / (4 * 9.9) + 2.0
print(max(1, min(40, int(100 * $area / side ** 2))))")
  echo "pnr: $nickname, $pins port bits, $area um2 after synthesis, utilization $utilization%"

  # Run the rest of the flow, continuing from the last finished step
  echo "pnr: $nickname, flow to the final step"
  if ! timeout "$limit" "${flow[@]}" CORE_UTILIZATION="$utilization" >>"$log" 2>&1; then
    echo "pnr: $nickname flow FAILED or ran past ${limit} s after $((SECONDS - start)) s"
    tail -5 "$log"
    status=1
    continue
  fi
  echo "pnr: $nickname flow finished in $((SECONDS - start)) s"

  # Report the figures at both corners
  if ! timeout 3600 "${flow[@]}" run RUN_SCRIPT="$root/syn/pnr_report.tcl" \
    RUN_LOG_NAME_STEM=qps_pnr >"$work/${nickname}_report.log" 2>&1; then
    echo "pnr: $nickname report FAILED (see $work/${nickname}_report.log)"
    tail -5 "$work/${nickname}_report.log"
    status=1
  fi
done

# Summarize every unit of this run, failing on a missing report
if ! python3 syn/read_pnr_reports.py "$work" "${nicknames[@]}"; then
  status=1
fi

exit "$status"
