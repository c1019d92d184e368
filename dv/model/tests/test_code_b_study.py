import os
import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import code_b_study  # noqa: E402
from mtmodel.accuracy import GRID_STEP, calibrate, place_ten_percent  # noqa: E402
from mtmodel.params import MODE_READER0  # noqa: E402


def _logistic_model(centre, slope, count):
    """failed_at of a model whose sector s fails below a threshold of its own, spread logistically."""
    rng = np.random.default_rng(90)
    thresholds = centre + rng.logistic(0.0, 1.0 / slope, count)
    calls = []

    def failed_at(snr, seeds, stage):
        calls.append((stage, snr, len(seeds)))
        return int(np.sum(thresholds[:len(seeds)] > snr))

    return failed_at, thresholds, calls


def test_placement_straddles_ten_percent_and_interpolates():
    failed_at, thresholds, calls = _logistic_model(8.1, 40.0, 400)
    bracket, rates, snr = place_ten_percent(failed_at, list(range(64)), list(range(400)), 7.0, 10.0, 6)
    assert [c[0] for c in calls[:6]] == ["bracket"] * 6
    assert all(c[2] == 400 for c in calls[6:])

    # neighbouring grid points on either side of 10%, and the point on the line between them
    grid = sorted(rates)
    lower = max(s for s in grid if rates[s] > 0.10)
    upper = min(s for s in grid if rates[s] <= 0.10)
    assert upper - lower == pytest.approx(GRID_STEP)
    assert lower <= snr <= upper
    expected = lower + GRID_STEP * (rates[lower] - 0.10) / (rates[lower] - rates[upper])
    assert snr == pytest.approx(expected, abs=1e-4)

    # the true 10% point of the drawn thresholds lies within a grid step
    assert abs(snr - np.quantile(thresholds, 0.90)) < GRID_STEP


def test_placement_walks_down_from_an_optimistic_bracket():
    # every probe sector passes at the bracket's SNR, while the grid sectors fail more
    def failed_at(snr, seeds, stage):
        if stage == "bracket":
            return 0
        return round(len(seeds) * min(1.0, max(0.0, (8.0 - snr) * 2.0)))

    _, rates, snr = place_ten_percent(failed_at, list(range(64)), list(range(400)), 7.0, 10.0, 6)
    assert min(rates) < 7.96
    assert snr == pytest.approx(7.95, abs=1e-4)


def _result(code, lower_flags, upper_flags, lower=7.85, snr=None):
    upper = round(lower + GRID_STEP, 3)
    low_rate, high_rate = np.mean(lower_flags), np.mean(upper_flags)
    point = snr if snr is not None else lower + GRID_STEP * (low_rate - 0.1) / (low_rate - high_rate)
    return dict(code=code, model="fixed", bracket=lower, snr=point,
                grid={f"{lower:.3f}": list(lower_flags), f"{upper:.3f}": list(upper_flags)})


def test_resampled_points_centre_on_the_point():
    rng = np.random.default_rng(91)
    result = _result("B", rng.random(400) < 0.2, rng.random(400) < 0.05)
    draws = rng.integers(0, 400, (400, 400))
    points = code_b_study.resampled_points(result, draws)
    assert abs(np.nanmean(points) - result["snr"]) < 0.005
    assert 0.0005 < np.nanstd(points) < 0.02

    # the draw that keeps every sector gives the point itself
    assert code_b_study.resampled_points(result, np.arange(400)[None, :])[0] == pytest.approx(result["snr"])


def test_gain_report_judges_the_difference(capsys):
    rng = np.random.default_rng(92)
    lower, upper = rng.random(400) < 0.2, rng.random(400) < 0.05
    code_a = _result("A", lower, upper, lower=8.3)
    code_b = _result("B", lower, upper, lower=7.9)
    assert code_b_study.report_gain({"A": code_a, "B": code_b}) == 0
    assert "gain of code B: 0.400 dB" in capsys.readouterr().out

    code_b = _result("B", lower, upper, lower=8.05)
    assert code_b_study.report_gain({"A": code_a, "B": code_b}) == 1


def _workers():
    return int(os.environ.get("MT_MODEL_WORKERS", "4"))


@pytest.mark.slow
def test_code_b_gain():
    points = {code: code_b_study.place(MODE_READER0, "fixed", code, _workers()) for code in ("A", "B")}
    print(f"fixed point, reader 0: 10% points {points['A']['snr']:.4f} dB (code A) and {points['B']['snr']:.4f} dB "
          f"(code B)")
    assert points["A"]["snr"] - points["B"]["snr"] >= code_b_study.GAIN_TARGET


@pytest.mark.slow
def test_code_b_accuracy_against_float_reference():
    result = calibrate(MODE_READER0, code_b_study.PROBE, code_b_study.GRID, code_b_study.OTHER, code_b_study.LOW,
                       code_b_study.HIGH, _workers(), code_b_study.STEPS, code="B")
    print(f"code B, reader 0: reference x {result.scale} fails {result.reference_rate:.4f} and fixed point "
          f"{result.fixed_rate:.4f} at {result.snr:.4f} dB")
    assert 0.05 <= result.reference_rate <= 0.15, "calibration missed the 10% point of the reference"
    assert result.reference_failures <= result.fixed_failures, "the reference fails more sectors than fixed point"
    assert result.fixed_rate <= 0.15
