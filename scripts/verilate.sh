#!/usr/bin/env bash
# Verilate and compile one testbench
set -euo pipefail
top=$1
dir=$2
shift 2

mkdir -p "$dir"

# Translate with the test flags. Grouping is off so that every generated file is a compile of its
# own, because a group defeats the job server and makes one changed line miss the compiler cache
# for the whole group. Long functions are split because gcc at -Os needs minutes for one of 10,000
# lines and seconds for the same code in pieces.
verilator --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style -O2 \
  --x-assign unique --x-initial unique -j 2 --output-groups 0 --output-split-cfuncs 5000 "$@" \
  --top-module "$top" -Mdir "$dir"

# Compile fast-path files over the size limit without optimization, like the slow-path files. They
# hold the inlined test sequence of a unit testbench, which gcc needs many minutes to optimize.
limit_kb=${LARGE_CPP_KB:-4096}
{
  echo "OPT_FAST = ${OPT_FAST:--Os}"
  find "$dir" -maxdepth 1 -name "V${top}___024root__*.cpp" ! -name '*__Slow.cpp' -size +"${limit_kb}"k \
    -printf '%f\n' | sort | while read -r file; do
    object=${file%.cpp}.o
    echo "$object: private OPT_FAST = \$(OPT_SLOW)"
    echo "$object: private VK_PCH_I_FAST = \$(VK_PCH_I_SLOW)"
    echo "$object: \$(VK_PCH_H).slow.gch"
  done
} >"$dir/large_files.mk"
echo "verilate: $(grep -c private.OPT_FAST "$dir/large_files.mk" || true) files over ${limit_kb} KB compiled at OPT_SLOW"
make -C "$dir" -f "V$top.mk" -f large_files.mk "V$top"
