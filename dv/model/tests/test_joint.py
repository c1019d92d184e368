import os
from concurrent.futures import ProcessPoolExecutor

import numpy as np
import pytest

from mtmodel.accuracy import calibrate
from mtmodel.channel import DEFAULT_TARGET, TwoReaderChannel, fit_two_reader_predictors, pick_two_reader_registers
from mtmodel.code import default_code
from mtmodel.params import MODE_JOINT, MODE_READER0
from mtmodel.sector import GOOD, run_sector

TARGET_RATE = 0.10
STEP = 0.25

# equal readers with white noise only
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


def _sector_batch(snr, seeds, channel, modes):
    """Fixed-point failures of each mode."""
    code = default_code()
    reference = TwoReaderChannel(snr_db=snr, seed=1000, **channel)
    fits = fit_two_reader_predictors(reference)
    sectors = _sectors(snr, seeds, channel, code)
    fixed_fail = []
    for mode in modes:
        p = pick_two_reader_registers(reference, mode=mode, fits=fits)
        fails = 0
        for (samples0, erased0, samples1, erased1), dataword in sectors:
            result = run_sector(samples0, erased0, p, keep_debug=False, samples1=samples1, erased1=erased1)
            if result.status != GOOD or result.dataword != dataword:
                fails += 1
        fixed_fail.append(fails)
    return fixed_fail


def _failures(snr, seeds, channel, modes):
    workers = _workers()
    chunks = [seeds[i::workers] for i in range(workers)]
    with ProcessPoolExecutor(workers) as pool:
        results = list(pool.map(_sector_batch, [snr] * workers, chunks, [channel] * workers, [modes] * workers))
    return [sum(r[i] for r in results) for i in range(len(modes))]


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


@pytest.mark.slow
def test_joint_accuracy_against_float_reference():
    probe = list(range(20_000, 20_000 + 64 * 7, 7))
    grid = list(range(40_000, 40_000 + 400 * 7, 7))
    other = list(range(60_000, 60_000 + 400 * 7, 7))
    result = calibrate(MODE_JOINT, probe, grid, other, 5.0, 5.8, _workers(), steps=4)
    print(f"joint: reference x {result.scale} fails {result.reference_rate:.4f} and fixed point "
          f"{result.fixed_rate:.4f} at {result.snr:.4f} dB")
    assert 0.05 <= result.reference_rate <= 0.15, "calibration missed the 10% point of the reference"
    assert result.reference_failures <= result.fixed_failures, "the reference fails more sectors than fixed point"
    assert result.fixed_rate <= 0.15


@pytest.mark.slow
def test_joint_gain_over_one_reader():
    probe = list(range(30_000, 30_000 + 64 * 7, 7))
    seeds = list(range(70_000, 70_000 + 400 * 7, 7))
    points = {}
    for mode in (MODE_READER0, MODE_JOINT):
        def fails_at(snr, sectors, mode=mode):
            return _failures(snr, sectors, GAIN_CHANNEL, (mode,))[0]

        start = _bisect(fails_at, 0.0, 12.0, probe, steps=5)
        print(f"mode {mode}: probe puts the 10% point at {start:.2f} dB")
        points[mode], _ = _grid_point(fails_at, start, seeds)
        print(f"mode {mode}: 10% sector failures reached at {points[mode]:.2f} dB per reader")
    gain = points[MODE_READER0] - points[MODE_JOINT]
    print(f"joint gain {gain:.2f} dB")
    assert gain >= 2.0
