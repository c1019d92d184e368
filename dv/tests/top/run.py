import argparse
import json
import os
import re
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

import cocotb_tools.config
from cocotb_tools.check_results import get_results
from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path[:0] = [str(HERE), str(ROOT / "dv" / "model")]
TOP = "mt_top"
# test modules, each a group of pyuvm tests
TEST_MODULES = ("test_top", "test_readers", "test_rules", "test_gating", "test_outer_write", "test_outer", "test_lms",
                "test_codeb",
                "test_binding", "test_abort", "test_bind_paths",
                "test_abort_paths", "test_grant",
                "test_meet")

# tests too long for CI
LONG_ONLY = {"HardSectorInOrder", "JointStreamLineRate", "WriteGroupsLarge", "OecStream", "LmsStream", "LmsJointStream",
             "LmsConvergence", "LmsTracking", "LmsHardSector", "LmsConvergenceJitter", "LmsJointConvergenceJitter",
             "LmsJointTracking", "CodeBStream", "MixedStream", "MixedJointStream", "CodeBHardSector", "CodeBOuterLarge",
             "CodeBNetlist"}

# The longest tests of the CI set start first, so that they do not start last
# and hold up the whole set. A run's own times, when there are any, order it.
SLOW_FIRST = ["LmsControlWrites", "LmsMeetings", "GateKillStates", "GateKillNextGo", "OecMeetings", "OecMissingSets", "ResetUnderTraffic", "ApplyMidSector", "RecoveryWindows", "RecoveryTwoWindows", "SlotsFullInput",
              "FirstPassConvergence", "AbortDecoding", "MixedStatuses", "Framing"]


def test_modules():
    """Maps every test name to its module; a name must be unique across the modules."""
    modules = {}
    for module in TEST_MODULES:
        path = HERE / f"{module}.py"
        if not path.exists():
            continue
        for name in re.findall(r"@pyuvm\.test\(\)\nclass (\w+)\(", path.read_text()):
            if name in modules:
                raise SystemExit(f"top-test: {name} is in both {modules[name]} and {module}")
            modules[name] = module
    return modules


def verilator_build(args, build_dir):
    """One Verilator build shared by every test; a failed build leaves no binary."""
    binary = build_dir / "obj" / TOP
    filelist = ROOT / args.filelist
    if not filelist.exists():
        print(f"top-test: {args.filelist} not found")
        return None
    checkers = [] if args.no_checkers else sorted(str(p) for p in (ROOT / "dv" / "checkers").glob("*.sv"))
    verilator_cpp = cocotb_tools.config.share_dir / "lib" / "verilator" / "verilator.cpp"
    libs = cocotb_tools.config.libs_dir
    command = [
        os.environ.get("VERILATOR", "verilator"), "-cc", "--exe", "--build",
        "-Mdir", str(build_dir / "obj"), "--top-module", TOP, "--prefix", "Vtop", "-o", TOP,
        "--vpi", str(HERE / "public.vlt"),
        "-LDFLAGS", f"-Wl,-rpath,{libs} -L{libs} -lcocotbvpi_verilator",
        "--assert", "--x-initial", "unique", "--x-assign", "unique",
        "--timescale", "1ns/1ps", "-Wno-fatal", "-Wno-lint", "-Wno-style",
        "-O3", "--build-jobs", str(args.jobs), "-j", str(args.jobs),
        # By default the C++ files are joined into one group a build job, and the last
        # groups of 20 to 40 MB then compile alone for minutes. Groups of a few MB keep
        # every job busy to the end.
        "--output-groups", str(4 * args.jobs),
        f"+incdir+{ROOT / 'rtl' / 'include'}", "-f", str(filelist), *checkers, str(verilator_cpp),
    ]
    if args.opt:
        command += ["-MAKEFLAGS", f"OPT_FAST={args.opt} OPT_SLOW=-O0"]
    log = build_dir / "build.log"
    start = time.time()
    with open(log, "w") as handle:
        status = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT).returncode
    print(f"top-test: Verilator build {'done' if status == 0 else 'FAILED'} in {time.time() - start:.0f} s, "
          f"see {log.relative_to(ROOT) if log.is_relative_to(ROOT) else log}")
    if status != 0 or not binary.exists():
        binary.unlink(missing_ok=True)
        return None
    return binary


def slowest_first(build_dir, names):
    seconds = {}
    for name in names:
        try:
            seconds[name] = float((build_dir / "run" / name / "seconds").read_text())
        except (OSError, ValueError):
            pass
    if len(seconds) == len(names):
        return sorted(names, key=lambda name: -seconds[name])
    known = [name for name in SLOW_FIRST if name in names]
    return known + [name for name in names if name not in known]


def run_one(args, build_dir, name, module):
    test_dir = build_dir / "run" / name
    test_dir.mkdir(parents=True, exist_ok=True)
    results = test_dir / "results.xml"
    for stale in (results, test_dir / "metrics.json", test_dir / "coverage.yml"):
        stale.unlink(missing_ok=True)
    env = {
        "PYTHONPATH": os.pathsep.join([str(HERE), str(ROOT / "dv" / "model"), os.environ.get("PYTHONPATH", "")]),
        "MT_TOP_SET": args.set,
        "MT_TOP_METRICS": str(test_dir / "metrics.json"),
        "MT_TOP_COVERAGE": str(test_dir / "coverage.yml"),
    }
    runner = get_runner("verilator")
    start = time.time()
    try:
        runner.test(test_module=module, hdl_toplevel=TOP, hdl_toplevel_lang="verilog", build_dir=build_dir / "obj", test_dir=test_dir,
                    testcase=name, seed=args.seed, results_xml=str(results),
                    plusargs=[f"+verilator+rand+reset+{args.init}", f"+verilator+seed+{args.seed}",
                              "+verilator+error+limit+1000"],
                    extra_env=env, log_file=test_dir / "sim.log", timescale=("1ns", "1ps"))
    except Exception as error:
        print(f"top-test: {name} runner error {error}")
    try:
        total, failed = get_results(results)
        passed = total - failed if total else 0
        failed = failed if total else 1
    except RuntimeError:
        passed, failed = 0, 1
    # a failed assertion lets the run go on for the scoreboard, and still fails the test
    log = test_dir / "sim.log"
    assertions = [line for line in log.read_text(errors="replace").splitlines()
                  if line.startswith("[") and "%Error" in line] if log.exists() else []
    if assertions:
        print(f"top-test: {name} {len(assertions)} assertion failures, first: {assertions[0][:300]}")
        passed, failed = 0, 1
    (test_dir / "seconds").write_text(f"{time.time() - start:.0f}\n")
    verdict = "pass" if failed == 0 and passed else "FAIL"
    print(f"{verdict}: top {name} seed {args.seed} in {time.time() - start:.0f} s, see {test_dir}/sim.log",
          flush=True)
    return name, passed, failed


def merge_metrics(build_dir, names):
    merged = {}
    for name in names:
        path = build_dir / "run" / name / "metrics.json"
        if path.exists():
            merged.update(json.loads(path.read_text()))
    (build_dir / "metrics.json").write_text(json.dumps(merged, indent=1))
    for name, values in merged.items():
        print(f"top-test: {name} {values}")


def merge_coverage(build_dir, names):
    """Merges the cover points of every test and lists the bins never hit."""
    import logging

    import yaml
    from cocotb_coverage.coverage import merge_coverage as merge

    files = [str(build_dir / "run" / n / "coverage.yml") for n in names
             if (build_dir / "run" / n / "coverage.yml").exists()]
    if not files:
        return
    merged = build_dir / "coverage.yml"
    merge(logging.getLogger("coverage").info, str(merged), *files)
    data = yaml.safe_load(merged.read_text())
    missed = []
    for name, point in sorted(data.items()):
        if "bins:_hits" in point:
            missed += [f"{name} {value}" for value, hits in point["bins:_hits"].items() if not hits]
    print(f"top-test: cover bins never hit: {', '.join(missed) if missed else 'none'}")


def known_failures():
    """Tests listed with a reason in known_failures.txt report but do not fail the run."""
    path = HERE / "known_failures.txt"
    known = {}
    if path.exists():
        for line in path.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build-dir", default="build/top")
    parser.add_argument("--filelist", default="rtl/mt_top.f")
    parser.add_argument("--set", choices=("ci", "long"), default="ci")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--tests", default="")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    # -O1 on the evaluation code and -O0 on the run-once code build several times faster than the
    # default -Os and simulate no slower, because the testbench takes most of the time
    parser.add_argument("--opt", default="-O1")
    parser.add_argument("--no-build", action="store_true")
    parser.add_argument("--no-checkers", action="store_true")
    # random initial state; 0 starts every flop at zero, for diagnosis only
    parser.add_argument("--init", type=int, choices=(0, 2), default=2)
    parser.add_argument("--result", default="")
    args = parser.parse_args()

    build_dir = (ROOT / args.build_dir).resolve()
    build_dir.mkdir(parents=True, exist_ok=True)
    modules = test_modules()
    names = [n for n in modules if (args.tests and n in args.tests.split(","))
             or (not args.tests and (args.set == "long" or n not in LONG_ONLY))]

    binary = build_dir / "obj" / TOP
    if not args.no_build:
        binary = verilator_build(args, build_dir)
    results = []
    if binary is not None and binary.exists():
        with ThreadPoolExecutor(max_workers=max(1, min(args.jobs, len(names)))) as pool:
            results = list(pool.map(lambda name: run_one(args, build_dir, name, modules[name]), slowest_first(build_dir, names)))
    else:
        results = [(name, 0, 1) for name in names]
    merge_metrics(build_dir, names)
    merge_coverage(build_dir, names)
    known = known_failures()
    for name, _, fails in results:
        if name in known:
            state = "still fails" if fails else "now passes, take it off the list"
            print(f"top-test: known failure {name} {state}: {known[name]}")
    passed = sum(r[1] for r in results)
    failed = sum(r[2] for r in results if r[0] not in known)
    if args.result:
        Path(args.result).write_text(f"{passed} {failed}\n")
    print(f"top-test: {passed} passed, {failed} failed")
    return 1 if failed or not passed else 0


if __name__ == "__main__":
    sys.exit(main())
