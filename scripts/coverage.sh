#!/usr/bin/env bash
# Line, branch and cover-point coverage of the top-level tests
set -uo pipefail
cd "$(dirname "$0")/.."
export TMPDIR=/tmp
export OBJCACHE=${OBJCACHE:-ccache}
command -v ccache >/dev/null || unset OBJCACHE
jobs=${JOBS:-$(nproc)}
build_jobs=${BUILD_JOBS:-2}
out=build/coverage
threshold=90

# COVERAGE_DAT names a folder that already holds one coverage file per run, such as the one
# make test writes. Without it the script builds and runs everything itself.
dat=${COVERAGE_DAT:-}
own_runs=1
[ -n "$dat" ] && own_runs=0
[ -n "$dat" ] || dat=$out/dat

for tool in verilator verilator_coverage python3; do
  command -v "$tool" >/dev/null || { echo "coverage: $tool is missing"; exit 1; }
done
mkdir -p "$out/logs" "$dat"

# List the runs of the test list
runs=()
while read -r test_build test seeds; do
  for build in storage accel; do
    [ "$test_build" = "$build" ] || [ "$test_build" = "both" ] || continue
    for seed in $seeds; do
      runs+=("${build}_${test}_$seed $build $test $seed")
    done
  done
done < <(grep -v '^#' dv/tests.txt | awk 'NF')
[ "${#runs[@]}" -gt 0 ] || { echo "coverage: FAILED no runs in dv/tests.txt"; exit 1; }

if [ "$own_runs" -eq 1 ]; then
  rm -f "$dat"/*.dat "$out"/logs/*

  # Build both tops with coverage, one after the other, with the split output of the test builds.
  # Their own main writes the coverage file of a run that fails a check, where Verilator's main
  # aborts.
  for build in storage accel; do
    echo "coverage: build $build"
    MAKEFLAGS=-j$build_jobs VERILATE_MAIN=scripts/coverage_main.cpp scripts/verilate.sh qps_tb_top \
      "$out/tb_$build" --coverage-line --coverage-user -D"QPS_BUILD_${build^^}" \
      -f "rtl/qps_${build}.f" -f dv/tb/tb.f >"$out/logs/build_$build.log" 2>&1
    rc=$?
    if [ "$rc" -ne 0 ]; then
      echo "coverage: FAILED build of $build (log: $out/logs/build_$build.log)"
      tail -5 "$out/logs/build_$build.log"
      exit 1
    fi
  done

  # Start the long runs first, as make test does
  slow_runs=" storage_random_events_3 storage_intx_aggregate_1 accel_intx_aggregate_1 storage_intx_behind_credits_1 
    accel_intx_behind_credits_1 storage_credit_wrap_1 accel_credit_wrap_1 storage_config_regs_1 
    storage_regs_byte_enables_1 accel_regs_byte_enables_1 "
  first=()
  rest=()
  for run in "${runs[@]}"; do
    if [[ "$slow_runs" == *" ${run%% *} "* ]]; then first+=("$run"); else rest+=("$run"); fi
  done

  # Run each test into its own coverage file
  run_one() {
    local name=$1 build=$2 test=$3 seed=$4 out=build/coverage
    echo "coverage: run $name"
    timeout 900 "$out/tb_$build/Vqps_tb_top" +test="$test" +seed="$seed" +verilator+seed+"$seed" \
      +verilator+rand+reset+2 +verilator+coverage+file+"$out/dat/$name.dat" >"$out/logs/$name.log" 2>&1
    echo $? >"$out/logs/$name.rc"
  }
  export -f run_one
  printf '%s\n' "${first[@]}" "${rest[@]}" | xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _
else
  echo "coverage: reporting from the coverage files in $dat"
fi

# A run without a coverage file leaves the figures incomplete
missing=0
files=()
for run in "${runs[@]}"; do
  name=${run%% *}
  if [ ! -s "$dat/$name.dat" ]; then
    rc=unknown
    [ "$own_runs" -eq 0 ] || rc=$(cat "$out/logs/$name.rc" 2>/dev/null || echo none)
    echo "coverage: FAILED $name wrote no coverage file (exit $rc)"
    missing=$((missing + 1))
    continue
  fi
  files+=("$dat/$name.dat")
  [ "$own_runs" -eq 1 ] || continue
  rc=$(cat "$out/logs/$name.rc" 2>/dev/null || echo none)
  [ "$rc" = 0 ] || echo "coverage: $name exited with $rc, its coverage is counted"
done
[ "$missing" -eq 0 ] || exit 1
echo "coverage: merging ${#files[@]} coverage files"

# Merge and report
verilator_coverage --write "$out/merged.dat" "${files[@]}" >"$out/logs/merge.log" 2>&1 || {
  echo "coverage: FAILED merge (log: $out/logs/merge.log)"
  exit 1
}
python3 - "$out" dv/coverage_exclusions.txt "$threshold" doc/verification.rst "${files[@]}" <<'EOF'
import os
import re
import sys
from collections import defaultdict

out, exclusions_file, threshold = sys.argv[1], sys.argv[2], float(sys.argv[3])
plan_file = sys.argv[4]
run_files = sys.argv[5:]

# Read the cover points of the test plan: the first column of the table under "Cover points"
planned = []
section = None
in_point = False
for text in open(plan_file):
    heading = text.rstrip()
    if heading in ('Cover points', 'Results'):
        section = heading
        continue
    if section != 'Cover points':
        continue
    if text.startswith('   * - '):
        in_point = True
    elif text.startswith('     - '):
        in_point = False
    if in_point:
        for name in re.findall(r'``([a-z0-9_<>]+)``', text):
            if '<class>' in name:
                planned += [name.replace('<class>', cls) for cls in ('posted', 'np', 'cpl')]
            else:
                planned.append(name)
if not planned:
    sys.exit(f'coverage: FAILED no cover points found under "Cover points" in {plan_file}')

# Read the exclusions: file, first line, last line, optional qualifiers, then the reason. An arm
# (if, else, elsif, case, block, cond_then, cond_else) limits the range to the points of that kind,
# and an instance pattern to the points whose hierarchy matches it.
exclusions = []
for number, text in enumerate(open(exclusions_file), 1):
    text = text.strip()
    if not text or text.startswith('#'):
        continue
    match = re.match(r'(\S+):(\d+)-(\d+)((?:\s+(?:arm|instance)=\S+)*)\s+(\S.*)$', text)
    if not match:
        sys.exit(f'coverage: FAILED unparsed exclusion line {number}: {text}')
    qualifiers = dict(item.split('=', 1) for item in match.group(4).split())
    if len(match.group(5).split()) < 3:
        sys.exit(f'coverage: FAILED exclusion line {number} gives no reason: {text}')
    if not os.path.isfile(match.group(1)):
        sys.exit(f'coverage: FAILED exclusion line {number} names a missing file: {text}')
    exclusions.append((match.group(1), int(match.group(2)), int(match.group(3)),
                       qualifiers.get('arm'), qualifiers.get('instance'), number))
used = set()

def excluded(path, line, arm=None, instance=''):
    for f, first, last, only_arm, only_instance, number in exclusions:
        if path != f or not first <= line <= last:
            continue
        if only_arm is not None and arm != only_arm:
            continue
        if only_instance is not None and not re.search(only_instance, instance):
            continue
        used.add(number)
        return True
    return False

def read_points(path, user_only=False):
    points = []
    for text in open(path, encoding='latin-1'):
        if not text.startswith('C '):
            continue
        if user_only and 'v_user' not in text:
            continue
        match = re.match(r"C '(.*)' (\d+)\s*$", text)
        if not match:
            sys.exit(f'coverage: FAILED unparsed coverage line in {path}: {text[:80]}')
        fields = dict(item.split('\x02', 1) for item in match.group(1).split('\x01') if '\x02' in item)
        points.append((fields, int(match.group(2))))
    return points

# Read the merged coverage points
points = read_points(os.path.join(out, 'merged.dat'))
if not points:
    sys.exit('coverage: FAILED no coverage points in the merged file')

# Sort RTL points into lines and branches, and collect cover points
lines = defaultdict(dict)
branches = defaultdict(lambda: [0, 0])
covers = {}
skipped = 0
reached = []
for fields, count in points:
    path = fields.get('f', '')
    page = fields.get('page', '')
    if page.startswith('v_user'):
        key = (fields.get('o', ''), path, fields.get('l', ''))
        covers[key] = covers.get(key, 0) + count
        continue
    if not path.startswith('rtl/') or not page.startswith(('v_line', 'v_branch')):
        continue
    first = int(fields.get('l', '0'))
    span = fields.get('S', str(first))
    linenos = set()
    for part in span.split(','):
        low, _, high = part.partition('-')
        linenos.update(range(int(low), int(high or low) + 1))
    instance = fields.get('h', '')
    if excluded(path, first, fields.get('o', ''), instance):
        skipped += 1
        if count > 0:
            reached.append(f"{path}:{first} {fields.get('o', '')} {instance}")
        continue
    if page.startswith('v_branch'):
        branches[path][1] += 1
        branches[path][0] += count > 0
    for line in linenos:
        if not excluded(path, line, None, instance):
            lines[path][line] = lines[path].get(line, 0) + count
        elif count > 0:
            reached.append(f"{path}:{line} (line of the point at {first}) {instance}")

def unit_of(path):
    name = path.split('/')[-1][:-3]
    for unit in ('ingress', 'route', 'buffer', 'order_queue', 'egress', 'tlp_gen', 'config',
                 'contain', 'switch'):
        if name.startswith('qps_' + unit):
            return unit
    return 'common'

per_unit = defaultdict(lambda: [0, 0, 0, 0])
for path in sorted(set(lines) | set(branches)):
    unit = per_unit[unit_of(path)]
    unit[0] += sum(1 for count in lines[path].values() if count > 0)
    unit[1] += len(lines[path])
    unit[2] += branches[path][0]
    unit[3] += branches[path][1]

def percent(hit, total):
    return 100.0 * hit / total if total else 100.0

print(f"coverage: {len(exclusions)} exclusion ranges, {skipped} points excluded")
print(f"{'unit':<12} {'lines':>15} {'line %':>7} {'branches':>13} {'branch %':>8}")
total = [0, 0, 0, 0]
for name in sorted(per_unit):
    unit = per_unit[name]
    total = [a + b for a, b in zip(total, unit)]
    print(f"{name:<12} {unit[0]:>7}/{unit[1]:<7} {percent(unit[0], unit[1]):>6.1f}% "
          f"{unit[2]:>6}/{unit[3]:<6} {percent(unit[2], unit[3]):>7.1f}%")
line_pct = percent(total[0], total[1])
branch_pct = percent(total[2], total[3])
print(f"{'total':<12} {total[0]:>7}/{total[1]:<7} {line_pct:>6.1f}% "
      f"{total[2]:>6}/{total[3]:<6} {branch_pct:>7.1f}%")

# List unhit line ranges per file
with open(os.path.join(out, 'uncovered.txt'), 'w') as report:
    for path in sorted(lines):
        missed = sorted(line for line, count in lines[path].items() if count == 0)
        ranges = []
        for line in missed:
            if ranges and line <= ranges[-1][1] + 1:
                ranges[-1][1] = line
            else:
                ranges.append([line, line])
        for low, high in ranges:
            report.write(f"{path}:{low}-{high}\n")
print(f"coverage: unhit line ranges in {out}/uncovered.txt")

# Count the cover points per build and name the runs that hit each one
per_build = defaultdict(lambda: defaultdict(int))
hit_by = defaultdict(list)
for run_file in run_files:
    run = os.path.basename(run_file)[:-4]
    build = run.split('_', 1)[0]
    for fields, count in read_points(run_file, user_only=True):
        if not fields.get('page', '').startswith('v_user'):
            continue
        key = (fields.get('o', ''), fields.get('f', ''), fields.get('l', ''))
        per_build[key][build] += count
        if count > 0:
            hit_by[key].append(run)
with open(os.path.join(out, 'cover_points.txt'), 'w') as report:
    for key in sorted(covers, key=lambda k: (k[1], int(k[2] or 0))):
        report.write(f"{key[0]}: {' '.join(hit_by[key]) or 'never hit'}\n")

print(f"coverage: {len(covers)} cover points (total, storage, accel)")
for key in sorted(covers, key=lambda k: (k[1], int(k[2] or 0))):
    name, path, line = key
    print(f"cover {covers[key]:>9} {per_build[key]['storage']:>9} {per_build[key]['accel']:>9}  "
          f"{name}  ({path}:{line}){'' if covers[key] else '  NEVER HIT'}")
print(f"coverage: runs that hit each cover point in {out}/cover_points.txt")
unhit = sum(1 for count in covers.values() if count == 0)

failed = False
if line_pct < threshold or branch_pct < threshold:
    print(f"coverage: target missed, lines {line_pct:.1f}% and branches {branch_pct:.1f}% "
          f"against {threshold:.0f}%")
    failed = True
for name in sorted(per_unit):
    unit = per_unit[name]
    if percent(unit[0], unit[1]) < threshold or percent(unit[2], unit[3]) < threshold:
        print(f"coverage: target missed, unit {name} has lines {percent(unit[0], unit[1]):.1f}% "
              f"and branches {percent(unit[2], unit[3]):.1f}% against {threshold:.0f}%")
        failed = True
for point in reached:
    print(f"coverage: FAILED excluded point {point} was hit")
    failed = True
stale = [number for *_, number in exclusions if number not in used]
for number in stale:
    print(f"coverage: FAILED exclusion line {number} matches no coverage point")
    failed = True
names = defaultdict(int)
for (name, _, _), count in covers.items():
    names[name] += count
for name in planned:
    if name not in names:
        print(f"coverage: target missed, cover point {name} of the test plan is missing")
        failed = True
    elif names[name] == 0:
        print(f"coverage: target missed, cover point {name} of the test plan was never hit")
        failed = True
for name in sorted(set(names) - set(planned)):
    print(f"coverage: cover point {name} is not in the test plan")
print(f"coverage: {len(planned)} cover points in the test plan")
if not covers:
    print("coverage: target missed, no cover points were found")
    failed = True
if unhit:
    print(f"coverage: target missed, {unhit} cover points never hit")
    failed = True
print(f"coverage: lines {line_pct:.1f}%, branches {branch_pct:.1f}%, "
      f"cover points {len(covers) - unhit} of {len(covers)} hit")
sys.exit(1 if failed else 0)
EOF
