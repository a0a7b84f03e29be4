#!/usr/bin/env bash
# Verilate and compile one testbench
set -euo pipefail
top=$1
dir=$2
shift 2

mkdir -p "$dir"

# Translate with the test flags, then compile under the caller's make job server
verilator --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style -O2 \
  --x-assign unique --x-initial unique -j 2 "$@" --top-module "$top" -Mdir "$dir"
make -C "$dir" -f "V$top.mk" "V$top" OPT_FAST="${OPT_FAST:--Os}"
