from dataclasses import dataclass
from typing import Optional

import numpy as np

from .params import ParamSet

SAMPLE_MIN = -32
SAMPLE_MAX = 31
PEAK_LEVEL = 24.0
DEFAULT_TARGET = (1.0, 1.2, 0.2, 0.0, 0.0)


@dataclass
class ThermalAsperity:
    first: int
    length: int
    amplitude: float = 28.0
    flagged: bool = True


class ChannelModel:
    def __init__(self, target=DEFAULT_TARGET, snr_db=20.0, jitter=0.0, seed=0, scale=None):
        self.target = np.asarray(target, dtype=float)
        if self.target.shape != (5,):
            raise ValueError("the target has five taps")
        if scale is None:
            scale = PEAK_LEVEL / np.abs(self.target).sum()
        self.scale = float(scale)
        self.snr_db = float(snr_db)
        self.jitter = float(jitter)
        self.rng = np.random.default_rng(seed)

    @property
    def taps(self):
        return self.scale * self.target

    @property
    def integer_taps(self):
        return [int(t) for t in np.clip(np.round(self.taps), -32, 31)]

    @property
    def sigma(self):
        # snr is target energy per sample over the white noise variance
        energy = float(np.sum(self.taps ** 2))
        return np.sqrt(energy / 10.0 ** (self.snr_db / 10.0))

    def noiseless(self, bits):
        symbols = 1.0 - 2.0 * np.asarray(bits, dtype=float)
        return np.convolve(symbols, self.taps)[:len(symbols)]

    def jitter_noise(self, bits):
        # first order: a transition shifted by delta adds -2 b delta times the dipulse
        symbols = 1.0 - 2.0 * np.asarray(bits, dtype=float)
        transitions = np.diff(symbols, prepend=symbols[0]) / 2.0
        shifts = self.rng.normal(0.0, self.jitter, len(symbols)) if self.jitter > 0 else 0.0
        return -2.0 * np.convolve(transitions * shifts, self.taps)[:len(symbols)]

    def analog(self, bits):
        clean = self.noiseless(bits)
        noise = self.rng.normal(0.0, self.sigma, len(clean))
        if self.jitter > 0:
            noise = noise + self.jitter_noise(bits)
        return clean + noise

    def make_samples(self, bits, thermal_asperity: Optional[ThermalAsperity] = None):
        signal = self.analog(bits)
        erased = np.zeros(len(signal), dtype=bool)
        if thermal_asperity is not None:
            first = max(thermal_asperity.first, 0)
            last = min(thermal_asperity.first + thermal_asperity.length, len(signal))
            signal[first:last] += thermal_asperity.amplitude
            if thermal_asperity.flagged:
                erased[first:last] = True
        samples = np.clip(np.round(signal), SAMPLE_MIN, SAMPLE_MAX).astype(np.int64)
        return samples, erased


def _noise_terms(samples, bits, taps):
    # e_0, e_1 and e_2 on the written path, with the taps truncated as in the detector
    x = 1 - 2 * np.asarray(bits, dtype=np.int64)
    r = np.asarray(samples, dtype=float)
    h = np.asarray(taps, dtype=float)
    n = len(x)

    def delayed(v, d):
        return np.concatenate([np.zeros(d, dtype=v.dtype), v[:n - d]])

    xd = [delayed(x, d) for d in range(5)]
    e0 = r - sum(h[i] * xd[i] for i in range(5))
    e1 = delayed(r, 1) - sum(h[i] * xd[i + 1] for i in range(4))
    e2 = delayed(r, 2) - sum(h[i] * xd[i + 2] for i in range(3))
    bits = np.asarray(bits, dtype=np.int64)
    sets = bits + 2 * delayed(bits, 1) + 4 * delayed(bits, 2)
    return e0, e1, e2, sets


@dataclass
class PredictorFit:
    taps: list
    coefficients: np.ndarray
    variances: np.ndarray
    quantized: list
    residual_variance: float


def fit_predictors(channel: ChannelModel, training_sectors=2, seed=12345):
    rng = np.random.default_rng(seed)
    trainer = ChannelModel(channel.target, channel.snr_db, channel.jitter, seed + 1, channel.scale)
    taps = channel.integer_taps
    e0s, e1s, e2s, sets_all = [], [], [], []
    for _ in range(training_sectors):
        bits = rng.integers(0, 2, 36864, dtype=np.uint8)
        samples, _ = trainer.make_samples(bits)
        e0, e1, e2, sets = _noise_terms(samples, bits, taps)
        e0s.append(e0[8:])
        e1s.append(e1[8:])
        e2s.append(e2[8:])
        sets_all.append(sets[8:])
    e0 = np.concatenate(e0s)
    e1 = np.concatenate(e1s)
    e2 = np.concatenate(e2s)
    sets = np.concatenate(sets_all)

    coefficients = np.zeros((8, 2))
    variances = np.zeros(8)
    quantized = []
    residual = np.zeros_like(e0)
    for j in range(8):
        pick = sets == j
        design = np.stack([e1[pick], e2[pick]], axis=1)
        coef, *_ = np.linalg.lstsq(design, e0[pick], rcond=None)
        coefficients[j] = coef
        variances[j] = max(np.mean((e0[pick] - design @ coef) ** 2), 1e-3)
        q = [int(v) for v in np.clip(np.round(16.0 * coef), -16, 15)]
        quantized.append(q)
        residual[pick] = e0[pick] - np.floor((q[0] * e1[pick] + q[1] * e2[pick] + 8) / 16.0)
    return PredictorFit(
        taps=taps,
        coefficients=coefficients,
        variances=variances,
        quantized=quantized,
        residual_variance=float(np.mean(residual ** 2)),
    )


def pick_registers(channel: ChannelModel, llr_step=0.5, offset=2, pass_cap=6, iter_cap=40,
                   budget=10, fit: Optional[PredictorFit] = None):
    fit = fit or fit_predictors(channel)
    variance = fit.residual_variance

    # lc = llr * 2 var * oscale / 2^(dshift + oshift), and oscale / 8 widens
    # one lsb of about llr_step by a quarter, with the a-priori shift one lower
    total = int(np.clip(np.round(np.log2(max(2.0 * variance * llr_step, 1.0))), 0, 22))
    dshift = min(total, 1)
    oshift = min(total - dshift + 3, 15)
    oscale = 10
    ashift = min(max(total - dshift - 1, 0), 7)
    return ParamSet(
        taps=fit.taps,
        np=fit.quantized,
        dshift=dshift,
        ashift=ashift,
        oshift=oshift,
        oscale=oscale,
        offset=offset,
        pass_cap=pass_cap,
        iter_cap=iter_cap,
        budget=budget,
    )
