#!/usr/bin/env bash
# Formal proofs with SymbiYosys
set -uo pipefail
cd "$(dirname "$0")/.."
export TMPDIR=/tmp
out=build/formal
limit=${FORMAL_TIME_LIMIT:-120}
jobs=${FORMAL_JOBS:-2}

# Proofs: sby file, task, expected result, property filter
proofs=(
  "formal/order_queue.sby port_posted_request prove g_path\[0\]|g_answer\[0\]|g_stale\[0\]|fresh_matches"
  "formal/order_queue.sby port_posted_completion prove g_path\[0\]|g_answer\[0\]|g_stale\[0\]|fresh_matches"
  "formal/order_queue.sby generator_path prove g_path\[2\]|g_stale\[2\]|fresh_matches"
  "formal/order_queue.sby port_path_bmc 8 g_path\[0\]|g_answer\[0\]|g_stale\[0\]|fresh_matches"
  "formal/buffer_bank.sby rows8 prove u_props"
  "formal/ingress_credit.sby narrow_prove prove u_ingress_credit_props"
  "formal/egress_sched.sby upstream_bmc 8 u_props"
  "formal/egress_sched_rr.sby bound_prove prove u_rr_props|deficit_ceiling"
)

for tool in sby yosys yosys-abc yosys-smtbmc yices-smt2 bitwuzla python3; do
  command -v "$tool" >/dev/null || { echo "formal: $tool is missing"; exit 1; }
done
mkdir -p "$out"
rm -f "$out"/*.lines "$out"/*.rc

# Run one proof with a time limit
run_proof() {
  local file=$1 task=$2 out=build/formal
  local name
  name=$(basename "$file" .sby)_$task
  echo "formal: start $name"
  rm -rf "$out/$name"
  timeout "$limit" sby -f "$file" -d "$out/$name" "$task" >"$out/$name.log" 2>&1
  echo $? >"$out/$name.rc"
  echo "formal: end $name"
}
export -f run_proof
export limit
printf '%s\n' "${proofs[@]}" | awk '{print $1, $2}' | xargs -P "$jobs" -L 1 bash -c 'run_proof "$@"' _

# Report one line per property
failed=0
for proof in "${proofs[@]}"; do
  read -r file task expected filter <<<"$proof"
  name=$(basename "$file" .sby)_$task
  rc=$(cat "$out/$name.rc" 2>/dev/null || echo none)
  python3 - "$out/$name/status.sqlite" "$name" "$expected" "$filter" "$rc" <<'EOF' | tee "$out/$name.lines"
import os
import re
import sqlite3
import sys

database, name, expected, pattern, rc = sys.argv[1:6]
if not os.path.exists(database):
    print(f"{name}: FAILED, no status (exit {rc})")
    sys.exit(1)
rows = sqlite3.connect(database).execute(
    "select p.hdlname, s.status from task_property p "
    "left join task_property_status s on s.task_property = p.id where p.kind = 'ASSERT'")
# Keep the strongest status of each property: FAIL, then PASS, then anything else
rank = {'FAIL': 2, 'PASS': 1}
status = {}
for prop, state in rows:
    if prop not in status or rank.get(state, 0) > rank.get(status[prop], 0):
        status[prop] = state
selected = {p: s for p, s in status.items() if re.search(pattern, p)}
if not selected:
    print(f"{name}: FAILED, no property matches {pattern}")
    sys.exit(1)
bad = 0
for prop in sorted(selected):
    state = selected[prop]
    label = prop.split('.', 1)[-1].lstrip('\\')
    if state == 'PASS' and rc == '0':
        result = 'proved' if expected == 'prove' else f'bounded depth {expected}'
    elif state == 'FAIL':
        result = 'FAILED'
        bad += 1
    else:
        result = 'undecided' if rc != '124' else 'undecided (time limit)'
        bad += 1
    print(f"{name}: {label}: {result}")
sys.exit(1 if bad else 0)
EOF
  [ "${PIPESTATUS[0]}" -eq 0 ] || failed=1
done

proved=$(cat "$out"/*.lines 2>/dev/null | grep -c ': proved$' || true)
bounded=$(cat "$out"/*.lines 2>/dev/null | grep -c ': bounded depth' || true)
if [ "$failed" -ne 0 ]; then
  echo "formal: FAILED ($proved proved, $bounded bounded, the rest failed or undecided)"
  exit 1
fi
echo "formal: $proved properties proved, $bounded bounded as listed"
