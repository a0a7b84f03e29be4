#!/usr/bin/env bash
# Build and run every unit and top-level test
set -uo pipefail
cd "$(dirname "$0")/.."
export TMPDIR=/tmp
jobs=${JOBS:-$(nproc)}
logs=build/logs
pool=build/tests.mk
coverage=build/coverage
mkdir -p "$logs" build/unit "$coverage/dat"
rm -f "$logs"/*.rc "$logs"/*.log "$logs"/*.time "$coverage"/dat/*.dat

# Builds, longest first: name, top module, object folder, Verilator arguments. The top-level
# testbenches carry line and cover-point coverage, and their own main writes the coverage file
# of a run that fails a check.
top_flags="--coverage-line --coverage-user"
builds=()
for unit in egress ingress; do
  [ -f "dv/unit/$unit/files.f" ] && builds+=("unit_$unit qps_tb_$unit build/unit/$unit -f dv/unit/$unit/files.f")
done
builds+=("tb_storage qps_tb_top build/tb_storage $top_flags -DQPS_BUILD_STORAGE -f rtl/qps_storage.f -f dv/tb/tb.f"
         "tb_accel qps_tb_top build/tb_accel $top_flags -DQPS_BUILD_ACCEL -f rtl/qps_accel.f -f dv/tb/tb.f")
for unit in tlp_gen contain config buffer route order_queue; do
  [ -f "dv/unit/$unit/files.f" ] && builds+=("unit_$unit qps_tb_$unit build/unit/$unit -f dv/unit/$unit/files.f")
done
for dir in dv/unit/*/; do
  unit=$(basename "$dir")
  [ -f "$dir/files.f" ] || continue
  printf '%s\n' "${builds[@]}" | grep -q "^unit_$unit " || builds+=("unit_$unit qps_tb_$unit build/unit/$unit -f $dir/files.f")
done

# Runs, top level first: name, executable, arguments
runs=()
while read -r test_build test seeds; do
  for build in storage accel; do
    [ "$test_build" = "$build" ] || [ "$test_build" = "both" ] || continue
    for seed in $seeds; do
      name=${build}_${test}_$seed
      arguments="+test=$test +seed=$seed +verilator+seed+$seed +verilator+coverage+file+$coverage/dat/$name.dat"
      runs+=("$name build/tb_$build/Vqps_tb_top $arguments")
    done
  done
done < <(grep -v '^#' dv/tests.txt | awk 'NF')
for build in "${builds[@]}"; do
  read -r name top dir _ <<<"$build"
  [[ "$name" == unit_* ]] || continue
  for seed in 1 2 3; do
    runs+=("${name}_$seed $dir/V$top +seed=$seed +verilator+seed+$seed")
  done
done

# Start the long runs first, so that none of them starts last
slow_runs=" storage_random_events_3 storage_intx_aggregate_1 accel_intx_aggregate_1 storage_intx_behind_credits_1 
  accel_intx_behind_credits_1 storage_credit_wrap_1 accel_credit_wrap_1 storage_config_regs_1 "
first=()
rest=()
for run in "${runs[@]}"; do
  read -r name _ <<<"$run"
  if [[ "$slow_runs" == *" $name "* ]]; then first+=("$run"); else rest+=("$run"); fi
done
runs=("${first[@]}" "${rest[@]}")

# Write the job pool as a makefile so that every C++ compile shares one job server. Each job
# writes its wall, user and system seconds to a .time file for the summary at the end.
{
  echo "SHELL := /bin/bash"
  echo "all:"
  for build in "${builds[@]}"; do
    read -r name top dir arguments <<<"$build"
    main=
    [[ "$name" == tb_* ]] && main="VERILATE_MAIN=scripts/coverage_main.cpp "
    echo "all: $dir/V$top"
    echo ".PHONY: $dir/V$top"
    echo "$dir/V$top:"
    echo "	+@echo 'build: $name'; TIMEFORMAT='%R %U %S'; { time ${main}scripts/verilate.sh $top $dir $arguments" \
         ">$logs/build_$name.log 2>&1; echo \$\$? >$logs/build_$name.rc; } 2>$logs/build_$name.time"

    # Start the cocotb builds after the top-level testbenches, ahead of the short unit builds
    [ "$name" = tb_accel ] || continue
    for cocotb in cocotb_storage cocotb_accel; do
      echo "all: $logs/$cocotb.rc"
      echo "$logs/$cocotb.rc:"
      echo "	+@echo 'run: $cocotb'; TIMEFORMAT='%R %U %S'; { time timeout 2400 python3 dv/cocotb/run_enumerate.py" \
           "${cocotb#cocotb_} >$logs/$cocotb.log 2>&1; echo \$\$? >\$@; } 2>$logs/$cocotb.time"
    done
  done
  for run in "${runs[@]}"; do
    read -r name binary arguments <<<"$run"
    echo "all: $logs/$name.rc"
    echo "$logs/$name.rc: | $binary"
    echo "	@echo 'run: $name'; TIMEFORMAT='%R %U %S'; { time timeout 900 $binary $arguments" \
         "+verilator+rand+reset+2 >$logs/$name.log 2>&1; echo \$\$? >\$@; } 2>$logs/$name.time"
  done
} >"$pool"

# Run the pool, going on past failures
echo "tests: ${#builds[@]} builds and $((${#runs[@]} + 2)) runs on $jobs jobs"
make -k -j "$jobs" -f "$pool" all
echo "tests: pool finished"

# Known failing tests stay in the suite and are reported, but do not fail the run. Each line gives
# the run, the text of its listed failure in double quotes, and the cause.
declare -A known_failure
while read -r item rest; do
  known_failure[$item]=$(sed -nE 's/^"([^"]+)".*/\1/p' <<<"$rest")
  [ -n "${known_failure[$item]}" ] || echo "tests: dv/known_failing.txt gives no quoted failure for $item"
done < <(grep -v '^#' dv/known_failing.txt 2>/dev/null | awk 'NF')
is_known() {
  [[ -v known_failure["$1"] ]]
}

# Accept a listed run only when it failed its checks and every failure it printed is the listed one:
# exit status 1, a summary line with failures, every ERROR line carrying the listed text, and no
# simulator error, assertion, watchdog or further fatal message beside the test's own $fatal and the
# $stop that follows it. A time-out or crash is never listed.
listed_failure_only() {
  local name=$1 log=$2 rc=$3 text=${known_failure[$1]}
  [ -n "$text" ] && [ "$rc" = 1 ] || return 1
  grep -qE ': [0-9]+ passed, [1-9][0-9]* failed$' "$log" || return 1
  grep -q 'ERROR: ' "$log" || return 1
  grep 'ERROR: ' "$log" | grep -vqF -- "$text" && return 1
  grep '%Error' "$log" | grep -vqE ': Verilog \$stop$' && return 1
  grep '%Fatal' "$log" | grep -vqE ' failed$' && return 1
  return 0
}

# Judge every expected build and run, so that a missing log or status is a failure
passed=0
failed=0
known=0
listed_passing=0
ran=()
disk_full=()
for build in "${builds[@]}"; do
  read -r name _ <<<"$build"
  rc=$(cat "$logs/build_$name.rc" 2>/dev/null || echo missing)
  if [ "$rc" != 0 ]; then
    failed=$((failed + 1))
    if grep -qs "No space left on device" "$logs/build_$name.log"; then
      echo "FAIL build_$name (the disk is full, log: $logs/build_$name.log)"
      disk_full+=("build_$name")
    else
      echo "FAIL build_$name (status $rc, log: $logs/build_$name.log)"
    fi
    tail -5 "$logs/build_$name.log" 2>/dev/null
  fi
done
for run in "${runs[@]}" "cocotb_storage" "cocotb_accel"; do
  read -r name _ <<<"$run"
  ran+=("$name")
  log="$logs/$name.log"
  rc=$(cat "$logs/$name.rc" 2>/dev/null || echo missing)
  grep -hE '^MEASURED' "$log" 2>/dev/null | sed "s/^/$name: /"
  if [ "$rc" = 0 ] && grep -qE ': [0-9]+ passed, 0 failed$' "$log"; then
    if is_known "$name"; then
      listed_passing=$((listed_passing + 1))
      failed=$((failed + 1))
      echo "LISTED-BUT-PASSES $name (remove it from dv/known_failing.txt and the README)"
    else
      passed=$((passed + 1))
      echo "PASS $name"
    fi
  elif is_known "$name" && listed_failure_only "$name" "$log" "$rc"; then
    known=$((known + 1))
    echo "KNOWN-FAIL $name (listed in dv/known_failing.txt)"
  else
    is_known "$name" && echo "NOT-THE-LISTED-FAILURE $name (it failed otherwise than dv/known_failing.txt lists)"
    failed=$((failed + 1))
    if grep -qs "No space left on device" "$log"; then
      disk_full+=("$name")
    fi
    case $rc in
      missing) reason="no exit status" ;;
      124) reason="wall-clock time-out" ;;
      0) reason="no passing summary line" ;;
      *) reason="exit status $rc" ;;
    esac
    echo "FAIL $name ($reason, log: $log)"
    tail -5 "$log" 2>/dev/null
  fi
done

# Report listed names that no run has
for item in "${!known_failure[@]}"; do
  if ! printf '%s\n' "${ran[@]}" | grep -qx "$item"; then
    failed=$((failed + 1))
    echo "LISTED-BUT-NOT-RUN $item"
  fi
done

# List the slowest builds by CPU time and the slowest runs by wall time
echo "tests: slowest builds (wall, user and system seconds)"
for build in "${builds[@]}"; do
  read -r name _ <<<"$build"
  read -r wall user system 2>/dev/null <"$logs/build_$name.time" || continue
  echo "$wall $user $system build_$name"
done | sort -k2,2 -g -r | head -5 | awk '{printf "  %-28s %8.0f s CPU %6.0f s wall\n", $4, $2 + $3, $1}'
echo "tests: slowest runs"
for run in "${runs[@]}" "cocotb_storage" "cocotb_accel"; do
  read -r name _ <<<"$run"
  read -r wall user system 2>/dev/null <"$logs/$name.time" || continue
  echo "$wall $user $system $name"
done | sort -k1,1 -g -r | head -10 | awk '{printf "  %-40s %6.0f s wall %6.0f s CPU\n", $4, $1, $2 + $3}'

[ "${#disk_full[@]}" -eq 0 ] || echo "tests: FAILED, the disk filled up in ${disk_full[*]}"
echo "known failing: $known"
echo "tests: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
