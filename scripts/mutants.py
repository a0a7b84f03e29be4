#!/usr/bin/env python3
"""Planted-fault (mutant) table: draw lines once, then run each mutant on a copy."""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants.tsv")
ENABLED = os.path.join(ROOT, "dv", "mutants_enabled.txt")
COLUMNS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "waiver"]

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (" + 1", " - 1"),
    (" - 1", " + 1"),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" >= ", " > "),
    (" > ", " >= "),
    (" & ", " | "),
    (" | ", " & "),
    ("'1", "'0"),
    ("~", ""),
    ("!", ""),
]

CONTROL_WORDS = re.compile(r"\b(if|case|state|valid|ready|grant|gnt|open|full|empty|busy|"
                           r"pending|request|req|enable|drop|final|abandon|closed|done)\b")
SKIP_LINE = re.compile(r"^\s*(//|input|output|logic|parameter|localparam|typedef|import|module|"
                       r"endmodule|function|endfunction|`|assert|cover|else \$error|\$)")


def unit_of(path):
    name = os.path.basename(path)[len("qps_"):-len(".sv")]
    for unit in ["order_queue", "ingress", "egress", "buffer", "route", "config", "contain",
                 "tlp_gen"]:
        if name.startswith(unit):
            return unit
    return None


def candidates():
    rows = []
    for name in sorted(os.listdir(os.path.join(ROOT, "rtl"))):
        if not name.endswith(".sv"):
            continue
        unit = unit_of(name)
        if unit is None:
            continue
        in_checks = False
        with open(os.path.join(ROOT, "rtl", name)) as handle:
            for number, text in enumerate(handle, 1):
                text = text.rstrip("\n")
                if text.startswith("`ifndef SYNTHESIS"):
                    in_checks = True
                if text.startswith("`endif"):
                    in_checks = False
                if in_checks or SKIP_LINE.match(text):
                    continue
                code = text.split("//")[0]
                for old, new in OPERATORS:
                    if old == "!" and not re.search(r"!(?!=)", code):
                        continue
                    if old in code:
                        kind = "control" if CONTROL_WORDS.search(code) else "data"
                        rows.append((unit, kind, "rtl/" + name, number, old, new))
                        break
    return rows


def draw(count, seed):
    if os.path.exists(TABLE):
        sys.exit("mutants: the table exists; later draws only add rows (use --add)")
    pool = candidates()
    lines = ["\t".join(map(str, row)) for row in pool]
    source = subprocess.run(["openssl", "enc", "-aes-256-ctr", "-pass", f"pass:{seed}",
                             "-nosalt"], input=b"\0" * 65536, capture_output=True).stdout
    seed_file = os.path.join("/tmp", f"qps_mutant_seed_{seed}")
    with open(seed_file, "wb") as handle:
        handle.write(source)
    shuffled = subprocess.run(["shuf", f"--random-source={seed_file}"], input="\n".join(lines),
                              capture_output=True, text=True, check=True).stdout.splitlines()
    picked = {"control": [], "data": []}
    for line in shuffled:
        unit, kind, path, number, old, new = line.split("\t")
        if len(picked[kind]) < count // 2:
            picked[kind].append((unit, kind, path, number, old, new))
    with open(TABLE, "w") as handle:
        handle.write("\t".join(COLUMNS) + "\n")
        for index, (unit, kind, path, number, old, new) in enumerate(
                picked["control"] + picked["data"], 1):
            with open(os.path.join(ROOT, path)) as source_file:
                original = source_file.readlines()[int(number) - 1].rstrip("\n")
            text = original.strip()
            mutated = original.split("//")[0].replace(old, new, 1).strip()
            handle.write("\t".join([f"M{index:02d}", unit, kind, path, number, text, mutated,
                                    f"unit_{unit}", "-"]) + "\n")
    print(f"mutants: drew {len(picked['control'])} control and {len(picked['data'])} data lines")


def read_table():
    with open(TABLE) as handle:
        header = handle.readline().rstrip("\n").split("\t")
        return [dict(zip(header, line.rstrip("\n").split("\t"))) for line in handle if line.strip()]


def run_one(row):
    work = os.path.join(ROOT, "build", "mutants", row["id"])
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for folder in ["rtl", "dv"]:
        shutil.copytree(os.path.join(ROOT, folder), os.path.join(work, folder))
    path = os.path.join(work, row["file"])
    with open(path) as handle:
        lines = handle.readlines()
    number = int(row["line"])
    matches = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return row, "line-gone", ""
    index = min(matches, key=lambda candidate: abs(candidate + 1 - number))
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)
    unit = row["test"][len("unit_"):]
    build = subprocess.run(
        ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
         "-O2", "-j", "2", "-f", f"dv/unit/{unit}/files.f", "--top-module", f"qps_tb_{unit}",
         "-Mdir", "obj"], cwd=work, capture_output=True, text=True)
    if build.returncode != 0:
        return row, "no-build", build.stderr[-400:]
    try:
        run = subprocess.run([f"obj/Vqps_tb_{unit}", "+seed=1", "+verilator+seed+1",
                              "+verilator+rand+reset+2"], cwd=work, capture_output=True,
                             text=True, timeout=900)
    except subprocess.TimeoutExpired:
        return row, "timeout", ""
    passed = run.returncode == 0 and re.search(r": \d+ passed, 0 failed$", run.stdout, re.M)
    return row, ("survived" if passed else "killed"), run.stdout[-300:]


def run(jobs):
    enabled = set()
    if os.path.exists(ENABLED):
        with open(ENABLED) as handle:
            enabled = {line.split()[0] for line in handle if line.strip() and line[0] != "#"}
    rows = [row for row in read_table() if row["unit"] in enabled]
    print(f"mutants: {len(rows)} rows of units {sorted(enabled)} run; planted test bugs on copies")
    counts = {"killed": 0, "survived": 0, "waived": 0, "known": 0, "error": 0}
    waivers = [row for row in read_table() if row["waiver"].startswith("waived:")]
    if len(waivers) > 2:
        print(f"mutants: {len(waivers)} rows waived, at most 2 are allowed")
        return 1
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        for row, outcome, detail in pool.map(run_one, rows):
            if outcome == "survived" and row["waiver"].startswith("waived:"):
                outcome = "waived"
            elif outcome == "survived" and row["waiver"].startswith("known issue:"):
                outcome = "known"
            key = outcome if outcome in counts else "error"
            counts[key] += 1
            print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} "
                  f"'{row['old']}' -> '{row['new']}': {outcome}")
            if key == "error":
                print(detail)
    print(f"mutants: {counts['killed']} killed, {counts['survived']} survived, "
          f"{counts['waived']} waived, {counts['known']} known survivors, "
          f"{counts['error']} not run")
    failed = counts["survived"] + counts["error"]
    print(f"mutants: {counts['killed'] + counts['waived']} passed, {failed} failed")
    return 0 if failed == 0 else 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("command", choices=["draw", "run"])
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="qinling")
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    args = parser.parse_args()
    if args.command == "draw":
        draw(args.count, args.seed)
        return 0
    return run(args.jobs)


if __name__ == "__main__":
    sys.exit(main())
