import copy

import numpy as np

from mtmodel.channel import (READER1_TARGET, ChannelModel, ThermalAsperity, TwoReaderChannel, fit_two_reader_predictors,
                             pick_registers, pick_two_reader_registers)
from mtmodel.code import INFO_COLS, Z, bytes_from_bits, default_code
from mtmodel.decoder import decode
from mtmodel.detector import detect
from mtmodel.params import EW_READER_MASKS, MODE_JOINT
from mtmodel.sector import apply_erasure_windows, run_sector
from mtmodel.tlm import (CODE_A, INFO_BLOCKS_OF, PAYLOAD_OF, SAMPLES_PER_BEAT, SECTOR_BEATS, load_code_b, pack_beats,
                         unpack_beats)
from stream import SectorItem
from stream_sweep import CORRELATION

# reader 1's lanes on s_axis_tdata and its erasure flags on s_axis_tuser
READER1_DATA_LSB = 48
READER1_FLAGS_LSB = 9
BEAT_DATA_MASK = (1 << READER1_DATA_LSB) - 1
BEAT_FLAGS_MASK = 0xFF

# EW_READERS codes of one window
EW_BOTH = 0
EW_READER0 = 1
EW_READER1 = 2

GOOD = "good"
MISCORRECTED = "miscorrected"
NOISE = "noise"
NOISELESS = "noiseless"


def join_readers(reader0, reader1):
    """Beats of both readers, as s_axis_tdata and s_axis_tuser without the start bit."""
    data = [d0 | d1 << READER1_DATA_LSB for d0, d1 in zip(reader0[0], reader1[0])]
    flags = [f0 | f1 << READER1_FLAGS_LSB for f0, f1 in zip(reader0[1], reader1[1])]
    return data, flags


def split_readers(data, flags):
    """The beats of each reader, the inverse of join_readers."""
    reader0 = ([d & BEAT_DATA_MASK for d in data], [f & BEAT_FLAGS_MASK for f in flags])
    reader1 = ([d >> READER1_DATA_LSB & BEAT_DATA_MASK for d in data],
               [f >> READER1_FLAGS_LSB & BEAT_FLAGS_MASK for f in flags])
    return reader0, reader1


class Stimulus:
    """Sectors from the channel model, framed as the disk formatter sends them."""

    def __init__(self, seed, snr_db=12.0, jitter=0.0):
        self.rng = np.random.default_rng(seed)
        self.code = default_code()
        self.channel = ChannelModel(snr_db=snr_db, jitter=jitter, seed=seed)
        self.params = pick_registers(self.channel)
        self.channels = {snr_db: self.channel}
        self.seed = seed
        # reader 1's junk has its own generator, so reader 0 gets the draws of a one-reader stimulus
        self.junk = np.random.default_rng([seed, 1])

    def code_of(self, code):
        """The model's code object of a code field's value."""
        if code == CODE_A:
            return self.code
        if getattr(self, "code_b", None) is None:
            self.code_b = load_code_b()
        return self.code_b

    def channel_at(self, snr_db):
        """A channel with the same target at another SNR, for hard sectors among easy ones."""
        if snr_db is None:
            return self.channel
        if snr_db not in self.channels:
            self.channels[snr_db] = ChannelModel(snr_db=snr_db, jitter=self.channel.jitter,
                                                 seed=self.seed + len(self.channels))
        return self.channels[snr_db]

    def bits(self, kind, code=CODE_A):
        if kind == MISCORRECTED:
            # a codeword whose stored CRC is wrong, so a clean decode fails the CRC
            info = self.rng.integers(0, 2, INFO_BLOCKS_OF[code] * Z, dtype=np.uint8)
            return self.code_of(code).encode_bits(info)
        payload = self.rng.integers(0, 256, PAYLOAD_OF[code], dtype=np.uint8).tobytes()
        return self.code_of(code).encode_payload(payload)[0]

    def samples(self, kind=GOOD, snr_db=None, asperity=None, code=CODE_A):
        if kind == NOISE:
            samples = self.rng.integers(-32, 32, SECTOR_BEATS * 8)
            return samples, np.zeros(len(samples), dtype=bool)
        bits = self.bits(kind, code)
        if kind == NOISELESS:
            samples = np.clip(np.round(self.channel.noiseless(bits)), -32, 31).astype(np.int64)
            return samples, np.zeros(len(samples), dtype=bool)
        return self.channel_at(snr_db).make_samples(bits, asperity)

    def sector(self, tag, kind=GOOD, beats=SECTOR_BEATS, start=True, last_at=None, label=None, snr_db=None,
               asperity=None, code=CODE_A):
        """One sector of either code; beats and last_at give short, long or unterminated framing."""
        samples, erased = self.samples(kind, snr_db, asperity, code)
        data, flags = pack_beats(samples, erased)
        while len(data) < beats:
            data.append(int(self.rng.integers(0, 1 << 48)))
            flags.append(0)
        data, flags = data[:beats], flags[:beats]
        if last_at is None:
            last_at = beats - 1
        data, flags = join_readers((data, flags), self.junk_beats(len(data)))
        return SectorItem("sector", tag, data, flags, start, last_at, label or kind)

    def junk_beats(self, count):
        """Random samples and erasure flags for the lanes of a reader that the mode leaves out."""
        data = [int(value) for value in self.junk.integers(0, 1 << READER1_DATA_LSB, count, dtype=np.int64)]
        flags = [int(value) for value in self.junk.integers(0, 1 << 8, count)]
        return data, flags

    def asperity_sector(self, tag, first, length=2000, label="asperity", code=CODE_A):
        """A sector with an unflagged thermal asperity, which only an erasure window can mark."""
        return self.sector(tag, label=label, asperity=ThermalAsperity(first, length, flagged=False), code=code)

    def striped_erasures(self, tag, lanes, stretches, amplitude=28, label="striped erasures"):
        """A sector whose samples in the given lanes of each beat are hit inside the stretches and flagged."""
        samples, _ = self.samples(GOOD)
        erased = self.stripe(lanes, stretches, len(samples))
        samples = np.where(erased, np.clip(samples + amplitude, -32, 31), samples)
        data, flags = join_readers(pack_beats(samples, erased), self.junk_beats(SECTOR_BEATS))
        return SectorItem("sector", tag, data, flags, True, len(data) - 1, label)

    @staticmethod
    def stripe(lanes, stretches, length):
        index = np.arange(length)
        inside = np.zeros(length, dtype=bool)
        for first, last in stretches:
            inside |= (index >= first) & (index <= last)
        return inside & np.isin(index % SAMPLES_PER_BEAT, lanes)

    def unterminated(self, tag, beats, kind=GOOD):
        return self.sector(tag, kind, beats, last_at=-1, label="unterminated")

    def capped_params(self, pass_cap, iter_cap, budget, base=None):
        """The channel's set, or another, with other caps."""
        params = copy.deepcopy(base or self.params)
        params.pass_cap = pass_cap
        params.iter_cap = iter_cap
        params.budget = budget
        return params

    def fast_fail_params(self):
        """The channel's set with caps of one pass and one iteration."""
        return self.capped_params(1, 1, 1)


def reader_regs(params):
    """The eight registers of a set's reader-1 block."""
    return params.reader1_regs()


def hit(samples, erased, first, length, flagged, amplitude=28):
    """A thermal asperity on one reader's samples, flagged or not."""
    samples, erased = samples.copy(), erased.copy()
    samples[first:first + length] = np.clip(samples[first:first + length] + amplitude, -32, 31)
    if flagged:
        erased[first:first + length] = True
    return samples, erased


class JointStimulus(Stimulus):
    """Sectors from the two-reader channel; a reader named in junk gets random lanes and flags instead."""

    def __init__(self, seed, snr_db=9.0, jitter=0.0):
        self.rng = np.random.default_rng(seed)
        self.code = default_code()
        self.channel = self.two_readers(snr_db, jitter, seed)
        self.fits = fit_two_reader_predictors(self.channel)
        self.params = self.fitted(MODE_JOINT)
        self.channels = {snr_db: self.channel}
        self.seed = seed
        self.junk = np.random.default_rng([seed, 1])

    @staticmethod
    def two_readers(snr_db, jitter, seed):
        return TwoReaderChannel(target1=READER1_TARGET, snr_db=snr_db, jitter=jitter, correlation=CORRELATION,
                                seed=seed)

    def fitted(self, mode):
        """The set fitted to both readers of the channel, with its scales chosen for the mode."""
        return pick_two_reader_registers(self.channel, mode=mode, fits=self.fits)

    def channel_at(self, snr_db):
        if snr_db is None:
            return self.channel
        if snr_db not in self.channels:
            self.channels[snr_db] = self.two_readers(snr_db, self.channel.jitter, self.seed + len(self.channels))
        return self.channels[snr_db]

    def readers(self, snr_db=None, code=CODE_A):
        samples0, erased0, samples1, erased1 = self.channel_at(snr_db).make_samples(self.bits(GOOD, code))
        return [[samples0, erased0], [samples1, erased1]]

    def sector(self, tag, snr_db=None, junk=(), flagged=(), asperity=(), label="joint", code=CODE_A):
        """flagged and asperity list (reader, first sample, length) of flagged and unflagged hits."""
        readers = self.readers(snr_db, code)
        for hits, is_flagged in ((flagged, True), (asperity, False)):
            for reader, first, length in hits:
                readers[reader] = list(hit(*readers[reader], first, length, is_flagged))
        beats = [self.junk_beats(SECTOR_BEATS) if reader in junk else pack_beats(*readers[reader])
                 for reader in range(2)]
        data, flags = join_readers(*beats)
        return SectorItem("sector", tag, data, flags, True, len(data) - 1, label)

    @staticmethod
    def with_mode(params, mode):
        changed = copy.deepcopy(params)
        changed.mode = mode
        return changed

    @staticmethod
    def retargeted(params):
        """Another target for both readers, near enough that the sector still decodes with it."""
        changed = copy.deepcopy(params)
        changed.taps = [params.taps[0], params.taps[1] + 2, params.taps[2] + 1, 1, 0]
        changed.taps1 = [params.taps1[0] + 1, params.taps1[1], params.taps1[2] + 2, 0, 1]
        return changed

    @staticmethod
    def streams(item, windows=()):
        """Samples and flags of both readers, each with the windows that erase it."""
        masks = [(first, last, EW_READER_MASKS[code]) for first, last, code in windows]
        (data0, flags0), (data1, flags1) = split_readers(item.data, item.flags)
        samples0, erased0 = unpack_beats(data0, flags0)
        samples1, erased1 = unpack_beats(data1, flags1)
        return (samples0, apply_erasure_windows(erased0, masks, 0),
                samples1, apply_erasure_windows(erased1, masks, 1))

    def result(self, item, params, windows=(), code=CODE_A):
        """The model's result for a sector of either code, windows as (first, last, EW_READERS code)."""
        samples0, erased0, samples1, erased1 = self.streams(item, windows)
        return run_sector(samples0, erased0, params.for_code(code), code=self.code_of(code), keep_debug=False,
                          samples1=samples1, erased1=erased1)

    def later_passes_matter(self, item, first, later):
        """True when a sector whose passes after the first run with the later set gives another result."""
        samples0, erased0, samples1, erased1 = self.streams(item)
        outcomes = []
        for params in (first, later):
            apriori = np.zeros(len(samples0), dtype=np.int64)
            used = 0
            for pass_number in range(1, first.pass_limit + 1):
                p = first if pass_number == 1 else params
                lc = detect(samples0, erased0, apriori, p, samples1, erased1)
                remaining = p.iter_limit - used
                final = pass_number == p.pass_limit or p.budget_limit >= remaining
                result = decode(lc, min(p.budget_limit, remaining), final, p.offset, self.code)
                used += result.iterations
                if result.converged or final:
                    outcomes.append((result.converged, result.crc_ok, pass_number, used,
                                     bytes_from_bits(result.hard[:INFO_COLS * Z])))
                    break
                apriori = result.extrinsic
        return outcomes[0] != outcomes[1]
