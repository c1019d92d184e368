"""Builds the control-cluster harness, or with --bench out the output unit's
own harness, in Verilator and runs its cocotb tests.

Usage: run_ctl.py [--flops] [--bench ctl|out] BUILD_DIR RESULT_FILE [SEED ...]
The result file gets one line with the passed and failed counts over all seeds.
"""

import argparse
import os
import sys
import xml.etree.ElementTree as ET
from pathlib import Path

from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[3]
MACRO_MODELS = "dv/tests/unit/common/macro_models.f"


def expand(list_file, sources, includes, defines):
    for line in (REPO / list_file).read_text().split("\n"):
        line = line.strip()
        if not line or line.startswith("//"):
            continue
        if line.startswith("-f "):
            expand(line[3:].strip(), sources, includes, defines)
        elif line.startswith("+incdir+"):
            includes.append(REPO / line[len("+incdir+"):])
        elif line.startswith("+define+"):
            defines[line[len("+define+"):]] = 1
        else:
            sources.append(REPO / line)


def count(results_xml):
    passed = failed = 0
    for case in ET.parse(results_xml).getroot().iter("testcase"):
        if case.find("failure") is not None or case.find("error") is not None:
            failed += 1
        else:
            passed += 1
    return passed, failed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("build_dir", type=Path)
    parser.add_argument("result_file", type=Path)
    parser.add_argument("seeds", nargs="*")
    parser.add_argument("--flops", action="store_true", help="build the memories from flops")
    parser.add_argument("--bench", default="ctl", choices=["ctl", "out"], help="harness to run")
    args = parser.parse_args()
    build_dir = args.build_dir.resolve()
    result_file = args.result_file.resolve()
    seeds = args.seeds or ["1"]
    sources, includes, defines = [], [], {}
    # the macro build, as for the chip; the cluster holds no memory wrapper
    # today, so both builds simulate the same logic
    if not args.flops:
        expand(MACRO_MODELS, sources, includes, defines)
    toplevel = f"tb_mt_{args.bench}"
    expand(f"dv/tests/unit/ctl/{toplevel}.f", sources, includes, defines)
    # the runner hands its own search path to the simulator
    sys.path[:0] = [str(HERE), str(REPO / "dv/model")]
    os.environ["MT_REPO"] = str(REPO)
    runner = get_runner("verilator")
    runner.build(sources=sources, includes=includes, defines=defines, hdl_toplevel=toplevel,
                 build_dir=build_dir,
                 build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique", "-Wno-fatal",
                             "-Wno-MODDUP", "-Wno-SYNCASYNCNET"],
                 timescale=("1ns", "1ps"), log_file=build_dir / "build.log")
    passed = failed = 0
    for seed in seeds:
        xml = build_dir / f"results_seed{seed}.xml"
        if xml.exists():
            xml.unlink()
        try:
            runner.test(test_module=f"test_mt_{args.bench}", hdl_toplevel=toplevel, build_dir=build_dir,
                        test_dir=build_dir, results_xml=str(xml), seed=int(seed),
                        testcase=os.environ.get("CTL_TESTCASE") or None,
                        extra_env={"MT_SEED": seed},
                        plusargs=[f"+verilator+seed+{seed}", "+verilator+rand+reset+2"],
                        log_file=build_dir / f"test_seed{seed}.log")
        except Exception as error:  # a crash still counts as a failure
            print(f"seed {seed}: {error}")
        if xml.exists():
            seed_passed, seed_failed = count(xml)
        else:
            seed_passed, seed_failed = 0, 1
        if seed_passed + seed_failed == 0:
            seed_failed = 1
        print(f"{args.bench} seed {seed}: {seed_passed} passed, {seed_failed} failed")
        passed += seed_passed
        failed += seed_failed
    result_file.parent.mkdir(parents=True, exist_ok=True)
    result_file.write_text(f"{passed} {failed}\n")


if __name__ == "__main__":
    main()
