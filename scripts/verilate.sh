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
main=(--main)
[ -n "${VERILATE_MAIN:-}" ] && main=("$VERILATE_MAIN")
verilator --cc --exe "${main[@]}" --timing --assert -Wno-fatal -Wno-lint -Wno-style -O2 \
  --x-assign unique --x-initial unique -j 2 --output-groups 0 --output-split-cfuncs 5000 "$@" \
  --top-module "$top" -Mdir "$dir"

# Compile the fast path at -O1. On the model files of the storage testbench gcc spent 512 CPU
# seconds at -Os and 262 at -O1, seven top-level tests took 90 CPU seconds against 93, and the
# egress unit testbench ran faster. Fast-path files over the size limit are compiled without
# optimization, like the slow-path files. They hold the inlined test sequence of a unit
# testbench, which gcc needs many minutes to optimize.
limit_kb=${LARGE_CPP_KB:-4096}
{
  echo "OPT_FAST = ${OPT_FAST:--O1}"
  find "$dir" -maxdepth 1 -name "V${top}___024root__*.cpp" ! -name '*__Slow.cpp' -size +"${limit_kb}"k \
    -printf '%f\n' | sort | while read -r file; do
    object=${file%.cpp}.o
    echo "$object: private OPT_FAST = \$(OPT_SLOW)"
    echo "$object: private VK_PCH_I_FAST = \$(VK_PCH_I_SLOW)"
    echo "$object: \$(VK_PCH_H).slow.gch"
  done
} >"$dir/large_files.mk"
echo "verilate: $(grep -c private.OPT_FAST "$dir/large_files.mk" || true) files over ${limit_kb} KB compiled at OPT_SLOW"

# Compile the testbench class files in groups. Each file is small, and its compile spent most of
# its time loading the precompiled header of the whole model (76 CPU seconds for 30 files, 20 for
# the same files as one group). A group is rewritten only when its list changes, so that it stays
# in the compiler cache.
group_size=${CLASS_GROUP_SIZE:-20}
overrides=()
grouped=0
for speed in FAST SLOW; do
  kept=()
  classes=()
  while read -r name; do
    if [[ "$name" == *__Vclpkg* ]]; then classes+=("$name"); else kept+=("$name"); fi
  done < <(awk -v list="VM_CLASSES_$speed" '$1 == list {listed = 1; next}
    listed && NF == 0 {listed = 0} listed {print $1}' "$dir/V${top}_classes.mk")
  for ((start = 0; start < ${#classes[@]}; start += group_size)); do
    group="V${top}__class_group_${speed,,}_$((start / group_size))"
    printf '#include "%s.cpp"\n' "${classes[@]:start:group_size}" >"$dir/$group.cpp.new"
    if cmp -s "$dir/$group.cpp.new" "$dir/$group.cpp"; then
      rm "$dir/$group.cpp.new"
    else
      mv "$dir/$group.cpp.new" "$dir/$group.cpp"
    fi
    kept+=("$group")
    grouped=$((grouped + 1))
  done
  overrides+=("VM_CLASSES_$speed=${kept[*]}")
done
echo "verilate: class files compiled in $grouped groups"
make -C "$dir" -f "V$top.mk" -f large_files.mk "${overrides[@]}" "V$top"
