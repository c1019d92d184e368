import argparse
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[3]


def count_results(path):
    """Passed and failed testcases of a results file."""
    passed = 0
    failed = 0
    for case in ElementTree.parse(path).getroot().iter("testcase"):
        if case.find("failure") is not None or case.find("error") is not None:
            failed += 1
        else:
            passed += 1
    return passed, failed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True, type=Path)
    parser.add_argument("--seeds", type=int, nargs="+", default=[1])
    parser.add_argument("--result", required=True, type=Path)
    parser.add_argument("--testcase", nargs="*")
    args = parser.parse_args()

    build = args.build.resolve()
    result = args.result.resolve()
    result.parent.mkdir(parents=True, exist_ok=True)
    # the simulator's Python takes its path from this process
    sys.path[:0] = [str(HERE), str(ROOT / "dv" / "model")]
    runner = get_runner("verilator")
    runner.build(
        hdl_toplevel="mt_sched",
        build_dir=build / "sim",
        cwd=ROOT,
        timescale=("1ns", "1ps"),
        build_args=[
            "-f", str(HERE / "tb_mt_sched.f"),
            "--assert",
            "-Wno-fatal",
            "-Wno-lint",
            "-Wno-style",
            "--x-assign", "unique",
            "--x-initial", "unique",
            "-O2",
        ],
        log_file=build / "build.log",
    )

    passed = 0
    failed = 0
    for seed in args.seeds:
        results_xml = build / f"results_seed{seed}.xml"
        if results_xml.exists():
            results_xml.unlink()
        try:
            runner.test(
                test_module="test_mt_sched",
                hdl_toplevel="mt_sched",
                hdl_toplevel_lang="verilog",
                build_dir=build / "sim",
                test_dir=build,
                testcase=args.testcase or None,
                seed=seed,
                plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
                extra_env={"PYTHONPATH": str(HERE)},
                results_xml=str(results_xml),
                log_file=build / f"test_seed{seed}.log",
            )
        except (RuntimeError, SystemExit):
            pass

        # a run that wrote no results counts as one failure
        seed_passed, seed_failed = count_results(results_xml) if results_xml.exists() else (0, 1)
        print(f"mt_sched seed {seed}: {seed_passed} passed, {seed_failed} failed")
        passed += seed_passed
        failed += seed_failed

    result.write_text(f"{passed} {failed}\n")
    print(f"mt_sched: {passed} passed, {failed} failed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
