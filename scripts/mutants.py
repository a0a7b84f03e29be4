#!/usr/bin/env python3
"""Planted-fault (mutant) table: draw lines once, then run each mutant on a copy."""

import argparse
import functools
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

# Unit testbenches with the longest builds first, for a tree where make test has not run
SLOWEST_FIRST = ["egress", "ingress", "contain", "tlp_gen", "config", "buffer", "route",
                 "order_queue"]
NO_SPACE = "No space left on device"
PROOF_LIMIT = 300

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


def shuffled(seed):
    """Candidate lines in the order of a shuf run seeded from the draw seed."""
    lines = ["\t".join(map(str, row)) for row in candidates()]
    source = subprocess.run(["openssl", "enc", "-aes-256-ctr", "-pass", f"pass:{seed}",
                             "-nosalt"], input=b"\0" * 65536, capture_output=True).stdout
    seed_file = os.path.join("/tmp", f"qps_mutant_seed_{seed}")
    with open(seed_file, "wb") as handle:
        handle.write(source)
    return subprocess.run(["shuf", f"--random-source={seed_file}"], input="\n".join(lines),
                          capture_output=True, text=True, check=True).stdout.splitlines()


@functools.lru_cache(maxsize=None)
def source_lines(path):
    with open(os.path.join(ROOT, path)) as source_file:
        return [line.rstrip("\n") for line in source_file]


def table_row(index, unit, kind, path, number, old, new):
    original = source_lines(path)[int(number) - 1]
    mutated = original.split("//")[0].replace(old, new, 1).strip()
    return "\t".join([f"M{index:02d}", unit, kind, path, number, original.strip(), mutated,
                      f"unit_{unit}", "-"]) + "\n"


def draw(count, seed):
    if os.path.exists(TABLE):
        sys.exit("mutants: the table exists; later draws only add rows (use --add)")
    picked = {"control": [], "data": []}
    for line in shuffled(seed):
        unit, kind, path, number, old, new = line.split("\t")
        if len(picked[kind]) < count // 2:
            picked[kind].append((unit, kind, path, number, old, new))
    with open(TABLE, "w") as handle:
        handle.write("\t".join(COLUMNS) + "\n")
        for index, row in enumerate(picked["control"] + picked["data"], 1):
            handle.write(table_row(index, *row))
    print(f"mutants: drew {len(picked['control'])} control and {len(picked['data'])} data lines")


def add(count, seed):
    """Refill the table to count rows after rows left it, keeping half of them in control logic."""
    rows = read_table()
    taken = {(row["file"], row["old"]) for row in rows}
    missing = {kind: count // 2 - sum(row["kind"] == kind for row in rows)
               for kind in ("control", "data")}
    index = max(int(row["id"][1:]) for row in rows)
    added = []
    for line in shuffled(seed):
        if max(missing.values()) <= 0:
            break
        unit, kind, path, number, old, new = line.split("\t")
        text = source_lines(path)[int(number) - 1].strip()
        if missing[kind] <= 0 or (path, text) in taken:
            continue
        index += 1
        added.append(table_row(index, unit, kind, path, number, old, new))
        taken.add((path, text))
        missing[kind] -= 1
    with open(TABLE, "a") as handle:
        handle.writelines(added)
    print(f"mutants: added {len(added)} rows")


def read_table():
    with open(TABLE) as handle:
        header = handle.readline().rstrip("\n").split("\t")
        return [dict(zip(header, line.rstrip("\n").split("\t"))) for line in handle if line.strip()]


def prepare(row):
    """Copy the sources and plant the row's fault; return the reason it cannot run, if any."""
    work = os.path.join(ROOT, "build", "mutants", row["id"])
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for folder in ["rtl", "dv", "formal"]:
        shutil.copytree(os.path.join(ROOT, folder), os.path.join(work, folder))
    path = os.path.join(work, row["file"])
    with open(path) as handle:
        lines = handle.readlines()
    number = int(row["line"])
    matches = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return "line gone"
    index = min(matches, key=lambda candidate: abs(candidate + 1 - number))
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)
    return None


def is_proof(row):
    """A row whose test names a SymbiYosys task (formal/<file>.sby:<task>) is settled by a proof."""
    return row["test"].startswith("formal/")


def unit_of_row(row):
    return None if is_proof(row) else row["test"][len("unit_"):]


def write_pool(rows, units):
    """Write one makefile that builds and runs the unmutated testbenches, then every mutant."""
    verilate = os.path.join(ROOT, "scripts", "verilate.sh")
    run_flags = "+seed=1 +verilator+seed+1 +verilator+rand+reset+2"
    timed = "TIMEFORMAT='%R %U %S'; { time"
    text = ["SHELL := /bin/bash", "all:"]
    for unit in units:
        work = os.path.join("base", unit)
        # Build in the folder of make test, where Verilator skips an unchanged translation
        binary = f"{ROOT}/build/unit/{unit}/Vqps_tb_{unit}"
        text += [f"all: {work}/run.rc",
                 f"{work}/build.rc:",
                 f"\t+@echo 'mutants: building the {unit} testbench'; mkdir -p {work}; "
                 f"cd {ROOT} && {timed} {verilate} qps_tb_{unit} build/unit/{unit} "
                 f"-f dv/unit/{unit}/files.f >build/mutants/{work}/build.log 2>&1; "
                 f"echo $$? >build/mutants/{work}/build.rc; }} 2>build/mutants/{work}/build.time",
                 f"{work}/run.rc: {work}/build.rc",
                 f"\t@cd {work} && {timed} timeout 900 {binary} {run_flags} >run.log 2>&1; "
                 f"echo $$? >run.rc; }} 2>run.time"]
    for row in rows:
        work = row["id"]
        if is_proof(row):
            sby, task = row["test"].split(":")
            text += [f"all: {work}/run.rc",
                     f"{work}/run.rc:",
                     f"\t@echo 'mutants: proving {work}'; cd {work} && {timed} TMPDIR=/tmp "
                     f"timeout {PROOF_LIMIT} sby -f {sby} -d proof {task} >proof.log 2>&1; "
                     f"echo $$? >run.rc; }} 2>run.time"]
            continue
        unit = unit_of_row(row)
        # Build, run and delete the objects in one job, so that at most one object folder per job
        # is on disk. The copy of the sources and the logs stay. The build is ordered after the
        # unmutated build so that the compiler cache holds its objects, and it only reads the
        # cache, because no later build can use a mutant's objects.
        text += [f"all: {work}/run.rc",
                 f"{work}/run.rc: | base/{unit}/build.rc",
                 f"\t+@echo 'mutants: building {work}'; cd {work} && {{ {timed} "
                 f"CCACHE_READONLY=1 {verilate} qps_tb_{unit} obj -f dv/unit/{unit}/files.f "
                 f">build.log 2>&1; echo $$? >build.rc; }} 2>build.time; "
                 f"if [ \"$$(cat build.rc)\" = 0 ]; then "
                 f"echo 'mutants: running {work}'; "
                 f"{timed} timeout 900 obj/Vqps_tb_{unit} {run_flags} >run.log 2>&1; "
                 f"echo $$? >run.rc; }} 2>run.time; else echo build-error >run.rc; fi; "
                 f"rm -rf obj; }}"]
    pool = os.path.join(ROOT, "build", "mutants", "pool.mk")
    with open(pool, "w") as handle:
        handle.write("\n".join(text) + "\n")
    return pool


def cpu_seconds(path):
    """Return the user and system seconds of a .time file, or None."""
    fields = (read_text(path) or "").split()
    if len(fields) < 3:
        return None
    return float(fields[1]) + float(fields[2])


def report_cpu(root, units, rows):
    """Print the CPU seconds of the builds and runs, and the slowest mutant builds."""
    groups = {"unmutated builds": [os.path.join(root, "base", unit, "build.time") for unit in units],
              "unmutated runs": [os.path.join(root, "base", unit, "run.time") for unit in units],
              "mutant builds": [os.path.join(root, row["id"], "build.time") for row in rows],
              "mutant runs": [os.path.join(root, row["id"], "run.time") for row in rows]}
    for name, paths in groups.items():
        seconds = [cpu_seconds(path) for path in paths]
        found = [value for value in seconds if value is not None]
        print(f"mutants: {name}: {sum(found):.0f} s CPU over {len(found)} of {len(paths)} jobs")
    builds = [(cpu_seconds(os.path.join(root, row["id"], "build.time")) or 0, row["id"])
              for row in rows]
    slowest = ", ".join(f"{name} {value:.0f} s" for value, name in sorted(builds, reverse=True)[:5])
    print(f"mutants: slowest mutant builds: {slowest}")


def read_text(path):
    try:
        with open(path) as handle:
            return handle.read()
    except OSError:
        return None


def proof_outcome(work):
    """Return the outcome of a proof folder and the summary line of its log."""
    status = read_text(os.path.join(work, "run.rc"))
    log = read_text(os.path.join(work, "proof.log")) or ""
    done = [line for line in log.splitlines() if " DONE (" in line]
    tail = done[-1].strip() if done else "\n".join(log.strip().splitlines()[-3:])
    if status is None:
        return "no exit status", tail
    if status.strip() == "124":
        return "time-out", tail
    if status.strip() == "0" and done and "DONE (PASS" in done[-1]:
        return "proved", tail
    if done and "DONE (FAIL" in done[-1]:
        return "proof failed", tail
    return "proof undecided", tail


def outcome_of(work):
    """Return the outcome of a finished run folder and its last log lines."""
    build = read_text(os.path.join(work, "build.rc"))
    status = read_text(os.path.join(work, "run.rc"))
    log = read_text(os.path.join(work, "run.log")) or ""
    tail = "\n".join(log.strip().splitlines()[-3:])
    if build is None or build.strip() != "0":
        text = read_text(os.path.join(work, "build.log")) or ""
        if NO_SPACE in text:
            return "build error, the disk is full", text.strip()[-400:]
        return "build error", text.strip()[-400:]
    if status is None:
        return "no exit status", tail
    status = status.strip()
    if status == "124":
        return "time-out", tail
    if status == "0" and re.search(r": \d+ passed, 0 failed$", log, re.M):
        return "passed", tail
    return "failed", tail


def first_failure(path):
    """Return the first line of a log that reports a failure."""
    for line in (read_text(path) or "").splitlines():
        if re.search(r"FAIL|%Error|%Fatal|[1-9]\d* failed|watchdog", line):
            return line.strip()[:200]
    return "no failure line in the log"


def run(jobs, only):
    enabled = set()
    if os.path.exists(ENABLED):
        with open(ENABLED) as handle:
            enabled = {line.split()[0] for line in handle if line.strip() and line[0] != "#"}
    if only:
        enabled &= set(only)
    table = read_table()
    rows = [row for row in table if row["unit"] in enabled]
    print(f"mutants: {len(rows)} rows of units {sorted(enabled)} run; planted test bugs on copies")
    waivers = [row for row in table if row["waiver"].startswith("waived:")]
    if len(waivers) > 2:
        print(f"mutants: {len(waivers)} rows waived, at most 2 are allowed")
        return 1

    # Plant every fault in its own copy
    root = os.path.join(ROOT, "build", "mutants")
    shutil.rmtree(root, ignore_errors=True)
    os.makedirs(root)
    unplanted = {}
    for row in rows:
        reason = prepare(row)
        if reason:
            unplanted[row["id"]] = reason
    planted = [row for row in rows if row["id"] not in unplanted]

    # Start the units whose testbench builds take longest, so that no long job starts last. The
    # CPU seconds of their last make test build decide, and the fixed list covers a fresh tree.
    order = {unit: rank for rank, unit in enumerate(SLOWEST_FIRST)}

    def build_cost(unit):
        seconds = cpu_seconds(os.path.join(ROOT, "build", "logs", f"build_unit_{unit}.time"))
        return (-(seconds or 0), order.get(unit, len(order)), unit)

    units = sorted({unit_of_row(row) for row in planted if not is_proof(row)}, key=build_cost)
    planted.sort(key=lambda row: units.index(unit_of_row(row)) if not is_proof(row) else -1)
    print(f"mutants: unit order {' '.join(units)}")

    # Build and run everything in one job pool
    pool = write_pool(planted, units)
    print(f"mutants: {len(units)} unmutated testbenches and {len(planted)} mutants on {jobs} jobs",
          flush=True)
    subprocess.run(["make", "-k", "-j", str(jobs), "-C", root, "-f", pool, "all"])

    report_cpu(root, units, [row for row in planted if not is_proof(row)])

    # Every unmutated testbench must pass, or its rows prove nothing
    broken = {}
    for unit in units:
        outcome, tail = outcome_of(os.path.join(root, "base", unit))
        if outcome != "passed":
            broken[unit] = outcome
            print(f"mutants: the unmutated {unit} testbench {outcome}, so its rows cannot count")
            print(tail)

    counts = {"caught": 0, "proved": 0, "survived": 0, "waived": 0, "known": 0, "not run": 0,
              "listed": 0}
    for row in rows:
        unit = unit_of_row(row)
        waived = row["waiver"].startswith("waived:")
        listed = row["waiver"].startswith("known issue:")
        tail = ""
        if row["id"] in unplanted:
            outcome, verdict = unplanted[row["id"]], "not run"
        elif is_proof(row):
            outcome, tail = proof_outcome(os.path.join(root, row["id"]))
            verdict = {"proved": "proved", "proof failed": "survived"}.get(outcome, "not run")
            if waived or listed:
                verdict = "not run"
                outcome = "a row settled by a proof must not also be waived or listed"
        elif unit in broken:
            outcome, verdict = f"unmutated testbench {broken[unit]}", "not run"
        else:
            outcome, tail = outcome_of(os.path.join(root, row["id"]))
            if outcome == "failed":
                verdict = "caught"
                if waived or listed:
                    verdict = "listed"
                    outcome = "caught, but the row is listed as a survivor"
            elif outcome == "passed":
                verdict = "waived" if waived else "known" if listed else "survived"
            else:
                verdict = "not run"
        counts[verdict] += 1
        label = {"caught": "caught", "proved": "proved equivalent", "survived": "SURVIVED",
                 "waived": "waived (survived)",
                 "known": "survived, listed as a known issue", "not run": "NOT RUN",
                 "listed": "LISTED-BUT-CAUGHT"}[verdict]
        print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} "
              f"'{row['old']}' -> '{row['new']}': {label} ({outcome})")
        if is_proof(row) and tail:
            print("    " + tail)
        elif verdict in ("caught", "listed") and tail:
            print("    " + first_failure(os.path.join(root, row["id"], "run.log")))
        elif verdict in ("survived", "not run") and tail:
            print("    " + tail.replace("\n", "\n    "))

    folders = [os.path.join(root, "base", unit) for unit in units]
    folders += [os.path.join(root, row["id"]) for row in planted if not is_proof(row)]
    full = [os.path.basename(work) for work in folders if "disk is full" in outcome_of(work)[0]]
    if full:
        print(f"mutants: FAILED, the disk filled up during the builds of {' '.join(full)}")
    print(f"mutants: {counts['caught']} caught, {counts['proved']} proved equivalent, "
          f"{counts['survived']} survived, {counts['waived']} waived, "
          f"{counts['known']} known survivors, {counts['not run']} not run, "
          f"{counts['listed']} listed but caught")
    failed = counts["survived"] + counts["not run"] + counts["listed"] + len(broken)
    passed = counts["caught"] + counts["proved"] + counts["waived"]
    print(f"mutants: {passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("command", choices=["draw", "run"])
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="qinling")
    parser.add_argument("--jobs", type=int,
                        default=int(os.environ.get("JOBS") or os.cpu_count() or 2))
    parser.add_argument("--unit", action="append", help="run only the rows of this unit")
    parser.add_argument("--add", action="store_true",
                        help="with draw, add rows until the table holds --count rows")
    args = parser.parse_args()
    if args.command == "draw":
        if args.add:
            add(args.count, args.seed)
        else:
            draw(args.count, args.seed)
        return 0
    return run(args.jobs, args.unit)


if __name__ == "__main__":
    sys.exit(main())
