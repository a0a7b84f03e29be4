#!/usr/bin/env bash
# Gate-level checks of the synthesized builds
set -uo pipefail
cd "$(dirname "$0")/.."
export TMPDIR=/tmp

builds=("$@")
[ ${#builds[@]} -gt 0 ] || builds=(storage accel)
root=$PWD
work="$root/build/syn"
jobs=${JOBS:-$(nproc)}
limit=${GLS_TIME_LIMIT:-7200}
memory_kb=${GLS_MEMORY_KB:-16000000}
status=0

# Stop on a missing tool or cell library
for tool in iverilog vvp verilator; do
  if ! command -v "$tool" >/dev/null; then
    echo "gls: FAILED, $tool not found"
    exit 1
  fi
done
if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "gls: FAILED, FLOW_HOME does not point at OpenROAD-flow-scripts"
  exit 1
fi
cells=("$FLOW_HOME"/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v)
if [ ! -f "${cells[0]}" ]; then
  echo "gls: FAILED, no ASAP7 cell models in $FLOW_HOME/platforms/asap7/verilog/stdcell"
  exit 1
fi

# Time a step and keep its peak memory. The memory cap keeps a netlist that is
# too large for the simulator from taking the memory of the whole machine.
timed() {
  local name=$1
  shift
  (
    ulimit -v "$memory_kb"
    /usr/bin/time -f "%e s, %M KB" -o "$out/$name.usage" timeout "$limit" "$@"
  )
}

for build in "${builds[@]}"; do
  out="$root/build/gls/$build"
  netlist="$work/results/asap7/qps_${build}/base/1_2_yosys.v"
  define=QPS_BUILD_STORAGE
  [ "$build" = accel ] && define=QPS_BUILD_ACCEL
  mkdir -p "$out"

  # Synthesize the build where make synth has not left a netlist
  if [ ! -f "$netlist" ]; then
    echo "gls: $build build, no netlist, synthesizing (log in $work/${build}_synth.log)"
    if ! timeout "$limit" make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
      QPS_BUILD="$build" WORK_HOME="$work" NUM_CORES="${NUM_CORES:-$jobs}" synth \
      >"$work/${build}_synth.log" 2>&1; then
      echo "gls: $build synthesis FAILED"
      tail -5 "$work/${build}_synth.log"
      status=1
      continue
    fi
  fi
  echo "gls: $build netlist $netlist, $(grep -c '_ASAP7_75t_R \|^ *fake' "$netlist") cell instances"

  # Reset from unknown state in Icarus
  echo "gls: $build build, reset check in Icarus"
  if ! timed reset_compile iverilog -g2012 -D"$define" -o "$out/reset.vvp" dv/gls/qps_gls_reset_tb.v \
    dv/gls/qps_gls_macros.v "$netlist" "${cells[@]}" >"$out/reset_compile.log" 2>&1; then
    echo "gls: $build reset check FAILED to compile (see $out/reset_compile.log)"
    grep -v 'sorry: ifnone' "$out/reset_compile.log" | tail -5
    status=1
  else
    echo "gls: compiled in $(cat "$out/reset_compile.usage")"
    timed reset_run vvp -n "$out/reset.vvp" >"$out/reset.log" 2>&1
    grep '^gls:' "$out/reset.log" | head -40
    echo "gls: ran in $(cat "$out/reset_run.usage")"
    if ! grep -q '^gls: PASSED' "$out/reset.log"; then
      echo "gls: $build reset check FAILED (see $out/reset.log)"
      status=1
    fi
  fi

  # Smoke test against the reference model in Verilator
  echo "gls: $build build, smoke test in Verilator"
  if ! MAKEFLAGS="-j$jobs" timed smoke_compile scripts/verilate.sh qps_tb_top "$out/tb" -D"$define" \
    -Wno-TIMESCALEMOD rtl/qps_pkg.sv dv/gls/qps_gls_macros.v "$netlist" "${cells[@]}" -f dv/tb/tb.f \
    >"$out/smoke_compile.log" 2>&1; then
    echo "gls: $build smoke test FAILED to build (see $out/smoke_compile.log)"
    grep -E '%Error|error:' "$out/smoke_compile.log" | head -5
    status=1
    continue
  fi
  echo "gls: built in $(cat "$out/smoke_compile.usage")"
  timed smoke_run "$out/tb/Vqps_tb_top" +test=smoke +seed=1 +verilator+seed+1 +verilator+rand+reset+2 \
    >"$out/smoke.log" 2>&1
  smoke_status=$?
  tail -3 "$out/smoke.log"
  echo "gls: ran in $(cat "$out/smoke_run.usage")"
  if [ "$smoke_status" != 0 ] || ! grep -qE ': [0-9]+ passed, 0 failed$' "$out/smoke.log"; then
    echo "gls: $build smoke test FAILED (see $out/smoke.log)"
    status=1
  fi
done

if [ "$status" = 0 ]; then
  echo "gls: PASSED (${builds[*]})"
else
  echo "gls: FAILED"
fi
exit "$status"
