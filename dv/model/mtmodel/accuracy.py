from concurrent.futures import ProcessPoolExecutor
from dataclasses import dataclass, replace
from typing import Optional

import numpy as np

from .channel import (READER1_TARGET, ChannelModel, TwoReaderChannel, fit_predictors, fit_two_reader_predictors,
                      pick_registers, pick_two_reader_registers)
from .code import N, Z, get_code
from .decoder import LLR_MAX, POST_MAX, CheckState, DecodeResult, decode
from .detector import _bit, backward, forward, reader_metric, soft_output
from .float_ref import FloatDecodeResult, FloatDetectorParams, float_detect, float_sectors
from .params import MODE_JOINT, MODE_READER0
from .sector import FAILED, GOOD, MISCORRECTED

JITTER = 0.05
CORRELATION = 0.5
FIT_SEED = 1000

# scale ahead of the reference's decoder, chosen by accuracy_sweep.py
REFERENCE_SCALE = {MODE_READER0: 0.8, MODE_JOINT: 0.8}

# fixed-point OFFSET and OSCALE, chosen by the same sweep, and the budget that both models take
FIRMWARE = {MODE_READER0: dict(offset=2, oscale=12, budget=7), MODE_JOINT: dict(offset=2, oscale=12, budget=7)}

MODE_NAMES = {MODE_READER0: "reader 0", MODE_JOINT: "joint"}


@dataclass
class Setup:
    """What the reference and fixed point take from the channel at one SNR, drawn from sectors of their own."""
    mode: int
    snr: float
    fits: tuple
    registers: object
    reference: tuple

    @property
    def fixed_point_scale(self):
        """Factor from the reference's LLR to the fixed point's channel LLR, as a real number."""
        p = self.registers
        return 2.0 * self.reference[0].variances[0] * p.oscale / 2.0 ** (p.dshift + p.oshift)


def setup(mode, snr, correlation=CORRELATION, offset=None, oscale=None):
    firmware = dict(FIRMWARE[mode])
    if offset is not None:
        firmware["offset"] = offset
    if oscale is not None:
        firmware["oscale"] = oscale
    if mode == MODE_READER0:
        channel = ChannelModel(snr_db=snr, jitter=JITTER, seed=FIT_SEED)
        fits = (fit_predictors(channel),)
        registers = pick_registers(channel, fit=fits[0])
    elif mode == MODE_JOINT:
        channel = TwoReaderChannel(target1=READER1_TARGET, snr_db=snr, jitter=JITTER, correlation=correlation,
                                   seed=FIT_SEED)
        fits = fit_two_reader_predictors(channel)
        registers = pick_two_reader_registers(channel, mode=MODE_JOINT, fits=fits)
    else:
        raise ValueError(f"no accuracy setup for reader mode {mode}")

    # one noise variance a reader, the mean of the fit's set variances
    reference = tuple(FloatDetectorParams.from_fit(fit, per_set_variance=False) for fit in fits)
    return Setup(mode, snr, fits, replace(registers, **firmware), reference)


@dataclass
class Sectors:
    samples: np.ndarray
    erased: np.ndarray
    samples1: Optional[np.ndarray]
    erased1: Optional[np.ndarray]
    datawords: list

    def __len__(self):
        return len(self.datawords)


def draw_sectors(mode, snr, seeds, correlation=CORRELATION, code=None):
    code = get_code(code or "A")
    streams = ([], [], [], [])
    datawords = []
    for seed in seeds:
        rng = np.random.default_rng(seed)
        codeword, dataword = code.encode_payload(rng.bytes(code.payload_bytes))
        if mode == MODE_READER0:
            samples = ChannelModel(snr_db=snr, jitter=JITTER, seed=seed + 1).make_samples(codeword)
        else:
            channel = TwoReaderChannel(target1=READER1_TARGET, snr_db=snr, jitter=JITTER, correlation=correlation,
                                       seed=seed + 1)
            samples = channel.make_samples(codeword)
        for stream, value in zip(streams, samples):
            stream.append(value)
        datawords.append(dataword)
    if mode == MODE_READER0:
        return Sectors(np.array(streams[0]), np.array(streams[1]), None, None, datawords)
    return Sectors(*(np.array(stream) for stream in streams), datawords)


def reference_failures(sectors: Sectors, settings: Setup, scale, code=None):
    """Failure flags of the floating-point reference with its decoder's input multiplied by scale."""
    reader1 = {}
    if settings.mode == MODE_JOINT:
        reader1 = dict(samples1=sectors.samples1, erased1=sectors.erased1, fp1=settings.reference[1])
    # the reference runs the turbo loop of fixed point, caps and budget included
    p = settings.registers
    results = float_sectors(sectors.samples, sectors.erased, settings.reference[0], pass_cap=p.pass_limit,
                            iter_cap=p.iter_limit, budget=p.budget_limit, log_map=False, code=code,
                            llr_scale=scale, windows=True, **reader1)
    return [not (r.good and r.dataword == d) for r, d in zip(results, sectors.datawords)]


def hybrid_failures(sectors: Sectors, settings: Setup, code=None):
    """Failure flags of the reference's detector feeding the fixed-point decoder through the fixed-point scale."""
    code = get_code(code or "A")
    p = settings.registers
    scale = settings.fixed_point_scale
    reader1 = {}
    flags = []
    for index, dataword in enumerate(sectors.datawords):
        if settings.mode == MODE_JOINT:
            reader1 = dict(samples1=sectors.samples1[index], erased1=sectors.erased1[index],
                           fp1=settings.reference[1])
        apriori = np.zeros(N)
        used = 0
        for pass_number in range(1, p.pass_limit + 1):
            llr = float_detect(sectors.samples[index], sectors.erased[index], apriori, settings.reference[0],
                               log_map=False, windows=True, **reader1)[0]
            lc = np.clip(np.round(scale * llr), -LLR_MAX, LLR_MAX).astype(np.int64)
            remaining = p.iter_limit - used
            final = pass_number == p.pass_limit or p.budget_limit >= remaining
            result = decode(lc, min(p.budget_limit, remaining), final, p.offset, code)
            used += result.iterations
            if result.converged or final:
                good = result.converged and result.crc_ok
                flags.append(not (good and code.dataword(result.hard) == dataword))
                break
            apriori = result.extrinsic / scale
    return flags


def fixed_failures(sectors: Sectors, registers, code=None):
    code = get_code(code or "A")
    flags = []
    for index, dataword in enumerate(sectors.datawords):
        status, word, _, _ = fixed_sector(fixed_channel_metrics(sectors, index, registers), registers, code)
        flags.append(status != GOOD or word != dataword)
    return flags


TARGET_RATE = 0.10
GRID_STEP = 0.025


def _batch(mode, snr, seeds, scale, fixed_too, correlation, code="A"):
    code = get_code(code)
    sectors = draw_sectors(mode, snr, seeds, correlation, code)
    settings = setup(mode, snr, correlation)
    reference = sum(reference_failures(sectors, settings, scale, code)) if scale is not None else None
    fixed = sum(fixed_failures(sectors, settings.registers, code)) if fixed_too else None
    return reference, fixed


def failures(mode, snr, seeds, workers, scale=None, fixed_too=False, correlation=CORRELATION, code="A"):
    """Sector failures of the reference (with scale given) and of fixed point (with fixed_too) at one SNR.

    code is the name of the code ("A" or "B"), which goes to the worker processes.
    """
    workers = max(1, min(workers, len(seeds)))
    chunks = [seeds[i::workers] for i in range(workers)]
    with ProcessPoolExecutor(workers) as pool:
        results = list(pool.map(_batch, [mode] * workers, [snr] * workers, chunks, [scale] * workers,
                                [fixed_too] * workers, [correlation] * workers, [code] * workers))
    reference = sum(r[0] for r in results) if scale is not None else None
    fixed = sum(r[1] for r in results) if fixed_too else None
    return reference, fixed


@dataclass
class Calibration:
    mode: int
    scale: float
    bracket: float
    grid: dict
    snr: float
    sectors: int
    reference_failures: int
    fixed_failures: int

    @property
    def reference_rate(self):
        return self.reference_failures / self.sectors

    @property
    def fixed_rate(self):
        return self.fixed_failures / self.sectors


def place_ten_percent(failed_at, probe, grid_seeds, low, high, steps=6):
    """A model's 10% point, placed as the calibration places the reference's.

    failed_at(snr, seeds, stage) gives the failures of the model on the seeds at snr, with stage "bracket" or
    "grid". Returns the bracket, the grid's failure rates by SNR and the interpolated point.
    """
    # coarse bracket by bisection on the probe sectors
    for _ in range(steps):
        middle = (low + high) / 2
        if failed_at(middle, probe, "bracket") / len(probe) > TARGET_RATE:
            low = middle
        else:
            high = middle
    bracket = (low + high) / 2

    rates = {}

    def rate_at(snr):
        key = round(snr, 6)
        if key not in rates:
            rates[key] = failed_at(key, grid_seeds, "grid") / len(grid_seeds)
        return rates[key]

    # two neighbouring grid points that straddle 10%, interpolated linearly
    lower = round(bracket / GRID_STEP) * GRID_STEP
    while rate_at(lower) <= TARGET_RATE:
        lower -= GRID_STEP
    while rate_at(lower + GRID_STEP) > TARGET_RATE:
        lower += GRID_STEP
    upper = lower + GRID_STEP
    low_rate, high_rate = rate_at(lower), rate_at(upper)
    snr = round(lower + (upper - lower) * (low_rate - TARGET_RATE) / (low_rate - high_rate), 4)
    return bracket, dict(sorted(rates.items())), snr


def calibrate(mode, probe, grid_seeds, other_seeds, low, high, workers, steps=6, scale=None, log=print,
              code="A"):
    """The reference's 10% point, then both models on other sectors at that point."""
    scale = REFERENCE_SCALE[mode] if scale is None else scale
    name = MODE_NAMES[mode]

    def failed_at(snr, seeds, stage):
        failed, _ = failures(mode, snr, seeds, workers, scale=scale, code=code)
        where = f"{snr:.4f}" if stage == "bracket" else f"{snr:.3f}"
        log(f"{name}: {stage} {where} dB, reference fails {failed} of {len(seeds)}")
        return failed

    bracket, rates, snr = place_ten_percent(failed_at, probe, grid_seeds, low, high, steps)
    reference, fixed = failures(mode, snr, other_seeds, workers, scale=scale, fixed_too=True, code=code)
    log(f"{name}: {snr:.4f} dB on {len(other_seeds)} other sectors, reference fails {reference}, "
        f"fixed point {fixed}")
    return Calibration(mode, scale, bracket, rates, snr, len(other_seeds), reference, fixed)


class QuantizedDecoder:
    """The model's decoder behind the reference's detector.

    The reference's decoder input x is rounded to channel LLRs of lsb steps a unit and saturated to 6 bits, and
    the extrinsic values go back in the reference's own units.
    """

    def __init__(self, lsb, offset, code=None, decoder=None):
        self.lsb = lsb
        self.offset = offset
        self.code = get_code(code or "A")
        self.decoder = decoder or decode

    def __call__(self, x, budget, final):
        lc = np.clip(np.floor(self.lsb * x + 0.5), -LLR_MAX, LLR_MAX).astype(np.int64)
        result = self.decoder(lc, budget, final, self.offset, self.code)
        extrinsic = None if result.extrinsic is None else result.extrinsic / self.lsb
        return FloatDecodeResult(result.converged, result.iterations, result.posterior, result.hard, extrinsic)


def fixed_channel_metrics(sectors: Sectors, index, registers):
    """D of the selected readers for one sector, which every pass shares."""
    streams = [(sectors.samples, sectors.erased), (sectors.samples1, sectors.erased1)]
    d = np.zeros((N, 32), dtype=np.int64)
    for reader in registers.readers_used:
        samples, erased = streams[reader]
        taps, coefs, dshift = registers.reader(reader)
        d += reader_metric(samples[index], erased[index], taps, coefs, dshift)
    return d


def fixed_sector(d, registers, code=None, decoder=None, pass_offsets=None):
    """run_sector on cached metrics, with decoder(lc, budget, final, offset, code) standing in for decode."""
    code = get_code(code or "A")
    decoder = decoder or decode
    p = registers.for_code(code)
    apriori = np.zeros(N, dtype=np.int64)
    used = 0
    if getattr(decoder, "keep", False):
        decoder.kept = None
    for pass_number in range(1, p.pass_limit + 1):
        offset = p.offset if pass_offsets is None else pass_offsets[min(pass_number, len(pass_offsets)) - 1]
        a = apriori * (1 << p.ashift)
        gamma = d + np.outer(a, _bit)
        _, _, lc = soft_output(forward(gamma), gamma, backward(gamma), a, p.oshift, p.oscale)
        remaining = p.iter_limit - used
        final = pass_number == p.pass_limit or p.budget_limit >= remaining
        result = decoder(lc, min(p.budget_limit, remaining), final, offset, code)
        used += result.iterations
        if result.converged or final:
            dataword = code.dataword(result.hard)
            status = (GOOD if result.crc_ok else MISCORRECTED) if result.converged else FAILED
            return status, dataword, pass_number, used
        apriori = result.extrinsic
    raise AssertionError("the last pass is always final")


class CandidateDecoder:
    """decode with the candidate changes, equal to decode at the defaults.

    late_offset takes over from OFFSET at iteration switch of an invocation. escale scales the extrinsic values
    by escale / 8 with rounding before their saturation. hold_offset rebuilds R_old with the offset of the visit
    that wrote it rather than the current one. close_offset replaces OFFSET in the messages built from min1
    where min2 - min1 is at most gap, and second_offset, when given, replaces it in those built from min2.
    """

    def __init__(self, late_offset=None, switch=None, escale=8, hold_offset=False, keep=False, close_offset=None,
                 gap=0, second_offset=None):
        self.late_offset = late_offset
        self.switch = switch
        self.escale = escale
        self.hold_offset = hold_offset
        self.keep = keep
        self.kept = None
        self.close_offset = close_offset
        self.gap = gap
        self.second_offset = second_offset

    def messages(self, state, offset):
        if self.close_offset is None and self.second_offset is None:
            return state.messages(offset)
        degree = state.signs.shape[0]
        if not state.visited:
            return np.zeros((degree, Z), dtype=np.int64)
        near = offset if self.close_offset is None else np.where(state.min2 - state.min1 <= self.gap,
                                                                  self.close_offset, offset)
        far = offset if self.second_offset is None else self.second_offset
        at_first = np.arange(degree)[:, None] == state.index[None, :]
        mag = np.where(at_first, np.maximum(state.min2 - far, 0)[None, :], np.maximum(state.min1 - near, 0)[None, :])
        negative = state.parity[None, :] ^ state.signs
        return np.where(negative, -mag, mag)

    def offset_at(self, iteration, offset):
        if self.late_offset is None or iteration < self.switch:
            return offset
        return self.late_offset

    def __call__(self, lc, budget, final, offset, code=None):
        code = get_code(code or "A")
        lc = np.asarray(lc).astype(np.int64)
        posterior = lc.copy()
        states = [CheckState(len(code.column_order[r])) for r in range(len(code.column_order))]
        written_with = [offset] * len(states)

        # a kept check state adds its messages to the posteriors, which start from Lc alone otherwise
        if self.keep and self.kept is not None:
            states, written_with = self.kept
            for row, state in enumerate(states):
                np.add.at(posterior, code.row_bits[row], self.messages(state, written_with[row]))
            posterior = np.clip(posterior, -POST_MAX, POST_MAX)
        self.kept = (states, written_with)
        converged = False
        counted = budget

        for iteration in range(1, budget + 1):
            now = self.offset_at(iteration, offset)
            satisfied = True
            changed = False
            for row in code.layer_order:
                index = code.row_bits[row]
                state = states[row]
                read = posterior[index]
                if np.bitwise_xor.reduce(read < 0, axis=0).any():
                    satisfied = False

                old = written_with[row] if self.hold_offset else now
                q = np.clip(read - self.messages(state, old), -POST_MAX, POST_MAX)
                state.update(q)
                written = np.clip(q + self.messages(state, now), -POST_MAX, POST_MAX)
                written_with[row] = now
                if not changed and np.any((written < 0) != (read < 0)):
                    changed = True
                posterior[index] = written

            if satisfied and not changed:
                converged = True
                counted = iteration - 1
                break

        hard = (posterior < 0).astype(np.uint8)
        unsat = 0 if converged else None
        if not converged and final:
            unsat = code.unsatisfied(hard)
            converged = unsat == 0

        if converged or final:
            extrinsic = None
            crc_ok = code.check_dataword(code.dataword(hard))
        else:
            difference = posterior - lc
            if self.escale != 8:
                difference = (difference * self.escale + 4) >> 3
            extrinsic = np.clip(difference, -LLR_MAX, LLR_MAX)
            crc_ok = None
        return DecodeResult(converged=converged, iterations=counted, unsat=unsat, posterior=posterior, hard=hard,
                            extrinsic=extrinsic, crc_ok=crc_ok)
