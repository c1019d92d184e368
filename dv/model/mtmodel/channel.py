from dataclasses import dataclass
from typing import Optional

import numpy as np

from .code import get_code
from .params import ParamSet

SAMPLE_MIN = -32
SAMPLE_MAX = 31
PEAK_LEVEL = 24.0
DEFAULT_TARGET = (1.0, 1.2, 0.2, 0.0, 0.0)
READER1_TARGET = (1.0, 1.0, 0.3, 0.0, 0.0)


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

    def change_noise(self, snr_db=None, jitter=None):
        """New white noise level or jitter for the sectors drawn from now on."""
        if snr_db is not None:
            self.snr_db = float(snr_db)
        if jitter is not None:
            self.jitter = float(jitter)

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

    def write_sector(self, payload, code=None, thermal_asperity: Optional[ThermalAsperity] = None):
        """Samples and flags of a payload written in a code, with its codeword and dataword."""
        codeword, dataword = get_code(code or "A").encode_payload(payload)
        samples, erased = self.make_samples(codeword, thermal_asperity)
        return samples, erased, codeword, dataword


def random_payload(rng, code=None) -> bytes:
    """A payload of random bytes of the code's length (4,220 bytes in code A, 4,124 in code B)."""
    return rng.bytes(get_code(code or "A").payload_bytes)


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
    training = []
    for _ in range(training_sectors):
        bits = rng.integers(0, 2, 36864, dtype=np.uint8)
        training.append((trainer.make_samples(bits)[0], bits))
    return _fit(training, channel.integer_taps)


def _fit(training, taps):
    e0s, e1s, e2s, sets_all = [], [], [], []
    for samples, bits in training:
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


def _scales(variance, llr_step):
    # lc = llr * 2 var * oscale / 2^(dshift + oshift), and oscale / 8 widens
    # one lsb of about llr_step by a quarter, with the a-priori shift one lower
    total = int(np.clip(np.round(np.log2(max(2.0 * variance * llr_step, 1.0))), 0, 22))
    dshift = min(total, 1)
    oshift = min(total - dshift + 3, 15)
    ashift = min(max(total - dshift - 1, 0), 7)
    return dshift, ashift, oshift


def pick_registers(channel: ChannelModel, llr_step=0.5, offset=2, pass_cap=6, iter_cap=40,
                   budget=10, fit: Optional[PredictorFit] = None):
    fit = fit or fit_predictors(channel)
    dshift, ashift, oshift = _scales(fit.residual_variance, llr_step)
    oscale = 10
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


class TwoReaderChannel:
    """Two readers over one track: own targets and electronic noise, partly shared transition jitter."""

    def __init__(self, target=DEFAULT_TARGET, target1=None, snr_db=20.0, snr1_db=None, jitter=0.0,
                 correlation=0.5, interference=(0.0, 0.0), seed=0):
        self.readers = [ChannelModel(target, snr_db, jitter),
                        ChannelModel(DEFAULT_TARGET if target1 is None else target1,
                                     snr_db if snr1_db is None else snr1_db, jitter)]
        if not 0.0 <= correlation <= 1.0:
            raise ValueError("the jitter correlation lies in [0, 1]")
        self.jitter = float(jitter)
        self.correlation = float(correlation)
        self.interference = tuple(float(g) for g in interference)
        if len(self.interference) != 2:
            raise ValueError("one interference gain a reader")
        self.seed = seed
        self.rng = np.random.default_rng(seed)

    @property
    def snr_db(self):
        return self.readers[0].snr_db

    def change_noise(self, snr_db=None, snr1_db=None, jitter=None, correlation=None):
        """New noise for the sectors drawn from now on, reader 1's SNR following reader 0's unless given."""
        if snr_db is not None:
            self.readers[0].change_noise(snr_db=snr_db)
            self.readers[1].change_noise(snr_db=snr_db if snr1_db is None else snr1_db)
        elif snr1_db is not None:
            self.readers[1].change_noise(snr_db=snr1_db)
        if jitter is not None:
            self.jitter = float(jitter)
            for reader in self.readers:
                reader.change_noise(jitter=jitter)
        if correlation is not None:
            if not 0.0 <= correlation <= 1.0:
                raise ValueError("the jitter correlation lies in [0, 1]")
            self.correlation = float(correlation)

    def noiseless(self, bits):
        return [reader.noiseless(bits) for reader in self.readers]

    def _jitter_noise(self, reader, bits, shifts):
        symbols = 1.0 - 2.0 * np.asarray(bits, dtype=float)
        transitions = np.diff(symbols, prepend=symbols[0]) / 2.0
        return -2.0 * np.convolve(transitions * shifts, reader.taps)[:len(symbols)]

    def analog(self, bits):
        n = len(bits)
        common = self.rng.normal(0.0, self.jitter, n) if self.jitter > 0 else None
        neighbour = self.rng.integers(0, 2, n, dtype=np.uint8) if any(self.interference) else None
        signals = []
        for index, reader in enumerate(self.readers):
            signal = reader.noiseless(bits) + self.rng.normal(0.0, reader.sigma, n)
            if common is not None:
                # the medium's share of the jitter is seen by both readers, the rest by one
                own = self.rng.normal(0.0, self.jitter, n)
                shifts = np.sqrt(self.correlation) * common + np.sqrt(1.0 - self.correlation) * own
                signal = signal + self._jitter_noise(reader, bits, shifts)
            if neighbour is not None and self.interference[index]:
                signal = signal + self.interference[index] * reader.noiseless(neighbour)
            signals.append(signal)
        return signals

    def make_samples(self, bits, thermal_asperity: Optional[ThermalAsperity] = None, reader=0):
        """Samples and flags of both readers, with an optional asperity on one of them."""
        out = []
        for index, signal in enumerate(self.analog(bits)):
            erased = np.zeros(len(signal), dtype=bool)
            if thermal_asperity is not None and index == reader:
                first = max(thermal_asperity.first, 0)
                last = min(thermal_asperity.first + thermal_asperity.length, len(signal))
                signal[first:last] += thermal_asperity.amplitude
                if thermal_asperity.flagged:
                    erased[first:last] = True
            out.append((np.clip(np.round(signal), SAMPLE_MIN, SAMPLE_MAX).astype(np.int64), erased))
        return out[0][0], out[0][1], out[1][0], out[1][1]

    def write_sector(self, payload, code=None, thermal_asperity: Optional[ThermalAsperity] = None, reader=0):
        """Samples and flags of both readers for a payload written in a code, then its codeword and dataword."""
        codeword, dataword = get_code(code or "A").encode_payload(payload)
        return self.make_samples(codeword, thermal_asperity, reader) + (codeword, dataword)


def fit_two_reader_predictors(channel: TwoReaderChannel, training_sectors=2, seed=12345):
    rng = np.random.default_rng(seed)
    r0, r1 = channel.readers
    trainer = TwoReaderChannel(r0.target, r1.target, r0.snr_db, r1.snr_db, channel.jitter, channel.correlation,
                               channel.interference, seed + 1)
    training = ([], [])
    for _ in range(training_sectors):
        bits = rng.integers(0, 2, 36864, dtype=np.uint8)
        samples0, _, samples1, _ = trainer.make_samples(bits)
        training[0].append((samples0, bits))
        training[1].append((samples1, bits))
    return _fit(training[0], r0.integer_taps), _fit(training[1], r1.integer_taps)


def pick_two_reader_registers(channel: TwoReaderChannel, mode=2, llr_step=0.5, offset=2, pass_cap=6,
                              iter_cap=40, budget=10, fits=None):
    fit0, fit1 = fits or fit_two_reader_predictors(channel)
    variance0, variance1 = fit0.residual_variance, fit1.residual_variance

    # reader 1's shift weighs its metric against reader 0's by the ratio of the noise variances
    if mode == 1:
        dshift1, ashift, oshift = _scales(variance1, llr_step)
        dshift = int(np.clip(dshift1 + np.round(np.log2(variance0 / variance1)), 0, 7))
    else:
        dshift, ashift, oshift = _scales(variance0, llr_step)
        dshift1 = int(np.clip(dshift + np.round(np.log2(variance1 / variance0)), 0, 7))
    return ParamSet(
        taps=fit0.taps,
        np=fit0.quantized,
        dshift=dshift,
        ashift=ashift,
        oshift=oshift,
        oscale=10,
        offset=offset,
        pass_cap=pass_cap,
        iter_cap=iter_cap,
        budget=budget,
        mode=mode,
        taps1=fit1.taps,
        np1=fit1.quantized,
        dshift1=dshift1,
    )
