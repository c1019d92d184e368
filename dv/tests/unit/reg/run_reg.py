"""Builds the register block in Verilator with its bound checkers and runs its cocotb tests.

Usage: run_reg.py [--flops] [--build-dir DIR] [--seeds "1 2"] [--result FILE] [--testcase NAME]
The result file gets one line with the passed and failed counts over all seeds.
"""

import argparse
import os
import sys
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

ROOT = Path(__file__).resolve().parents[4]
HERE = Path(__file__).resolve().parent
FILE_LIST = "dv/tests/unit/reg/tb_mt_reg.f"
MACRO_MODELS = "dv/tests/unit/common/macro_models.f"
ERROR_MARKERS = ("%Error", "%Fatal", "Assertion failed")


def expand(list_file, sources, includes, defines):
    for line in (ROOT / list_file).read_text().splitlines():
        line = line.split("//")[0].strip()
        if not line:
            continue
        if line.startswith("-f "):
            expand(line[3:].strip(), sources, includes, defines)
        elif line.startswith("+incdir+"):
            includes.append(ROOT / line[len("+incdir+"):])
        elif line.startswith("+define+"):
            defines[line[len("+define+"):]] = 1
        else:
            sources.append(ROOT / line)


def run_seed(runner, build_dir, seed, testcase):
    test_dir = build_dir / f"seed{seed}"
    test_dir.mkdir(parents=True, exist_ok=True)
    results = test_dir / "results.xml"
    log = test_dir / "sim.log"
    if results.exists():
        results.unlink()
    sys.path[:0] = [str(HERE)]
    try:
        runner.test(test_module=["test_mt_reg", "test_mt_reg_lms", "test_mt_reg_code"], hdl_toplevel="mt_reg", testcase=testcase, seed=seed,
                    plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
                    extra_env={"PYTHONPATH": os.pathsep.join([str(HERE), os.environ.get("PYTHONPATH", "")]),
                               "MT_REPO": str(ROOT)},
                    build_dir=build_dir / "sim", test_dir=test_dir, results_xml=str(results), log_file=log)
    except Exception as error:  # the simulator stopped or never started
        print(f"seed {seed}: {error}")
    if not results.exists():
        print(f"seed {seed}: no results")
        return 0, 1
    # an assertion stops Verilator, which cocotb may not report as a failed test
    total, failed = get_results(results)
    text = log.read_text(errors="replace") if log.exists() else ""
    if failed == 0 and any(marker in text for marker in ERROR_MARKERS):
        print(f"seed {seed}: error messages in {log}")
        failed = 1
    if total == 0:
        failed = max(failed, 1)
    return total - failed, failed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build-dir", default="build/reg")
    parser.add_argument("--seeds", default="1")
    parser.add_argument("--result", default=None)
    parser.add_argument("--testcase", default=None)
    parser.add_argument("--flops", action="store_true", help="build the memories from flops")
    args = parser.parse_args()

    build_dir = Path(args.build_dir).resolve()
    build_dir.mkdir(parents=True, exist_ok=True)
    sources, includes, defines = [], [], {}
    # the macro build, as for the chip; the block holds no memory wrapper, so
    # both builds simulate the same logic
    if not args.flops:
        expand(MACRO_MODELS, sources, includes, defines)
    expand(FILE_LIST, sources, includes, defines)

    runner = get_runner("verilator")
    passed = failed = 0
    try:
        runner.build(sources=sources, includes=includes, defines=defines, hdl_toplevel="mt_reg",
                     build_args=["--assert", "-Wno-fatal", "--x-assign", "unique", "--x-initial", "unique",
                                 "-j", "2"],
                     build_dir=build_dir / "sim", timescale=("1ns", "1ps"), always=True,
                     log_file=build_dir / "build.log")
    except Exception as error:
        print(f"build failed: {error}, see {build_dir / 'build.log'}")
        failed = 1
    else:
        testcase = args.testcase.split(",") if args.testcase else None
        for seed in [int(s) for s in args.seeds.split()]:
            seed_passed, seed_failed = run_seed(runner, build_dir, seed, testcase)
            passed += seed_passed
            failed += seed_failed

    print(f"reg: {passed} passed, {failed} failed")
    if args.result:
        Path(args.result).parent.mkdir(parents=True, exist_ok=True)
        Path(args.result).write_text(f"{passed} {failed}\n")
    return 1 if failed or not passed else 0


if __name__ == "__main__":
    sys.exit(main())
