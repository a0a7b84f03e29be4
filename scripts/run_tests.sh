#!/usr/bin/env bash
# Build and run every unit and top-level test
set -uo pipefail
cd "$(dirname "$0")/.."
jobs=${JOBS:-$(nproc)}
vflags=(--binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -O2 --x-assign unique --x-initial unique)
mkdir -p build/logs
passed=0
failed=0
known=0
failures=()

# Known failing tests stay in the suite and are reported, but do not fail the run
mapfile -t known_list < <(grep -v '^#' dv/known_failing.txt 2>/dev/null | awk 'NF {print $1}')

is_known() {
  local name=$1 item
  for item in "${known_list[@]}"; do [ "$item" = "$name" ] && return 0; done
  return 1
}

record() {
  local name=$1 rc=$2 log=$3
  if [ "$rc" -eq 0 ] && grep -qE ': [0-9]+ passed, 0 failed$' "$log"; then
    passed=$((passed + 1))
    echo "PASS $name"
  elif is_known "$name"; then
    known=$((known + 1))
    echo "KNOWN-FAIL $name (listed in dv/known_failing.txt)"
  else
    failed=$((failed + 1))
    failures+=("$name")
    echo "FAIL $name (log: $log)"
    tail -5 "$log"
  fi
}

# Build the unit testbenches
for dir in dv/unit/*/; do
  unit=$(basename "$dir")
  [ -f "$dir/files.f" ] || continue
  echo "build: unit $unit"
  if ! verilator "${vflags[@]}" -j "$jobs" -f "$dir/files.f" --top-module "qps_tb_$unit" \
      -Mdir "build/unit/$unit" >"build/logs/build_unit_$unit.log" 2>&1; then
    record "unit_$unit" 1 "build/logs/build_unit_$unit.log"
    continue
  fi
  for seed in 1 2 3; do
    log="build/logs/unit_${unit}_$seed.log"
    echo "run: unit $unit seed $seed"
    timeout 600 "build/unit/$unit/Vqps_tb_$unit" +seed=$seed +verilator+seed+$seed \
      +verilator+rand+reset+2 >"$log" 2>&1
    record "unit_${unit}_$seed" $? "$log"
  done
done

# Build the top-level testbench for each build and run its tests
for build in storage accel; do
  define=QPS_BUILD_${build^^}
  echo "build: top-level testbench, $build build"
  if ! verilator "${vflags[@]}" -j "$jobs" -D"$define" -f "rtl/qps_${build}.f" -f dv/tb/tb.f \
      --top-module qps_tb_top -Mdir "build/tb_$build" >"build/logs/build_tb_$build.log" 2>&1; then
    record "tb_$build" 1 "build/logs/build_tb_$build.log"
    continue
  fi
  while read -r test_build test seeds; do
    [ "$test_build" = "$build" ] || [ "$test_build" = "both" ] || continue
    for seed in $seeds; do
      log="build/logs/${build}_${test}_$seed.log"
      echo "run: $build $test seed $seed"
      timeout 900 "build/tb_$build/Vqps_tb_top" +test=$test +seed=$seed +verilator+seed+$seed \
        +verilator+rand+reset+2 >"$log" 2>&1
      record "${build}_${test}_$seed" $? "$log"
      grep -E '^(TARGET|MEASURED)' "$log" || true
    done
  done < <(grep -v '^#' dv/tests.txt | awk 'NF')
done

# Enumerate each build with the cocotbext-pcie root complex
for build in storage accel; do
  log="build/logs/cocotb_$build.log"
  echo "run: cocotb enumeration, $build build"
  timeout 2400 python3 dv/cocotb/run_enumerate.py "$build" >"$log" 2>&1
  record "cocotb_$build" $? "$log"
done

echo "known failing: $known"
for name in "${failures[@]}"; do echo "failed: $name"; done
echo "tests: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
