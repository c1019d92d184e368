import os

import numpy as np
import pytest

from mtmodel import code_tables, float_ref
from mtmodel.accuracy import (FIRMWARE, REFERENCE_SCALE, Setup, calibrate, draw_sectors, fixed_failures,
                              hybrid_failures, reference_failures, setup)
from mtmodel.channel import ChannelModel, TwoReaderChannel, fit_predictors, fit_two_reader_predictors
from mtmodel.code import code_b, default_code
from mtmodel.detector import detect_debug
from mtmodel.float_ref import FloatDetectorParams, float_branch_metrics, float_decode, float_detect, float_sectors
from mtmodel.params import MODE_JOINT, MODE_READER0, ParamSet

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


def _layered_sum_product(parity_check, llr, iterations, layer_order=code_tables.LAYER_ORDER):
    # one message an edge, layers of the base matrix in the code's layer order
    checks = parity_check.check
    bits = parity_check.bit
    messages = np.zeros(len(checks))
    posterior = np.array(llr, dtype=float)
    for _ in range(iterations):
        for row in layer_order:
            edges = np.flatnonzero(checks // 256 == row)
            q = posterior[bits[edges]] - messages[edges]
            log_t = np.log(np.tanh(np.abs(q) / 2.0))
            total = np.bincount(checks[edges], weights=log_t, minlength=parity_check.checks)[checks[edges]]
            parity = np.bincount(checks[edges], weights=(q < 0), minlength=parity_check.checks)[checks[edges]]
            magnitude = 2.0 * np.arctanh(np.exp(total - log_t))
            negative = (parity - (q < 0)) % 2 == 1
            messages[edges] = np.where(negative, -magnitude, magnitude)
            posterior[bits[edges]] = q + messages[edges]
    return posterior


def test_float_decoder_is_layered_sum_product(parity_check):
    code = default_code()
    rng = np.random.default_rng(62)
    codeword, _ = code.encode_payload(rng.bytes(4220))
    sigma = 0.9
    llr = 2.0 * ((1.0 - 2.0 * codeword) + rng.normal(0, sigma, N)) / sigma ** 2
    for iterations in (1, 2):
        result = float_decode(llr, iterations, code)
        assert not result.converged
        expected = _layered_sum_product(parity_check, llr, iterations)
        assert np.allclose(result.posterior, expected, rtol=1e-9, atol=1e-9)
        assert np.allclose(result.extrinsic, np.clip(expected - llr, -60.0, 60.0), rtol=1e-9, atol=1e-9)


def test_float_decoder_clean_codeword():
    code = default_code()
    rng = np.random.default_rng(63)
    codeword, _ = code.encode_payload(rng.bytes(4220))
    llr = 8.0 * (1.0 - 2.0 * codeword)
    result = float_decode(llr, 10, code)
    assert result.converged and result.iterations == 0
    assert np.array_equal(result.hard, codeword)

    # weak wrong signs on a few bits are corrected by the checks
    flipped = rng.choice(N, 40, replace=False)
    llr[flipped] = -0.5 * llr[flipped]
    result = float_decode(llr, 10, code)
    assert result.converged and result.iterations >= 1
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


def _workers():
    return int(os.environ.get("MT_MODEL_WORKERS", "4"))


@pytest.mark.slow
def test_accuracy_against_float_reference():
    probe = list(range(10_000, 10_000 + 64 * 7, 7))
    grid = list(range(90_000, 90_000 + 400 * 7, 7))
    other = list(range(50_000, 50_000 + 400 * 7, 7))
    result = calibrate(MODE_READER0, probe, grid, other, 7.0, 10.0, _workers())
    print(f"reader 0: reference x {result.scale} fails {result.reference_rate:.4f} and fixed point "
          f"{result.fixed_rate:.4f} at {result.snr:.4f} dB")
    assert 0.05 <= result.reference_rate <= 0.15, "calibration missed the 10% point of the reference"
    assert result.reference_failures <= result.fixed_failures, "the reference fails more sectors than fixed point"
    assert result.fixed_rate <= 0.15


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


def test_fixed_point_scale_maps_the_reference_onto_lc():
    rng = np.random.default_rng(64)
    bits = rng.integers(0, 2, N, dtype=np.uint8)
    samples, erased = ChannelModel(snr_db=6.0, seed=65).make_samples(bits)
    p = ParamSet(taps=[10, 12, 2, 0, 0], np=[[0, 0]] * 8, dshift=0, ashift=0, oshift=9, oscale=10)
    lc = detect_debug(samples, erased, np.zeros(N, dtype=np.int64), p)["lc"]

    fp = FloatDetectorParams(np.array(p.taps, dtype=float), np.zeros((8, 2)), np.full(8, 40.0))
    scale = Setup(MODE_READER0, 8.0, (), p, (fp,)).fixed_point_scale
    assert scale == pytest.approx(80.0 * 10 / 512)
    reference = scale * float_detect(samples, erased, np.zeros(N), fp, log_map=False, windows=True)[0]
    inside = np.abs(lc) < 31
    assert inside.mean() > 0.5
    assert np.all(np.abs(reference[inside] - lc[inside]) <= 0.5 + 1e-9)


def test_reference_scale_reaches_the_decoder(monkeypatch):
    code = default_code()
    settings = setup(MODE_READER0, 12.0)
    sectors = draw_sectors(MODE_READER0, 12.0, [66], code=code)
    seen = []
    decode = float_ref.float_decode

    def recording(lc, budget, code=None):
        seen.append(np.array(lc))
        return decode(lc, budget, code)

    monkeypatch.setattr(float_ref, "float_decode", recording)
    assert reference_failures(sectors, settings, 0.6, code) == [False]
    detected = float_detect(sectors.samples, sectors.erased, np.zeros((1, N)), settings.reference[0], log_map=False,
                            windows=True)[0]
    assert len(seen) == 1
    assert np.allclose(seen[0], 0.6 * detected)


def test_reference_decodes_both_modes():
    code = default_code()
    for mode, snr in ((MODE_READER0, 12.0), (MODE_JOINT, 9.0)):
        settings = setup(mode, snr)
        sectors = draw_sectors(mode, snr, [67, 74], code=code)
        assert reference_failures(sectors, settings, REFERENCE_SCALE[mode], code) == [False, False]
        assert hybrid_failures(sectors, settings, code) == [False, False]


def test_accuracy_setup():
    reader0 = setup(MODE_READER0, 8.0)
    assert len(reader0.reference) == 1
    joint = setup(MODE_JOINT, 5.5)
    assert len(joint.reference) == 2
    for settings in (reader0, joint):
        assert settings.registers.mode == settings.mode
        assert settings.registers.offset == FIRMWARE[settings.mode]["offset"]
        assert settings.registers.oscale == FIRMWARE[settings.mode]["oscale"]
        assert settings.registers.budget == FIRMWARE[settings.mode]["budget"]
        for fit, fp in zip(settings.fits, settings.reference):
            # one noise variance a reader
            assert np.allclose(fp.variances, np.mean(fit.variances))
            assert np.array_equal(fp.coefficients, fit.coefficients)
    fp = joint.reference[0]
    p = joint.registers
    assert joint.fixed_point_scale == pytest.approx(2.0 * fp.variances[0] * p.oscale / 2.0 ** (p.dshift + p.oshift))


# code B

class _ChecksB:
    def __init__(self):
        base = np.array(code_tables.BASE_B)
        rows, cols = np.nonzero(base >= 0)
        lanes = np.arange(256)
        self.check = (rows[:, None] * 256 + lanes[None, :]).ravel()
        self.bit = (cols[:, None] * 256 + (lanes[None, :] + base[rows, cols][:, None]) % 256).ravel()
        self.checks = base.shape[0] * 256


def test_code_b_float_decoder():
    rng = np.random.default_rng(301)
    codeword, _ = code_b().encode_payload(rng.bytes(4124))
    sigma = 0.45
    llr = 2.0 * ((1.0 - 2.0 * codeword) + rng.normal(0, sigma, N)) / sigma ** 2
    assert ((llr < 0) != codeword).sum() > 100
    for offset in (None, 0.5):
        result = float_decode(llr, 20, code_b(), offset=offset)
        assert result.converged and result.iterations >= 1
        assert np.array_equal(result.hard, codeword)


def test_code_b_float_decoder_is_layered_sum_product():
    rng = np.random.default_rng(302)
    codeword, _ = code_b().encode_payload(rng.bytes(4124))
    sigma = 0.9
    llr = 2.0 * ((1.0 - 2.0 * codeword) + rng.normal(0, sigma, N)) / sigma ** 2
    checks = _ChecksB()
    for iterations in (1, 2):
        result = float_decode(llr, iterations, "B")
        assert not result.converged
        assert len(result.messages) == 15
        expected = _layered_sum_product(checks, llr, iterations, code_tables.LAYER_ORDER_B)
        assert np.allclose(result.posterior, expected, rtol=1e-9, atol=1e-9)


def test_code_b_float_sector_round_trip():
    rng = np.random.default_rng(303)
    channel = ChannelModel(snr_db=14.0, jitter=JITTER, seed=304)
    fp = FloatDetectorParams.from_fit(fit_predictors(channel, training_sectors=1))
    samples, erased, _, dataword = channel.write_sector(rng.bytes(4124), "B")
    for log_map in (True, False):
        result = float_sectors(samples, erased, fp, log_map=log_map, code=code_b())[0]
        assert result.good and result.converged
        assert result.dataword == dataword and len(result.dataword) == 4128


def test_code_b_accuracy_sectors():
    sectors = draw_sectors(MODE_READER0, 12.0, [7, 8], code=code_b())
    assert all(len(d) == 4128 and code_b().check_dataword(d) for d in sectors.datawords)
    settings = setup(MODE_READER0, 12.0)
    assert fixed_failures(sectors, settings.registers, code_b()) == [False, False]
    assert reference_failures(sectors, settings, REFERENCE_SCALE[MODE_READER0], code_b()) == [False, False]
    assert fixed_failures(sectors, settings.registers) == [True, True]
