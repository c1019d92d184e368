import os
import sys
import xml.etree.ElementTree as ET
from pathlib import Path

from cocotb_tools.runner import get_runner

ROOT = Path(__file__).resolve().parents[4]
HERE = Path(__file__).resolve().parent


def main():
    build = Path(os.environ.get("DEC_BUILD", ROOT / "build" / "dec"))
    seed = os.environ.get("RANDOM_SEED", "1")
    sources = [ROOT / line for line in (ROOT / "rtl" / "mt_dec.f").read_text().split()
               if not line.startswith("+")]
    sources += [ROOT / "dv" / "checkers" / name for name in (
        "mt_chan_chk.sv", "mt_eb_chk.sv", "mt_eb_bind.sv", "mt_dec_chk.sv")]
    # DEC_MACROS=1 builds the memories as the platform's macros, with the
    # project's models, whose read data is defined only in the cycle after a read
    macros = os.environ.get("DEC_MACROS", "0") == "1"
    defines = {}
    if macros:
        models = ROOT / "dv" / "tests" / "unit" / "common" / "macro_models.f"
        sources += [ROOT / line for line in models.read_text().split() if not line.startswith("+")]
        defines["MT_USE_MACROS"] = 1

    runner = get_runner("verilator")
    runner.build(
        sources=sources,
        includes=[ROOT / "rtl" / "include"],
        defines=defines,
        hdl_toplevel="mt_dec",
        build_dir=build / "sim",
        build_args=["--assert", "--x-initial", "unique", "--x-assign", "unique", "-Wno-fatal",
                    "-Wno-lint", "-Wno-style", "-j", "4"],
        timescale=("1ns", "1ps"),
    )
    results = build / "results.xml"
    if results.exists():
        results.unlink()
    # the runner passes its own path on, so the model and this folder go in front
    sys.path[:0] = [str(ROOT / "dv" / "model"), str(HERE)]
    env = {}
    runner.test(
        test_module="test_mt_dec",
        hdl_toplevel="mt_dec",
        build_dir=build / "sim",
        test_dir=build,
        results_xml=str(results),
        seed=seed,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
        extra_env=env,
        testcase=sys.argv[1:] or None,
    )

    # a missing or empty results file counts as a failure
    passed = failed = 0
    if results.exists():
        for case in ET.parse(results).getroot().iter("testcase"):
            if case.find("failure") is not None or case.find("error") is not None:
                failed += 1
            else:
                passed += 1
    if passed + failed == 0:
        failed = 1
    (build / "cocotb.result").write_text(f"{passed} {failed}\n")
    print(f"mt_dec: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
