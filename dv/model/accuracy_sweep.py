import argparse
import json
import sys
from concurrent.futures import ProcessPoolExecutor
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

from mtmodel.accuracy import (CORRELATION, MODE_NAMES, draw_sectors, fixed_failures, hybrid_failures,  # noqa: E402
                              reference_failures, setup)
from mtmodel.code import default_code  # noqa: E402
from mtmodel.params import MODE_JOINT, MODE_READER0  # noqa: E402

MODES = {"reader0": MODE_READER0, "joint": MODE_JOINT}


def parse_scale(text):
    return text if text in ("fixed-point", "hybrid") else float(text)


def parse_firmware(text):
    offset, oscale = (int(v) for v in text.split(":"))
    return offset, oscale


def sector_batch(mode, snr, seeds, correlation, scales, firmware):
    """Failure flags of every sector for each reference scale and each fixed-point OFFSET and OSCALE."""
    code = default_code()
    sectors = draw_sectors(mode, snr, seeds, correlation, code)
    failed = {}
    for offset, oscale in firmware:
        settings = setup(mode, snr, correlation, offset=offset, oscale=oscale)
        failed[f"fixed offset {offset} oscale {oscale}"] = fixed_failures(sectors, settings.registers, code)
    base = setup(mode, snr, correlation)
    for scale in scales:
        if scale == "hybrid":
            failed["reference detector, fixed decoder"] = hybrid_failures(sectors, base, code)
            continue
        value = base.fixed_point_scale if scale == "fixed-point" else scale
        failed[f"reference x {scale}"] = reference_failures(sectors, base, value, code)
    return seeds, failed, base.fixed_point_scale


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--mode", choices=MODES, default="joint")
    parser.add_argument("--snr", type=float, required=True)
    parser.add_argument("--count", type=int, default=200)
    parser.add_argument("--first-seed", type=int, required=True)
    parser.add_argument("--correlation", type=float, default=CORRELATION)
    parser.add_argument("--scales", default="",
                        help="comma-separated factors ahead of the reference's decoder, fixed-point, or hybrid for the "
                             "reference's detector ahead of the fixed-point decoder")
    parser.add_argument("--firmware", default="2:10", help="comma-separated OFFSET:OSCALE pairs of fixed point")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--flags", help="file for the failed seeds of every variant, as JSON")
    args = parser.parse_args()

    mode = MODES[args.mode]
    scales = [parse_scale(s) for s in args.scales.split(",") if s]
    firmware = [parse_firmware(f) for f in args.firmware.split(",") if f]
    seeds = list(range(args.first_seed, args.first_seed + 7 * args.count, 7))
    chunks = [seeds[i::args.jobs] for i in range(args.jobs)]
    failed = {}
    with ProcessPoolExecutor(args.jobs) as pool:
        for chunk, flags, fixed_point_scale in pool.map(sector_batch, [mode] * args.jobs, [args.snr] * args.jobs,
                                                        chunks, [args.correlation] * args.jobs,
                                                        [scales] * args.jobs, [firmware] * args.jobs):
            for name, values in flags.items():
                failed.setdefault(name, {}).update(zip(chunk, values))

    print(f"{MODE_NAMES[mode]} mode, {args.count} sectors at {args.snr:.3f} dB, seeds {seeds[0]} to {seeds[-1]} "
          f"in steps of 7, fixed-point scale {fixed_point_scale:.4f}")
    names = list(failed)
    base = names[0]
    print(f"{'variant':32s} fails   rate  only_this  only_first")
    for name in names:
        mine = np.array([failed[name][s] for s in seeds])
        theirs = np.array([failed[base][s] for s in seeds])
        print(f"{name:32s} {mine.sum():5d}  {mine.mean():.3f}  {np.sum(mine & ~theirs):9d}  "
              f"{np.sum(theirs & ~mine):10d}")
    if args.flags:
        with open(args.flags, "w") as out:
            json.dump({name: [s for s in seeds if failed[name][s]] for name in names}, out, indent=1)
    return 0


if __name__ == "__main__":
    sys.exit(main())
