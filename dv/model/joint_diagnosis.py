import argparse
import json
import sys
from concurrent.futures import ProcessPoolExecutor
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

from mtmodel.channel import READER1_TARGET, TwoReaderChannel, fit_two_reader_predictors  # noqa: E402
from mtmodel.channel import pick_two_reader_registers  # noqa: E402
from mtmodel.code import PAYLOAD_BYTES, default_code  # noqa: E402
from mtmodel.float_ref import FloatDetectorParams, float_sectors  # noqa: E402
from mtmodel.params import MODE_JOINT  # noqa: E402
from mtmodel.sector import GOOD, run_sector  # noqa: E402

JITTER = 0.05

# name: per-set variances, log-MAP, scale of the detector's LLRs
VARIANTS = {
    "float": (True, True, 1.0),
    "float-scale-0.75": (True, True, 0.75),
    "float-scale-0.5": (True, True, 0.5),
    "float-one-variance": (False, True, 1.0),
    "float-max-log": (True, False, 1.0),
    "float-one-variance-max-log": (False, False, 1.0),
    "float-one-variance-max-log-scale-0.75": (False, False, 0.75),
}


def draw_sectors(snr, seeds, correlation, code):
    """Sectors as the joint accuracy test draws them."""
    sectors = []
    for seed in seeds:
        rng = np.random.default_rng(seed)
        codeword, dataword = code.encode_payload(rng.bytes(PAYLOAD_BYTES))
        channel = TwoReaderChannel(target1=READER1_TARGET, snr_db=snr, jitter=JITTER, correlation=correlation,
                                   seed=seed + 1)
        sectors.append((channel.make_samples(codeword), dataword))
    return sectors


def sector_batch(snr, seeds, correlation, variants, windows):
    """Failure flags of every sector for each variant and for fixed point in joint mode."""
    code = default_code()
    reference = TwoReaderChannel(target1=READER1_TARGET, snr_db=snr, jitter=JITTER, correlation=correlation,
                                 seed=1000)
    fits = fit_two_reader_predictors(reference)
    sectors = draw_sectors(snr, seeds, correlation, code)
    stacked = [np.array([s[0][i] for s in sectors]) for i in range(4)]
    datawords = [s[1] for s in sectors]

    failed = {}
    for name in variants:
        if name == "fixed":
            p = pick_two_reader_registers(reference, mode=MODE_JOINT, fits=fits)
            flags = []
            for (samples0, erased0, samples1, erased1), dataword in sectors:
                result = run_sector(samples0, erased0, p, code=code, keep_debug=False, samples1=samples1,
                                    erased1=erased1)
                flags.append(result.status != GOOD or result.dataword != dataword)
            failed[name] = flags
            continue
        per_set, log_map, scale = VARIANTS[name]
        fp0, fp1 = (FloatDetectorParams.from_fit(fit, per_set_variance=per_set) for fit in fits)
        results = float_sectors(stacked[0], stacked[1], fp0, log_map=log_map, code=code, samples1=stacked[2],
                                erased1=stacked[3], fp1=fp1, llr_scale=scale, windows=windows)
        failed[name] = [not (r.good and r.dataword == d) for r, d in zip(results, datawords)]
    return seeds, failed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--snr", type=float, default=5.44)
    parser.add_argument("--count", type=int, default=200)
    parser.add_argument("--first-seed", type=int, default=80_000)
    parser.add_argument("--correlation", type=float, default=0.5)
    parser.add_argument("--variants", default="fixed," + ",".join(VARIANTS),
                        help="comma-separated, from fixed and " + ", ".join(VARIANTS))
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--windows", action="store_true", help="run the float detector in the window schedule")
    parser.add_argument("--flags", help="file for the failed seeds of every variant, as JSON")
    args = parser.parse_args()

    variants = args.variants.split(",")
    for name in variants:
        if name != "fixed" and name not in VARIANTS:
            parser.error(f"unknown variant {name}")
    seeds = list(range(args.first_seed, args.first_seed + 7 * args.count, 7))
    chunks = [seeds[i::args.jobs] for i in range(args.jobs)]
    failed = {name: {} for name in variants}
    with ProcessPoolExecutor(args.jobs) as pool:
        for chunk, flags in pool.map(sector_batch, [args.snr] * args.jobs, chunks, [args.correlation] * args.jobs,
                                     [variants] * args.jobs, [args.windows] * args.jobs):
            for name in variants:
                failed[name].update(zip(chunk, flags[name]))

    schedule = "windows" if args.windows else "whole-sector recursions"
    print(f"{args.count} sectors at {args.snr:.3f} dB, jitter correlation {args.correlation}, {schedule}, "
          f"seeds {seeds[0]} to {seeds[-1]} in steps of 7")
    base = variants[0]
    print(f"{'variant':38s} fails   rate  only_this  only_{base}")
    for name in variants:
        mine = np.array([failed[name][s] for s in seeds])
        theirs = np.array([failed[base][s] for s in seeds])
        print(f"{name:38s} {mine.sum():5d}  {mine.mean():.3f}  {np.sum(mine & ~theirs):9d}  "
              f"{np.sum(theirs & ~mine):9d}")
    if args.flags:
        with open(args.flags, "w") as out:
            json.dump({name: [s for s in seeds if failed[name][s]] for name in variants}, out, indent=1)
    return 0


if __name__ == "__main__":
    sys.exit(main())
