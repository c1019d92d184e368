import argparse
import os
import sys
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

ROOT = Path(__file__).resolve().parents[4]
HERE = Path(__file__).resolve().parent
FILE_LIST = ROOT / "rtl" / "mt_enc.f"
MACRO_MODELS = ROOT / "dv" / "tests" / "unit" / "common" / "macro_models.f"
CHECKERS = [
    ROOT / "dv" / "checkers" / "mt_chan_chk.sv",
    ROOT / "dv" / "checkers" / "mt_eb_chk.sv",
    ROOT / "dv" / "checkers" / "mt_eb_bind.sv",
    ROOT / "dv" / "checkers" / "mt_enc_chk.sv",
    ROOT / "dv" / "checkers" / "mt_enc_grp_chk.sv",
]
LONG_PAYLOADS = 200
ERROR_MARKERS = ("%Error", "%Fatal", "Assertion failed")


def read_file_list(path: Path):
    sources = []
    includes = []
    for line in path.read_text().splitlines():
        line = line.split("//")[0].strip()
        if not line:
            continue
        if line.startswith("+incdir+"):
            includes.append(ROOT / line[len("+incdir+"):])
        elif line.startswith("-f "):
            more_sources, more_includes = read_file_list(ROOT / line[3:].strip())
            sources += more_sources
            includes += more_includes
        else:
            sources.append(ROOT / line)
    return sources, includes


def run_seed(runner, build_dir: Path, seed: int, payloads: int, testcase):
    test_dir = build_dir / f"seed{seed}"
    test_dir.mkdir(parents=True, exist_ok=True)
    results = test_dir / "results.xml"
    log = test_dir / "sim.log"
    if results.exists():
        results.unlink()
    model_path = str(ROOT / "dv" / "model")
    env = {
        "PYTHONPATH": os.pathsep.join([model_path, str(HERE), os.environ.get("PYTHONPATH", "")]),
        "ENC_PAYLOADS": str(payloads),
    }
    sys.path[:0] = [model_path, str(HERE)]
    try:
        runner.test(
            test_module=["test_mt_enc", "test_mt_enc_group", "test_mt_enc_code_b"],
            hdl_toplevel="mt_enc",
            testcase=testcase,
            seed=seed,
            plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
            extra_env=env,
            build_dir=build_dir / "sim",
            test_dir=test_dir,
            results_xml=str(results),
            log_file=log,
        )
    except Exception as error:  # the simulator stopped or never started
        print(f"seed {seed}: {error}")
    if not results.exists():
        print(f"seed {seed}: no results")
        return 0, 1
    # An assertion stops Verilator, which cocotb may not report as a failed test.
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
    parser.add_argument("--build-dir", default="build/enc")
    parser.add_argument("--seeds", default="1")
    parser.add_argument("--result", default=None)
    parser.add_argument("--long", action="store_true", help=f"{LONG_PAYLOADS} payloads back to back")
    parser.add_argument("--testcase", default=None)
    parser.add_argument("--flops", action="store_true", help="build the memories from flops")
    args = parser.parse_args()

    build_dir = Path(args.build_dir).resolve()
    build_dir.mkdir(parents=True, exist_ok=True)
    sources, includes = read_file_list(FILE_LIST)

    # The memories are the platform's macros with the project's models, whose
    # read data is undefined in every cycle that does not follow a read.
    defines = {}
    if not args.flops:
        for line in MACRO_MODELS.read_text().split():
            if line.startswith("+define+"):
                defines[line[len("+define+"):]] = 1
            else:
                sources.append(ROOT / line)

    runner = get_runner("verilator")
    passed = 0
    failed = 0
    try:
        runner.build(
            sources=sources + CHECKERS,
            includes=includes,
            defines=defines,
            hdl_toplevel="mt_enc",
            build_args=[
                "--assert",
                "-Wno-fatal",
                "--x-assign",
                "unique",
                "--x-initial",
                "unique",
                "-j",
                "2",
            ],
            build_dir=build_dir / "sim",
            timescale=("1ns", "1ps"),
            always=True,
            log_file=build_dir / "build.log",
        )
    except Exception as error:
        print(f"build failed: {error}, see {build_dir / 'build.log'}")
        failed = 1
    else:
        payloads = LONG_PAYLOADS if args.long else 4
        testcase = args.testcase.split(",") if args.testcase else None
        for seed in [int(s) for s in args.seeds.split()]:
            seed_passed, seed_failed = run_seed(runner, build_dir, seed, payloads, testcase)
            passed += seed_passed
            failed += seed_failed

    print(f"enc: {passed} passed, {failed} failed")
    if args.result:
        Path(args.result).parent.mkdir(parents=True, exist_ok=True)
        Path(args.result).write_text(f"{passed} {failed}\n")
    return 1 if failed or not passed else 0


if __name__ == "__main__":
    sys.exit(main())
