import argparse
import json
import os
import subprocess
import sys
import time
import xml.etree.ElementTree as ElementTree
from pathlib import Path

import cocotb_tools.config
import find_libpython

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
TOP = "mt_top"
TEST_MODULE = "test_gls"


def read_results(path):
    """Counts of passed and failed tests; a missing or unreadable file is one failure."""
    if not path.exists():
        print(f"gls-cocotb: no results file {path}")
        return 0, 1
    try:
        root = ElementTree.parse(path).getroot()
    except ElementTree.ParseError as error:
        print(f"gls-cocotb: results file {path} cannot be read: {error}")
        return 0, 1
    passed = failed = 0
    for case in root.iter("testcase"):
        if case.find("failure") is not None or case.find("error") is not None:
            failed += 1
            for node in list(case.iter("failure")) + list(case.iter("error")):
                message = (node.get("message") or "").splitlines()
                print(f"gls-cocotb: {case.get('name')} failed: {message[0] if message else node.tag}")
        elif case.find("skipped") is not None:
            failed += 1
            print(f"gls-cocotb: {case.get('name')} was skipped")
        else:
            passed += 1
    if passed + failed == 0:
        print(f"gls-cocotb: results file {path} holds no test")
        return 0, 1
    return passed, failed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--binary", required=True)
    parser.add_argument("--test-dir", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--plusargs", default="")
    parser.add_argument("--timeout", type=int, default=4 * 3600)
    parser.add_argument("--result", default="")
    args = parser.parse_args()

    binary = Path(args.binary).resolve()
    test_dir = Path(args.test_dir).resolve()
    test_dir.mkdir(parents=True, exist_ok=True)
    results = test_dir / "results.xml"
    metrics = test_dir / "metrics.json"
    for stale in (results, metrics):
        stale.unlink(missing_ok=True)

    env = dict(os.environ)
    env.update({
        "PYTHONPATH": os.pathsep.join([str(HERE), str(ROOT / "dv" / "tests" / "top"), str(ROOT / "dv" / "model"),
                                       os.environ.get("PYTHONPATH", "")]),
        "PYGPI_PYTHON_BIN": sys.executable,
        "GPI_USERS": ";".join([find_libpython.find_libpython(), cocotb_tools.config.pygpi_entry_point()]),
        "COCOTB_TEST_MODULES": TEST_MODULE,
        "COCOTB_TOPLEVEL": TOP,
        "TOPLEVEL_LANG": "verilog",
        "COCOTB_RANDOM_SEED": str(args.seed),
        "COCOTB_RESULTS_FILE": str(results),
        "COCOTB_TRUST_INERTIAL_WRITES": "1",
        "MT_TOP_METRICS": str(metrics),
    })

    passed, failed = 0, 1
    start = time.time()
    log = test_dir / "sim.log"
    if not binary.exists():
        print(f"gls-cocotb: no simulation binary {binary}")
    else:
        command = [str(binary), *args.plusargs.split()]
        with open(log, "w") as handle:
            try:
                status = subprocess.run(command, cwd=test_dir, env=env, stdout=handle, stderr=subprocess.STDOUT,
                                        timeout=args.timeout).returncode
            except subprocess.TimeoutExpired:
                status = None
                print(f"gls-cocotb: simulation stopped after {args.timeout} s")
        passed, failed = read_results(results)
        if status != 0:
            print(f"gls-cocotb: simulation exit status {status}")
            passed, failed = 0, max(failed, 1)

    elapsed = time.time() - start
    if metrics.exists():
        for name, values in json.loads(metrics.read_text()).items():
            print(f"gls-cocotb: {name} {values}")
    elif passed:
        print("gls-cocotb: the test wrote no metrics")
        passed, failed = 0, 1
    verdict = "pass" if passed and not failed else "FAIL"
    print(f"{verdict}: gls {TEST_MODULE} seed {args.seed} in {elapsed:.0f} s, see {log}")
    if args.result:
        Path(args.result).write_text(f"{passed} {failed}\n")
    return 0 if passed and not failed else 1


if __name__ == "__main__":
    sys.exit(main())
