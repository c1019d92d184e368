import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

from mtmodel.accuracy import CORRELATION, MODE_NAMES, REFERENCE_SCALE, draw_sectors, setup  # noqa: E402
from mtmodel.code import Z, default_code  # noqa: E402
from mtmodel.float_ref import _sum_product_magnitudes, float_channel_metrics, float_detect_cached  # noqa: E402
from mtmodel.params import MODE_JOINT, MODE_READER0  # noqa: E402

MODES = {"reader0": MODE_READER0, "joint": MODE_JOINT}


def main():
    parser = argparse.ArgumentParser(
        description="mean distance of sum-product's check messages below min1 and min2, by min2 - min1")
    parser.add_argument("--mode", choices=MODES, required=True)
    parser.add_argument("--snr", type=float, required=True)
    parser.add_argument("--count", type=int, default=16)
    parser.add_argument("--first-seed", type=int, required=True)
    parser.add_argument("--iterations", type=int, default=6)
    parser.add_argument("--below", type=float, default=3.0, help="checks whose min1 is below this are counted")
    parser.add_argument("--step", type=float, default=0.25)
    parser.add_argument("--bins", type=int, default=13)
    args = parser.parse_args()

    mode = MODES[args.mode]
    code = default_code()
    seeds = list(range(args.first_seed, args.first_seed + 7 * args.count, 7))
    sectors = draw_sectors(mode, args.snr, seeds, CORRELATION, code)
    base = setup(mode, args.snr)
    reader1 = (sectors.samples1, sectors.erased1, base.reference[1]) if mode == MODE_JOINT else ()
    channel = float_channel_metrics(sectors.samples, sectors.erased, base.reference[0], *reader1)
    x = REFERENCE_SCALE[mode] * float_detect_cached(channel, np.zeros((len(seeds), channel.shape[1])),
                                                    log_map=False, windows=True)

    count = np.zeros(args.bins)
    others = np.zeros(args.bins)
    first_edge = np.zeros(args.bins)
    lanes = np.arange(Z)

    # layered sum-product on pass 1's input, as in the reference
    for sector in range(len(seeds)):
        posterior = x[sector].copy()
        messages = [np.zeros((len(code.column_order[r]), Z)) for r in range(len(code.column_order))]
        for _ in range(args.iterations):
            for row in code.layer_order:
                index = code.row_bits[row]
                q = posterior[index] - messages[row]
                magnitude = _sum_product_magnitudes(q)
                m = np.abs(q)
                first = np.argmin(m, axis=0)
                lowest = np.partition(m, 1, axis=0)
                at_first = np.arange(m.shape[0])[:, None] == first[None, :]
                below_min1 = np.where(at_first, 0.0, lowest[0][None, :] - magnitude).sum(axis=0) / (m.shape[0] - 1)
                below_min2 = lowest[1] - magnitude[first, lanes]

                counted = lowest[0] < args.below
                bin_of = np.minimum((lowest[1] - lowest[0]) // args.step, args.bins - 1).astype(int)[counted]
                np.add.at(count, bin_of, 1)
                np.add.at(others, bin_of, below_min1[counted])
                np.add.at(first_edge, bin_of, below_min2[counted])

                negative = q < 0
                sign = np.bitwise_xor.reduce(negative, axis=0, keepdims=True) ^ negative
                messages[row] = np.where(sign, -magnitude, magnitude)
                posterior[index] = q + messages[row]

    print(f"{MODE_NAMES[mode]} mode, {args.snr:.3f} dB, {len(seeds)} sectors from seed {seeds[0]}, "
          f"{args.iterations} iterations, checks with min1 below {args.below}")
    print("min2 - min1     checks  min1 - R (other edges)  min2 - R (min1 edge)")
    for b in range(args.bins):
        if count[b]:
            label = f"{b * args.step:.2f}" + (" and up" if b == args.bins - 1 else f" to {(b + 1) * args.step:.2f}")
            print(f"{label:14s} {int(count[b]):8d}  {others[b] / count[b]:22.3f}  {first_edge[b] / count[b]:20.3f}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
