#!/usr/bin/env python3
# Build and run the cocotb enumeration test

import argparse
import json
import os
import sys
from pathlib import Path

import cocotb_tools.runner as cocotb_runner
from cocotb_tools.check_results import get_results

ROOT = Path(__file__).resolve().parents[2]
BUILD_ROOT = ROOT / "build" / "cocotb"
TOPS = {"storage": "qps_switch_storage", "accel": "qps_switch_accel"}
# Split the generated C++ as scripts/verilate.sh does, so that no single file takes gcc minutes
# and a changed module misses the compiler cache only for its own files
VERILATOR_ARGS = [
    "-j", "2", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--x-assign", "unique", "--x-initial", "unique", "-O2",
    "--output-groups", "0", "--output-split-cfuncs", "5000",
]


def file_list(build):
    sources = []
    for token in (ROOT / "rtl" / f"qps_{build}.f").read_text().split():
        if token.startswith("//") or token.startswith("#"):
            continue
        sources.append(str(ROOT / token))
    return sources


def run_build(build, seed):
    top = TOPS[build]
    build_dir = BUILD_ROOT / build / "sim_build"
    test_dir = BUILD_ROOT / build
    results = test_dir / "checks.json"
    test_dir.mkdir(parents=True, exist_ok=True)
    results.unlink(missing_ok=True)
    runner = cocotb_runner.get_runner("verilator")

    # Rebuild only when an RTL file or these build flags are newer than the model, because a full
    # Verilator build takes minutes
    sources = file_list(build)
    binary = build_dir / top
    inputs = [Path(source) for source in sources] + [ROOT / "rtl" / f"qps_{build}.f", Path(__file__)]
    if binary.exists() and all(path.stat().st_mtime < binary.stat().st_mtime for path in inputs):
        print(f"cocotb: {top} is up to date", flush=True)
    else:
        print(f"cocotb: building {top}", flush=True)
        try:
            runner.build(
                sources=sources,
                hdl_toplevel=top,
                build_args=VERILATOR_ARGS,
                build_dir=build_dir,
                timescale=("1ns", "1ps"),
                log_file=test_dir / "build.log",
            )
        except (Exception, SystemExit) as exc:
            print(f"cocotb: {build} build failed ({exc}), see {test_dir / 'build.log'}", flush=True)
            return [], [f"{build}: build failed"]

    print(f"cocotb: running {top}, seed {seed}", flush=True)
    xml = test_dir / "results.xml"
    try:
        runner.test(
            test_module="test_enumerate",
            hdl_toplevel=top,
            hdl_toplevel_lang="verilog",
            build_dir=build_dir,
            test_dir=test_dir,
            results_xml=str(xml),
            extra_env={"QPS_BUILD": build, "QPS_SEED": str(seed), "QPS_RESULTS": str(results)},
            plusargs=[f"+verilator+seed+{seed}", "+verilator+rand+reset+2"],
            seed=seed,
            log_file=test_dir / "sim.log",
        )
    except (Exception, SystemExit) as exc:
        print(f"cocotb: {build} simulation ended abnormally ({exc})", flush=True)
    passed, failed = [], []
    if results.exists():
        report = json.loads(results.read_text())
        passed = [f"{build}: {name}" for name in report["passed"]]
        failed = [f"{build}: {name}" for name in report["failed"]]
    try:
        tests, test_failures = get_results(xml)
    except RuntimeError:
        tests, test_failures = 0, 1
    if tests == 0 or (test_failures and not failed):
        failed.append(f"{build}: test did not complete, see {test_dir / 'sim.log'}")
    return passed, failed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("builds", nargs="*", help="storage, accel or both (the default)")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    unknown = [build for build in args.builds if build not in TOPS]
    if unknown:
        parser.error(f"unknown build {unknown}")

    # Take Verilator 5.052 from /usr/local/bin and build with two jobs
    os.environ["PATH"] = "/usr/local/bin" + os.pathsep + os.environ.get("PATH", "")
    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = 2
    sys.path.insert(0, str(Path(__file__).resolve().parent))

    passed, failed = [], []
    for build in args.builds or list(TOPS):
        build_passed, build_failed = run_build(build, args.seed)
        print(f"cocotb {build}: {len(build_passed)} passed, {len(build_failed)} failed", flush=True)
        passed += build_passed
        failed += build_failed
    for name in failed:
        print(f"failed: {name}")
    print(f"cocotb: {len(passed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
