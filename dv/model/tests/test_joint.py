import os
from concurrent.futures import ProcessPoolExecutor

import numpy as np
import pytest

from mtmodel.channel import (DEFAULT_TARGET, READER1_TARGET, TwoReaderChannel, fit_two_reader_predictors,
                             pick_two_reader_registers)
from mtmodel.code import default_code
from mtmodel.float_ref import FloatDetectorParams, float_sectors
from mtmodel.params import MODE_JOINT, MODE_READER0
from mtmodel.sector import GOOD, run_sector

JITTER = 0.05
CORRELATION = 0.5
TARGET_RATE = 0.10
STEP = 0.25
FINE_STEP = 0.025

# channel of the accuracy test, and the equal readers with white noise only of the gain test
ACCURACY_CHANNEL = dict(target1=READER1_TARGET, jitter=JITTER, correlation=CORRELATION)
GAIN_CHANNEL = dict(target1=DEFAULT_TARGET, jitter=0.0)


def _workers():
    return int(os.environ.get("MT_MODEL_WORKERS", "4"))


def _sectors(snr, seeds, channel, code):
    sectors = []
    for seed in seeds:
        rng = np.random.default_rng(seed)
        codeword, dataword = code.encode_payload(rng.bytes(4220))
        sector_channel = TwoReaderChannel(snr_db=snr, seed=seed + 1, **channel)
        sectors.append((sector_channel.make_samples(codeword), dataword))
    return sectors


def _sector_batch(snr, seeds, channel, modes, float_too):
    """Float joint failures, then fixed-point failures of each mode."""
    code = default_code()
    reference = TwoReaderChannel(snr_db=snr, seed=1000, **channel)
    fits = fit_two_reader_predictors(reference)
    sectors = _sectors(snr, seeds, channel, code)

    float_fail = 0
    if float_too:
        # the detector of the specification has one weight a reader, minima in its recursions and windows
        fp0, fp1 = (FloatDetectorParams.from_fit(fit, per_set_variance=False) for fit in fits)
        stacked = [np.array([s[0][i] for s in sectors]) for i in range(4)]
        floats = float_sectors(stacked[0], stacked[1], fp0, log_map=False, samples1=stacked[2], erased1=stacked[3],
                               fp1=fp1, windows=True)
        float_fail = sum(1 for f, (_, d) in zip(floats, sectors) if not (f.good and f.dataword == d))

    fixed_fail = []
    for mode in modes:
        p = pick_two_reader_registers(reference, mode=mode, fits=fits)
        fails = 0
        for (samples0, erased0, samples1, erased1), dataword in sectors:
            result = run_sector(samples0, erased0, p, keep_debug=False, samples1=samples1, erased1=erased1)
            if result.status != GOOD or result.dataword != dataword:
                fails += 1
        fixed_fail.append(fails)
    return float_fail, fixed_fail


def _failures(snr, seeds, channel, modes=(), float_too=False):
    workers = _workers()
    chunks = [seeds[i::workers] for i in range(workers)]
    with ProcessPoolExecutor(workers) as pool:
        results = list(pool.map(_sector_batch, [snr] * workers, chunks, [channel] * workers,
                                [modes] * workers, [float_too] * workers))
    return sum(r[0] for r in results), [sum(r[1][i] for r in results) for i in range(len(modes))]


def _bisect(fails_at, low, high, probe, steps=6):
    # the snr at which the probe sectors fail 10%, failures falling with snr
    for _ in range(steps):
        middle = (low + high) / 2
        if fails_at(middle, probe) / len(probe) > TARGET_RATE:
            low = middle
        else:
            high = middle
    return (low + high) / 2


def _grid_point(fails_at, start, seeds):
    """Lowest point of the 0.25 dB grid with at most 10% failures whose lower neighbour has more."""
    rates = {}

    def rate(snr):
        if snr not in rates:
            rates[snr] = fails_at(snr, seeds) / len(seeds)
            print(f"  {snr:.2f} dB: {rates[snr]:.4f}")
        return rates[snr]

    snr = round(start / STEP) * STEP
    while rate(snr) > TARGET_RATE:
        snr += STEP
    while rate(snr - STEP) <= TARGET_RATE:
        snr -= STEP
    return snr, rates


def _straddle(rate_at, start, step):
    """Two neighbouring grid points, the lower failing more than 10% and the upper at most 10%."""
    snr = round(start / step) * step
    while rate_at(snr) <= TARGET_RATE:
        snr -= step
    while rate_at(snr + step) > TARGET_RATE:
        snr += step
    return snr, snr + step


@pytest.mark.slow
def test_joint_accuracy_against_float_reference():
    # coarse bracket on 64 sectors, then 400 sectors a point of a fine grid
    probe = list(range(20_000, 20_000 + 64 * 7, 7))
    start = _bisect(lambda s, seeds: _failures(s, seeds, ACCURACY_CHANNEL, float_too=True)[0], 4.0, 8.0, probe)
    print(f"probe puts the float reference's 10% point at {start:.3f} dB")

    grid = list(range(40_000, 40_000 + 400 * 7, 7))
    rates = {}

    def rate_at(snr):
        key = round(snr, 6)
        if key not in rates:
            rates[key] = _failures(snr, grid, ACCURACY_CHANNEL, float_too=True)[0] / len(grid)
            print(f"  {snr:.3f} dB: float reference fails {rates[key]:.4f}")
        return rates[key]

    low, high = _straddle(rate_at, start, FINE_STEP)
    low_rate, high_rate = rate_at(low), rate_at(high)
    snr = low + (high - low) * (low_rate - TARGET_RATE) / (low_rate - high_rate)
    print(f"grid puts the float reference's 10% point at {snr:.3f} dB, between {low:.3f} dB ({low_rate:.4f}) "
          f"and {high:.3f} dB ({high_rate:.4f})")

    seeds = list(range(60_000, 60_000 + 400 * 7, 7))
    float_fail, (fixed_fail,) = _failures(snr, seeds, ACCURACY_CHANNEL, (MODE_JOINT,), True)
    float_rate = float_fail / len(seeds)
    fixed_rate = fixed_fail / len(seeds)
    print(f"snr {snr:.3f} dB, 400 other sectors: float joint reference fails {float_rate:.4f}, fixed-point joint "
          f"mode fails {fixed_rate:.4f}")
    assert 0.05 <= float_rate <= 0.15, "calibration missed the 10% point of the float reference"
    assert fixed_rate <= 0.15


@pytest.mark.slow
def test_joint_gain_over_one_reader():
    probe = list(range(30_000, 30_000 + 64 * 7, 7))
    seeds = list(range(70_000, 70_000 + 400 * 7, 7))
    points = {}
    for mode in (MODE_READER0, MODE_JOINT):
        def fails_at(snr, sectors, mode=mode):
            return _failures(snr, sectors, GAIN_CHANNEL, (mode,))[1][0]

        start = _bisect(fails_at, 0.0, 12.0, probe, steps=5)
        print(f"mode {mode}: probe puts the 10% point at {start:.2f} dB")
        points[mode], _ = _grid_point(fails_at, start, seeds)
        print(f"mode {mode}: 10% sector failures reached at {points[mode]:.2f} dB per reader")
    gain = points[MODE_READER0] - points[MODE_JOINT]
    print(f"joint gain {gain:.2f} dB")
    assert gain >= 2.0
