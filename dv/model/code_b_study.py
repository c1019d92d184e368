import argparse
import json
import sys
from concurrent.futures import ProcessPoolExecutor
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

from mtmodel.accuracy import (MODE_NAMES, REFERENCE_SCALE, TARGET_RATE, calibrate, draw_sectors,  # noqa: E402
                              fixed_failures, place_ten_percent, reference_failures, setup)
from mtmodel.params import MODE_READER0  # noqa: E402

# seeds and bracket of the reader-0 accuracy test
PROBE = list(range(10_000, 10_000 + 64 * 7, 7))
GRID = list(range(90_000, 90_000 + 400 * 7, 7))
OTHER = list(range(50_000, 50_000 + 400 * 7, 7))
LOW = 7.0
HIGH = 10.0
STEPS = 6
GAIN_TARGET = 0.3
RESAMPLES = 400


def _flags(mode, snr, seeds, model, code):
    sectors = draw_sectors(mode, snr, seeds, code=code)
    settings = setup(mode, snr)
    if model == "fixed":
        return fixed_failures(sectors, settings.registers, code)
    return reference_failures(sectors, settings, REFERENCE_SCALE[mode], code)


def failure_flags(mode, snr, seeds, model, code, workers):
    """Failure flag of every seed, in seed order, for fixed point or the reference."""
    workers = max(1, min(workers, len(seeds)))
    chunks = [seeds[i::workers] for i in range(workers)]
    with ProcessPoolExecutor(workers) as pool:
        parts = list(pool.map(_flags, [mode] * workers, [snr] * workers, chunks, [model] * workers,
                              [code] * workers))
    by_seed = {seed: flag for chunk, part in zip(chunks, parts) for seed, flag in zip(chunk, part)}
    return [bool(by_seed[seed]) for seed in seeds]


def place(mode, model, code, workers, probe=PROBE, grid=GRID, low=LOW, high=HIGH, steps=STEPS, log=print):
    """10% point of one model and code, with the grid's flags kept for resampling."""
    kept = {}

    def failed_at(snr, seeds, stage):
        flags = failure_flags(mode, snr, seeds, model, code, workers)
        if stage == "grid":
            kept[snr] = flags
        log(f"code {code}, {model}: {stage} {snr:.4f} dB, {sum(flags)} of {len(seeds)} fail")
        return sum(flags)

    bracket, rates, snr = place_ten_percent(failed_at, probe, grid, low, high, steps)
    log(f"code {code}, {model}: 10% point {snr:.4f} dB")
    return dict(code=code, model=model, mode=MODE_NAMES[mode], bracket=bracket, snr=snr,
                grid={f"{k:.3f}": v for k, v in sorted(kept.items())})


def straddle(grid):
    """The two neighbouring grid points whose rates straddle 10%, as the placement leaves them."""
    snrs = sorted(float(s) for s in grid)
    for lower, upper in zip(snrs, snrs[1:]):
        if np.mean(grid[f"{lower:.3f}"]) > TARGET_RATE >= np.mean(grid[f"{upper:.3f}"]):
            return lower, upper
    raise ValueError("no two grid points straddle 10%")


def resampled_points(result, draws):
    """The interpolated 10% point over resamples of the grid's sectors, kept together over the two points."""
    lower, upper = straddle(result["grid"])
    low_flags = np.array(result["grid"][f"{lower:.3f}"])[draws]
    high_flags = np.array(result["grid"][f"{upper:.3f}"])[draws]
    low_rate, high_rate = low_flags.mean(axis=1), high_flags.mean(axis=1)
    with np.errstate(divide="ignore", invalid="ignore"):
        points = lower + (upper - lower) * (low_rate - TARGET_RATE) / (low_rate - high_rate)
    return np.where(low_rate > high_rate, points, np.nan)


def point(args):
    result = place(MODE_READER0, args.model, args.code, args.workers)
    with open(args.out, "w") as out:
        json.dump(result, out, indent=1)
    return 0


def report_gain(results, seed=1):
    draws = np.random.default_rng(seed).integers(0, len(GRID), (RESAMPLES, len(GRID)))
    spread = {code: resampled_points(result, draws) for code, result in results.items()}
    print("code  bracket  grid (SNR: failures of 400)                       10% point    sd")
    for code, result in results.items():
        grid = ", ".join(f"{s}: {sum(f)}" for s, f in result["grid"].items())
        print(f"{code:4s}  {result['bracket']:7.4f}  {grid:48s}  {result['snr']:9.4f} {np.nanstd(spread[code]):5.3f}")
    difference = results["A"]["snr"] - results["B"]["snr"]
    paired = np.nanstd(spread["A"] - spread["B"])
    print(f"gain of code B: {difference:.3f} dB, sd {paired:.3f} dB over {RESAMPLES} paired resamples, "
          f"target at least {GAIN_TARGET} dB")
    return 0 if difference >= GAIN_TARGET else 1


def gain_report(args):
    results = {}
    for path in (args.code_a, args.code_b):
        with open(path) as lines:
            result = json.load(lines)
        results[result["code"]] = result
    if sorted(results) != ["A", "B"] or results["A"]["model"] != results["B"]["model"]:
        raise SystemExit("gain-report takes the points of one model in code A and in code B")
    return report_gain(results, args.seed)


def accuracy(args):
    result = calibrate(MODE_READER0, PROBE, GRID, OTHER, LOW, HIGH, args.workers, STEPS, code=args.code)
    print(f"code {args.code}, reader 0: reference x {result.scale} fails {result.reference_failures} and fixed "
          f"point {result.fixed_failures} of {result.sectors} at {result.snr:.4f} dB")
    return 0 if result.fixed_rate <= 0.15 else 1


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)

    command = commands.add_parser("place", help="10% point of one model and code, reader-0 mode")
    command.add_argument("--code", choices=("A", "B"), required=True)
    command.add_argument("--model", choices=("fixed", "reference"), default="fixed")
    command.add_argument("--workers", type=int, default=3)
    command.add_argument("--out", required=True, help="file for the point and the grid's flags, as JSON")
    command.set_defaults(run=point)

    command = commands.add_parser("gain-report", help="code B's gain from the points of both codes")
    command.add_argument("code_a")
    command.add_argument("code_b")
    command.add_argument("--seed", type=int, default=1, help="seed of the resamples")
    command.set_defaults(run=gain_report)

    command = commands.add_parser("accuracy", help="use case 4's rule, reader-0 mode")
    command.add_argument("--code", choices=("A", "B"), default="B")
    command.add_argument("--workers", type=int, default=3)
    command.set_defaults(run=accuracy)

    args = parser.parse_args()
    return args.run(args)


if __name__ == "__main__":
    sys.exit(main())
