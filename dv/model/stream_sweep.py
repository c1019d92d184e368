import argparse
import sys
from concurrent.futures import ProcessPoolExecutor
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

from mtmodel.channel import (READER1_TARGET, ChannelModel, TwoReaderChannel, pick_registers,  # noqa: E402
                             pick_two_reader_registers)
from mtmodel.code import get_code  # noqa: E402
from mtmodel.sector import STATUS_NAMES, run_sector  # noqa: E402

TEST_NAME = "StreamLineRate"
SECTORS = 24
JITTER = 0.05
CORRELATION = 0.5
MAX_AVERAGE_PASSES = 2
MAX_AVERAGE_ITERATIONS = 8


def stimulus_seed(seed=1, name=TEST_NAME):
    """Seed of the top-level test's stimulus for a simulator seed."""
    return seed * 1000 + sum(name.encode())


def stream_sectors(seed, snr_db, jitter, count, code=None):
    """The first count sectors of StreamLineRate and their parameter set, drawn as its stimulus draws them."""
    code = get_code(code or "A")
    rng = np.random.default_rng(seed)
    channel = ChannelModel(snr_db=snr_db, jitter=jitter, seed=seed)
    params = pick_registers(channel)
    sectors = []
    for _ in range(count):
        payload = rng.integers(0, 256, code.payload_bytes, dtype=np.uint8).tobytes()
        bits = code.encode_payload(payload)[0]
        sectors.append(channel.make_samples(bits))
    return sectors, params


def joint_stream_sectors(seed, snr_db, jitter, count, correlation=CORRELATION, code=None):
    """Sectors of the two-reader channel, both readers at snr_db, and a joint-mode parameter set."""
    code = get_code(code or "A")
    rng = np.random.default_rng(seed)
    channel = TwoReaderChannel(target1=READER1_TARGET, snr_db=snr_db, jitter=jitter, correlation=correlation,
                               seed=seed)
    params = pick_two_reader_registers(channel)
    sectors = []
    for _ in range(count):
        payload = rng.integers(0, 256, code.payload_bytes, dtype=np.uint8).tobytes()
        bits = code.encode_payload(payload)[0]
        sectors.append(channel.make_samples(bits))
    return sectors, params


def stream_point(seed, snr_db, jitter=JITTER, count=SECTORS, readers=1, code="A"):
    """Status, passes and iterations of every sector at one SNR."""
    code = get_code(code)
    if readers == 2:
        sectors, params = joint_stream_sectors(seed, snr_db, jitter, count, code=code)
        results = [run_sector(s0, e0, params, code=code, keep_debug=False, samples1=s1, erased1=e1)
                   for s0, e0, s1, e1 in sectors]
    else:
        sectors, params = stream_sectors(seed, snr_db, jitter, count, code)
        results = [run_sector(samples, erased, params, code=code, keep_debug=False) for samples, erased in sectors]
    return snr_db, [(result.status, result.passes, result.iterations) for result in results]


def within_load(results):
    passes = np.mean([r[1] for r in results])
    iterations = np.mean([r[2] for r in results])
    return passes <= MAX_AVERAGE_PASSES and iterations <= MAX_AVERAGE_ITERATIONS


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1, help="simulator seed of the top-level run")
    parser.add_argument("--jitter", type=float, default=JITTER)
    parser.add_argument("--count", type=int, default=SECTORS)
    parser.add_argument("--low", type=float, default=7.0)
    parser.add_argument("--high", type=float, default=11.0)
    parser.add_argument("--step", type=float, default=0.25)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--readers", type=int, choices=(1, 2), default=1,
                        help="2 runs the two-reader channel in joint mode")
    parser.add_argument("--code", choices=("A", "B"), default="A", help="code of every sector")
    parser.add_argument("--name", default=TEST_NAME, help="top-level test whose stimulus seed is used")
    args = parser.parse_args()

    seed = stimulus_seed(args.seed, args.name)
    grid = [round(args.low + i * args.step, 2) for i in range(int(round((args.high - args.low) / args.step)) + 1)]
    with ProcessPoolExecutor(args.jobs) as pool:
        points = dict(pool.map(stream_point, [seed] * len(grid), grid, [args.jitter] * len(grid),
                               [args.count] * len(grid), [args.readers] * len(grid), [args.code] * len(grid)))

    readers = "two readers in joint mode" if args.readers == 2 else "one reader"
    print(f"{args.count} sectors of code {args.code}, {readers}, stimulus seed {seed}, jitter {args.jitter}")
    print("snr_db  passes  iterations  not_good")
    for snr in grid:
        results = points[snr]
        bad = [STATUS_NAMES[r[0]] for r in results if r[0] != 0]
        print(f"{snr:6.2f}  {np.mean([r[1] for r in results]):6.3f}  {np.mean([r[2] for r in results]):10.3f}  "
              f"{len(bad)}")

    # the lowest point from which every higher point of the grid is within the load too
    chosen = None
    for snr in reversed(grid):
        if not within_load(points[snr]):
            break
        chosen = snr
    if chosen is None or chosen == grid[0]:
        print("no point of the grid bounds the load from below, widen the grid")
        return 1
    print(f"lowest SNR within {MAX_AVERAGE_PASSES} passes and {MAX_AVERAGE_ITERATIONS} iterations: {chosen:.2f} dB")
    return 0


if __name__ == "__main__":
    sys.exit(main())
