import os
import sys
import xml.etree.ElementTree as ET
from pathlib import Path

import cocotb_tools.runner
from cocotb_tools.runner import Verilator, VerilatorControlFile

ROOT = Path(__file__).resolve().parents[4]
HERE = Path(__file__).resolve().parent


class TopPublicVerilator(Verilator):
    """Only the top-level ports are public, which keeps the model small."""

    def _build_command(self):
        commands = super()._build_command()
        commands[0] = [("--public-depth" if arg == "--public-flat-rw" else arg)
                       for arg in commands[0]]
        index = commands[0].index("--public-depth")
        commands[0].insert(index + 1, "1")
        return commands


def main():
    jobs = int(os.environ.get("DET_JOBS", os.cpu_count() or 1))
    cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = jobs
    build = Path(os.environ.get("DET_BUILD", ROOT / "build" / "det"))
    seed = os.environ.get("RANDOM_SEED", "1")
    # The platform's macro models stand in for the RAMs, as on the chip, and
    # give undefined read data wherever the platform promises none.
    sources = []
    defines = {}
    for models in ("macro_models.f",):
        for line in (ROOT / "dv" / "tests" / "unit" / "common" / models).read_text().split():
            if line.startswith("+define+"):
                defines[line[len("+define+"):]] = 1
            else:
                sources.append(ROOT / line)
    sources += [ROOT / line for line in (ROOT / "rtl" / "mt_det.f").read_text().split()
                if not line.startswith("+")]
    sources += [ROOT / "dv" / "checkers" / name for name in (
        "mt_chan_chk.sv", "mt_eb_chk.sv", "mt_eb_bind.sv", "mt_det_chk.sv", "mt_det_engine_chk.sv",
        "mt_det_fetch_chk.sv", "mt_det_bind.sv")]
    sources.append(HERE / "tb_mt_det.sv")

    runner = TopPublicVerilator()
    runner.build(
        sources=[VerilatorControlFile(HERE / "mt_det.vlt")] + sources,
        includes=[ROOT / "rtl" / "include"],
        hdl_toplevel="tb_mt_det",
        build_dir=build / "sim",
        defines=defines,
        build_args=["--assert", "--x-initial", "unique", "--x-assign", "unique", "-Wno-fatal",
                    "-Wno-lint", "-Wno-style", "-j", str(jobs)],
        timescale=("1ns", "1ps"),
    )
    results = build / "results.xml"
    if results.exists():
        results.unlink()
    sys.path[:0] = [str(ROOT / "dv" / "model"), str(HERE)]
    try:
        runner.test(
            test_module="test_mt_det",
            hdl_toplevel="tb_mt_det",
            build_dir=build / "sim",
            test_dir=build,
            results_xml=str(results),
            seed=seed,
            plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
            testcase=sys.argv[1:] or None,
        )
        crashed = False
    except RuntimeError as error:
        # an assertion stops the simulator, which leaves the running test unreported
        print(f"mt_det: simulation ended early: {error}")
        crashed = True

    # a missing or empty results file counts as a failure
    passed = failed = 0
    if results.exists():
        for case in ET.parse(results).getroot().iter("testcase"):
            if case.find("failure") is not None or case.find("error") is not None:
                failed += 1
            else:
                passed += 1
    if crashed or passed + failed == 0:
        failed += 1
    (build / "cocotb.result").write_text(f"{passed} {failed}\n")
    print(f"mt_det: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
