import numpy as np

from mtmodel.channel import ChannelModel, ThermalAsperity, pick_registers
from mtmodel.code import INFO_COLS, Z, default_code
from mtmodel.params import ParamSet
from mtmodel.tlm import SAMPLES_PER_BEAT, SECTOR_BEATS, pack_beats
from stream import SectorItem

GOOD = "good"
MISCORRECTED = "miscorrected"
NOISE = "noise"
NOISELESS = "noiseless"


class Stimulus:
    """Sectors from the channel model, framed as the disk formatter sends them."""

    def __init__(self, seed, snr_db=12.0, jitter=0.0):
        self.rng = np.random.default_rng(seed)
        self.code = default_code()
        self.channel = ChannelModel(snr_db=snr_db, jitter=jitter, seed=seed)
        self.params = pick_registers(self.channel)
        self.channels = {snr_db: self.channel}
        self.seed = seed

    def channel_at(self, snr_db):
        """A channel with the same target at another SNR, for hard sectors among easy ones."""
        if snr_db is None:
            return self.channel
        if snr_db not in self.channels:
            self.channels[snr_db] = ChannelModel(snr_db=snr_db, jitter=self.channel.jitter,
                                                 seed=self.seed + len(self.channels))
        return self.channels[snr_db]

    def bits(self, kind):
        if kind == MISCORRECTED:
            # a codeword whose stored CRC is wrong, so a clean decode fails the CRC
            info = self.rng.integers(0, 2, INFO_COLS * Z, dtype=np.uint8)
            return self.code.encode_bits(info)
        payload = self.rng.integers(0, 256, 4220, dtype=np.uint8).tobytes()
        return self.code.encode_payload(payload)[0]

    def samples(self, kind=GOOD, snr_db=None, asperity=None):
        if kind == NOISE:
            samples = self.rng.integers(-32, 32, SECTOR_BEATS * 8)
            return samples, np.zeros(len(samples), dtype=bool)
        bits = self.bits(kind)
        if kind == NOISELESS:
            samples = np.clip(np.round(self.channel.noiseless(bits)), -32, 31).astype(np.int64)
            return samples, np.zeros(len(samples), dtype=bool)
        return self.channel_at(snr_db).make_samples(bits, asperity)

    def sector(self, tag, kind=GOOD, beats=SECTOR_BEATS, start=True, last_at=None, label=None, snr_db=None,
               asperity=None):
        """One sector; beats and last_at give short, long or unterminated framing."""
        samples, erased = self.samples(kind, snr_db, asperity)
        data, flags = pack_beats(samples, erased)
        while len(data) < beats:
            data.append(int(self.rng.integers(0, 1 << 48)))
            flags.append(0)
        data, flags = data[:beats], flags[:beats]
        if last_at is None:
            last_at = beats - 1
        return SectorItem("sector", tag, data, flags, start, last_at, label or kind)

    def asperity_sector(self, tag, first, length=2000, label="asperity"):
        """A sector with an unflagged thermal asperity, which only an erasure window can mark."""
        return self.sector(tag, label=label, asperity=ThermalAsperity(first, length, flagged=False))

    def striped_erasures(self, tag, lanes, stretches, amplitude=28, label="striped erasures"):
        """A sector whose samples in the given lanes of each beat are hit inside the stretches and flagged."""
        samples, _ = self.samples(GOOD)
        erased = self.stripe(lanes, stretches, len(samples))
        samples = np.where(erased, np.clip(samples + amplitude, -32, 31), samples)
        data, flags = pack_beats(samples, erased)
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
        params = ParamSet.from_regs((base or self.params).to_regs())
        params.pass_cap = pass_cap
        params.iter_cap = iter_cap
        params.budget = budget
        return params

    def fast_fail_params(self):
        """The channel's set with caps of one pass and one iteration."""
        return self.capped_params(1, 1, 1)
