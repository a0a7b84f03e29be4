#!/usr/bin/env bash
# Build and run every unit and top-level test
set -uo pipefail
cd "$(dirname "$0")/.."
jobs=${JOBS:-$(nproc)}
vflags=(--binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -O2 --x-assign unique --x-initial unique -j 2)
logs=build/logs
mkdir -p "$logs" build/unit
rm -f "$logs"/*.rc

# Build one testbench: name, top module, object folder, then Verilator arguments
build_one() {
  local name=$1 top=$2 dir=$3
  shift 3
  echo "build: $name"
  verilator "${vflags[@]}" "$@" --top-module "$top" -Mdir "$dir" >"$logs/build_$name.log" 2>&1
  echo $? >"$logs/build_$name.rc"
}

# Build every testbench in parallel
for dir in dv/unit/*/; do
  unit=$(basename "$dir")
  [ -f "$dir/files.f" ] || continue
  build_one "unit_$unit" "qps_tb_$unit" "build/unit/$unit" -f "$dir/files.f" &
done
for build in storage accel; do
  build_one "tb_$build" qps_tb_top "build/tb_$build" -D"QPS_BUILD_${build^^}" \
    -f "rtl/qps_${build}.f" -f dv/tb/tb.f &
done
wait

# List every run: name, executable, arguments
runs=()
for dir in dv/unit/*/; do
  unit=$(basename "$dir")
  [ -f "$dir/files.f" ] || continue
  for seed in 1 2; do
    runs+=("unit_${unit}_$seed build/unit/$unit/Vqps_tb_$unit +seed=$seed +verilator+seed+$seed")
  done
done
while read -r test_build test seeds; do
  for build in storage accel; do
    [ "$test_build" = "$build" ] || [ "$test_build" = "both" ] || continue
    for seed in $seeds; do
      runs+=("${build}_${test}_$seed build/tb_$build/Vqps_tb_top +test=$test +seed=$seed +verilator+seed+$seed")
    done
  done
done < <(grep -v '^#' dv/tests.txt | awk 'NF')

# Enumerate each build with the cocotbext-pcie root complex, beside the other runs
for build in storage accel; do
  (
    echo "run: cocotb_$build"
    timeout 2400 python3 dv/cocotb/run_enumerate.py "$build" >"$logs/cocotb_$build.log" 2>&1
    echo $? >"$logs/cocotb_$build.rc"
  ) &
done

# Run them in parallel, each with a time limit
run_one() {
  local name=$1 binary=$2
  shift 2
  if [ ! -x "$binary" ]; then
    echo "no executable" >"build/logs/$name.log"
    echo 127 >"build/logs/$name.rc"
    return
  fi
  echo "run: $name"
  timeout 900 "$binary" "$@" +verilator+rand+reset+2 >"build/logs/$name.log" 2>&1
  echo $? >"build/logs/$name.rc"
}
export -f run_one
printf '%s\n' "${runs[@]}" | xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _
wait


# Known failing tests stay in the suite and are reported, but do not fail the run
mapfile -t known_list < <(grep -v '^#' dv/known_failing.txt 2>/dev/null | awk 'NF {print $1}')
is_known() {
  local item
  for item in "${known_list[@]}"; do [ "$item" = "$1" ] && return 0; done
  return 1
}

passed=0
failed=0
known=0
for rc_file in "$logs"/*.rc; do
  name=$(basename "$rc_file" .rc)
  log="$logs/$name.log"
  rc=$(cat "$rc_file")
  if [[ "$name" == build_* ]]; then
    if [ "$rc" -ne 0 ]; then
      failed=$((failed + 1))
      echo "FAIL $name (log: $log)"
      tail -5 "$log"
    fi
    continue
  fi
  grep -hE '^MEASURED' "$log" | sed "s/^/$name: /"
  if [ "$rc" -eq 0 ] && grep -qE ': [0-9]+ passed, 0 failed$' "$log"; then
    passed=$((passed + 1))
    echo "PASS $name"
  elif is_known "$name"; then
    known=$((known + 1))
    echo "KNOWN-FAIL $name (listed in dv/known_failing.txt)"
  else
    failed=$((failed + 1))
    echo "FAIL $name (log: $log)"
    tail -5 "$log"
  fi
done

echo "known failing: $known"
echo "tests: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
