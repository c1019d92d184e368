import argparse
import json
import sys
from collections import defaultdict

import numpy as np

TARGET = 0.10
FINE_STEP = 0.001
RESAMPLES = 400


def load(paths):
    """failure flags by variant, SNR and seed, from the lines of accuracy_breakdown.py"""
    flags = defaultdict(lambda: defaultdict(dict))
    mode = None
    codes = set()
    for path in paths:
        with open(path) as lines:
            for line in lines:
                record = json.loads(line)
                mode = record["mode"]
                codes.add(record.get("code", "A"))
                for name, values in record["flags"].items():
                    for seed, value in zip(record["seeds"], values):
                        flags[name][record["snr"]][seed] = value
    if len(codes) > 1:
        raise SystemExit("the results are of more than one code")
    return mode, codes.pop(), flags


def fit(snrs, failed, total):
    """maximum-likelihood logistic curve of the failure rate over SNR, by Newton steps"""
    x = np.asarray(snrs) - np.mean(snrs)
    k = np.asarray(failed, dtype=float)
    n = np.asarray(total, dtype=float)
    rate = np.clip(k.sum() / n.sum(), 1e-3, 1 - 1e-3)
    theta = np.array([np.log(rate / (1 - rate)), -20.0])
    design = np.stack([np.ones_like(x), x], axis=1)
    for _ in range(50):
        p = 1.0 / (1.0 + np.exp(-(design @ theta)))
        gradient = design.T @ (k - n * p)
        hessian = design.T @ (design * (n * p * (1 - p))[:, None])
        step = np.linalg.solve(hessian + 1e-9 * np.eye(2), gradient)
        theta += step
        if np.abs(step).max() < 1e-10:
            break
    return theta, np.mean(snrs)


def ten_percent_point(snrs, failed, total):
    """first point of a 0.001 dB grid over the fitted curve where the rate is at most 10%"""
    (a, b), centre = fit(snrs, failed, total)
    fine = np.arange(min(snrs) - 0.1, max(snrs) + 0.1 + FINE_STEP / 2, FINE_STEP)
    rate = 1.0 / (1.0 + np.exp(-(a + b * (fine - centre))))
    below = np.flatnonzero(rate <= TARGET)
    if b >= 0 or len(below) == 0 or below[0] == 0:
        return float("nan")
    return float(fine[below[0]])


def variant_points(flags, name, seeds):
    snrs = sorted(s for s in flags[name] if all(seed in flags[name][s] for seed in seeds))
    table = np.array([[flags[name][s][seed][0] for seed in seeds] for s in snrs], dtype=bool)
    return snrs, table


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("results", nargs="+")
    parser.add_argument("--reference", default="reference")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--base", help="variant whose failures the others are compared with, sector by sector")
    args = parser.parse_args()

    mode, code, flags = load(args.results)
    seeds = sorted(set.intersection(*(set(v) for s in flags.values() for v in s.values())))
    rng = np.random.default_rng(args.seed)
    draws = rng.integers(0, len(seeds), (RESAMPLES, len(seeds)))
    all_snrs = sorted({s for v in flags.values() for s in v})

    points = {}
    resampled = {}
    for name in flags:
        snrs, table = variant_points(flags, name, seeds)
        points[name] = ten_percent_point(snrs, table.sum(axis=1), [len(seeds)] * len(snrs)) \
            if len(snrs) > 1 else float("nan")
        resampled[name] = np.array([ten_percent_point(snrs, table[:, d].sum(axis=1), [len(seeds)] * len(snrs))
                                    for d in draws]) if len(snrs) > 1 else None

    print(f"{mode} mode, code {code}, {len(seeds)} sectors (seeds {seeds[0]} to {seeds[-1]})")
    print("variant".ljust(40) + "".join(f"{s:>8.3f}" for s in all_snrs) + "  10% point    sd  shift    sd")
    base = resampled.get(args.reference)
    for name in flags:
        row = "".join(f"{sum(flags[name][s][seed][0] for seed in seeds):>8d}"
                      if s in flags[name] and all(seed in flags[name][s] for seed in seeds) else " " * 8
                      for s in all_snrs)
        text = f"{name:40s}{row}"
        if resampled[name] is not None:
            spread = np.nanstd(resampled[name])
            text += f"  {points[name]:9.3f} {spread:5.3f}"
            if base is not None and name != args.reference:
                shift = resampled[name] - base
                text += f"  {points[name] - points[args.reference]:+.3f} {np.nanstd(shift):5.3f}"
        print(text)

    if args.base:
        print(f"sectors that fail in the variant alone and in {args.base} alone")
        for name in flags:
            pairs = []
            for s in all_snrs:
                if name != args.base and s in flags[name] and s in flags[args.base]:
                    mine = np.array([flags[name][s][seed][0] for seed in seeds])
                    theirs = np.array([flags[args.base][s][seed][0] for seed in seeds])
                    pairs.append(f"{s:.3f} dB {np.sum(mine & ~theirs)}/{np.sum(theirs & ~mine)}")
            if pairs:
                print(f"{name:40s}  " + ", ".join(pairs))
    return 0


if __name__ == "__main__":
    sys.exit(main())
