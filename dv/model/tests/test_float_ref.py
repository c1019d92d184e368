import os
from concurrent.futures import ProcessPoolExecutor

import numpy as np
import pytest

from mtmodel.channel import ChannelModel, TwoReaderChannel, fit_predictors, fit_two_reader_predictors, pick_registers
from mtmodel.code import default_code
from mtmodel.detector import detect_debug
from mtmodel.float_ref import FloatDetectorParams, float_branch_metrics, float_decode, float_detect, float_sectors
from mtmodel.params import ParamSet
from mtmodel.sector import GOOD, run_sector

N = 36864
JITTER = 0.05


def test_float_detector_signs():
    rng = np.random.default_rng(51)
    bits = rng.integers(0, 2, 4096, dtype=np.uint8)
    channel = ChannelModel(snr_db=18.0, jitter=JITTER, seed=52)
    fp = FloatDetectorParams.from_fit(fit_predictors(channel, training_sectors=1))
    samples, erased = channel.make_samples(bits)
    for log_map in (True, False):
        llr = float_detect(samples, erased, np.zeros(len(bits)), fp, log_map=log_map)[0]
        assert np.array_equal((llr < 0).astype(np.uint8), bits)


def test_float_decoder():
    code = default_code()
    rng = np.random.default_rng(53)
    codeword, _ = code.encode_payload(rng.bytes(4220))
    sigma = 0.45
    received = (1.0 - 2.0 * codeword) + rng.normal(0, sigma, N)
    llr = 2.0 * received / sigma ** 2
    assert ((llr < 0) != codeword).sum() > 100
    result = float_decode(llr, 20, code)
    assert result.converged
    assert np.array_equal(result.hard, codeword)


def test_float_sector_round_trip():
    code = default_code()
    rng = np.random.default_rng(54)
    channel = ChannelModel(snr_db=14.0, jitter=JITTER, seed=55)
    fp = FloatDetectorParams.from_fit(fit_predictors(channel, training_sectors=1))
    codeword, dataword = code.encode_payload(rng.bytes(4220))
    samples, erased = channel.make_samples(codeword)
    result = float_sectors(samples, erased, fp)[0]
    assert result.good and result.converged
    assert result.dataword == dataword


def _sector_batch(snr, seeds, fixed_too):
    code = default_code()
    channel = ChannelModel(snr_db=snr, jitter=JITTER, seed=1000)
    fit = fit_predictors(channel)
    fp = FloatDetectorParams.from_fit(fit)
    p = pick_registers(channel, fit=fit)
    samples, erased, datawords = [], [], []
    for seed in seeds:
        rng = np.random.default_rng(seed)
        codeword, dataword = code.encode_payload(rng.bytes(4220))
        sector_channel = ChannelModel(snr_db=snr, jitter=JITTER, seed=seed + 1)
        s, e = sector_channel.make_samples(codeword)
        samples.append(s)
        erased.append(e)
        datawords.append(dataword)
    floats = float_sectors(np.array(samples), np.array(erased), fp)
    float_fail = sum(1 for f, d in zip(floats, datawords) if not (f.good and f.dataword == d))
    fixed_fail = 0
    if fixed_too:
        for s, e, d in zip(samples, erased, datawords):
            result = run_sector(s, e, p)
            if result.status != GOOD or result.dataword != d:
                fixed_fail += 1
    return float_fail, fixed_fail


def _failures(snr, seeds, fixed_too, workers):
    chunks = [seeds[i::workers] for i in range(workers)]
    with ProcessPoolExecutor(workers) as pool:
        results = list(pool.map(_sector_batch, [snr] * workers, chunks, [fixed_too] * workers))
    return sum(r[0] for r in results), sum(r[1] for r in results)


@pytest.mark.slow
def test_accuracy_against_float_reference():
    workers = int(os.environ.get("MT_MODEL_WORKERS", "4"))

    # bisect the snr at which the floating-point reference fails 10%
    low, high = 6.0, 11.0
    probe = list(range(10_000, 10_000 + 64 * 7, 7))
    for _ in range(6):
        middle = (low + high) / 2
        float_fail, _ = _failures(middle, probe, False, workers)
        if float_fail / len(probe) > 0.10:
            low = middle
        else:
            high = middle
    snr = (low + high) / 2

    seeds = list(range(50_000, 50_000 + 400 * 7, 7))
    float_fail, fixed_fail = _failures(snr, seeds, True, workers)
    float_rate = float_fail / len(seeds)
    fixed_rate = fixed_fail / len(seeds)
    print(f"snr {snr:.3f} dB: float reference fails {float_rate:.3f}, fixed-point model fails {fixed_rate:.3f}")
    assert 0.05 <= float_rate <= 0.15, "calibration missed the 10% point of the float reference"
    assert fixed_rate <= 0.15


def test_float_joint_detector():
    rng = np.random.default_rng(56)
    bits = rng.integers(0, 2, 4096, dtype=np.uint8)
    channel = TwoReaderChannel(target1=(1.0, 1.0, 0.3, 0.0, 0.0), snr_db=18.0, jitter=JITTER, seed=57)
    fits = fit_two_reader_predictors(channel, training_sectors=1)
    fp0, fp1 = (FloatDetectorParams.from_fit(fit) for fit in fits)
    samples0, erased0, samples1, erased1 = channel.make_samples(bits)
    apriori = np.zeros(len(bits))
    joint = float_detect(samples0, erased0, apriori, fp0, samples1=samples1, erased1=erased1, fp1=fp1)[0]
    assert np.array_equal((joint < 0).astype(np.uint8), bits)

    # the joint metric is the sum of the readers' own metrics
    both = float_branch_metrics(samples0, erased0, apriori, fp0, samples1, erased1, fp1)
    alone0 = float_branch_metrics(samples0, erased0, apriori, fp0)
    alone1 = float_branch_metrics(samples1, erased1, apriori, fp1)
    assert np.allclose(both, alone0 + alone1)

    # reader 1 erased throughout leaves reader 0's detector
    gone = float_detect(samples0, erased0, apriori, fp0, samples1=samples1, erased1=np.ones(len(bits), bool),
                        fp1=fp1)[0]
    assert np.allclose(gone, float_detect(samples0, erased0, apriori, fp0)[0])


def test_float_joint_detector_errs_less():
    rng = np.random.default_rng(58)
    bits = rng.integers(0, 2, 8192, dtype=np.uint8)
    channel = TwoReaderChannel(snr_db=4.0, seed=59)
    fp0, fp1 = (FloatDetectorParams.from_fit(fit) for fit in fit_two_reader_predictors(channel, training_sectors=1))
    samples0, erased0, samples1, erased1 = channel.make_samples(bits)
    apriori = np.zeros(len(bits))
    alone = float_detect(samples0, erased0, apriori, fp0)[0]
    joint = float_detect(samples0, erased0, apriori, fp0, samples1=samples1, erased1=erased1, fp1=fp1)[0]
    errors_alone = np.sum((alone < 0) != bits)
    errors_joint = np.sum((joint < 0) != bits)
    assert errors_alone > 100
    assert errors_joint < 0.5 * errors_alone


def test_float_windows_follow_the_fixed_point_detector():
    rng = np.random.default_rng(60)
    bits = rng.integers(0, 2, N, dtype=np.uint8)
    channel = ChannelModel(snr_db=6.0, seed=61)
    samples, erased = channel.make_samples(bits)
    erased[5000:5100] = True
    p = ParamSet(taps=[10, 12, 2, 0, 0], np=[[0, 0]] * 8, dshift=0, ashift=0, oshift=0, oscale=1)
    lam = detect_debug(samples, erased, np.zeros(N, dtype=np.int64), p)["lambda"]

    # with no predictor and one variance of 50, the float llr is the fixed-point lambda over 100
    fp = FloatDetectorParams(np.array(p.taps, dtype=float), np.zeros((8, 2)), np.full(8, 50.0))
    windowed = float_detect(samples, erased, np.zeros(N), fp, log_map=False, windows=True)[0]
    inside = np.abs(windowed) < 59.0
    assert inside.mean() > 0.9
    assert np.allclose(100.0 * windowed[inside], lam[inside], rtol=0.0, atol=1e-6)
