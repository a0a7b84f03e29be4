#!/usr/bin/env bash
# Murphi model checks

set -euo pipefail

here="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
build="${MODEL_BUILD:-/tmp/model_build}"
limit="${MODEL_TIMEOUT:-300}"
threads="${MODEL_THREADS:-2}"

# check the tools
for tool in rumur cc timeout; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "model: FAIL: $tool not found (apt-get install rumur gcc coreutils)" >&2
    exit 1
  fi
done
mkdir -p "$build"

# qps_path holds stuck states on purpose (a partner that never returns NP
# credits), so its progress is checked by its liveness properties instead
declare -A deadlock=([qps_path]=off [qps_live]=stuttering)

failed=0
for model in qps_path qps_live; do
  echo "model: $model: generating checker"
  if ! rumur --threads "$threads" --deadlock-detection "${deadlock[$model]}" \
      --pack-state off --output "$build/$model.c" "$here/$model.m"; then
    echo "model: $model: FAIL (rumur)"
    failed=1
    continue
  fi

  echo "model: $model: compiling"
  if ! cc -std=c11 -O2 -mcx16 -o "$build/$model" "$build/$model.c" -lpthread; then
    echo "model: $model: FAIL (cc)"
    failed=1
    continue
  fi

  echo "model: $model: checking (limit ${limit} s)"
  start=$(date +%s)
  set +e
  timeout "$limit" "$build/$model" >"$build/$model.log" 2>&1
  status=$?
  set -e
  seconds=$(( $(date +%s) - start ))
  states=$(sed -n 's/^[[:space:]]*\([0-9]*\) states, .*/\1/p' "$build/$model.log" | tail -n 1)

  if [ "$status" -eq 124 ]; then
    echo "model: $model: FAIL (timeout after ${limit} s, log in $build/$model.log)"
    failed=1
  elif [ "$status" -ne 0 ] || ! grep -q "No error found" "$build/$model.log" \
      || [ -z "$states" ]; then
    grep -v "^[[:space:]]*\(thread\|[0-9]* further liveness\)" "$build/$model.log" | tail -n 40 || true
    echo "model: $model: FAIL (status $status, log in $build/$model.log)"
    failed=1
  else
    echo "model: $model: PASS, $states states in ${seconds} s"
  fi
done

if [ "$failed" -ne 0 ]; then
  echo "model: FAIL"
  exit 1
fi
echo "model: PASS"
