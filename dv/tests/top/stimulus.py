import numpy as np

from mtmodel.channel import ChannelModel, pick_registers
from mtmodel.code import INFO_COLS, Z, default_code
from mtmodel.params import ParamSet
from mtmodel.tlm import SECTOR_BEATS, pack_beats
from stream import SectorItem

GOOD = "good"
MISCORRECTED = "miscorrected"
NOISE = "noise"


class Stimulus:
    """Sectors from the channel model, framed as the disk formatter sends them."""

    def __init__(self, seed, snr_db=12.0, jitter=0.0):
        self.rng = np.random.default_rng(seed)
        self.code = default_code()
        self.channel = ChannelModel(snr_db=snr_db, jitter=jitter, seed=seed)
        self.params = pick_registers(self.channel)

    def bits(self, kind):
        if kind == MISCORRECTED:
            # a codeword whose stored CRC is wrong, so a clean decode fails the CRC
            info = self.rng.integers(0, 2, INFO_COLS * Z, dtype=np.uint8)
            return self.code.encode_bits(info)
        payload = self.rng.integers(0, 256, 4220, dtype=np.uint8).tobytes()
        return self.code.encode_payload(payload)[0]

    def samples(self, kind=GOOD):
        if kind == NOISE:
            samples = self.rng.integers(-32, 32, SECTOR_BEATS * 8)
            return samples, np.zeros(len(samples), dtype=bool)
        return self.channel.make_samples(self.bits(kind))

    def sector(self, tag, kind=GOOD, beats=SECTOR_BEATS, start=True, last_at=None, label=None):
        """One sector; beats and last_at give short, long or unterminated framing."""
        samples, erased = self.samples(kind)
        data, flags = pack_beats(samples, erased)
        while len(data) < beats:
            data.append(int(self.rng.integers(0, 1 << 48)))
            flags.append(0)
        data, flags = data[:beats], flags[:beats]
        if last_at is None:
            last_at = beats - 1
        return SectorItem("sector", tag, data, flags, start, last_at, label or kind)

    def unterminated(self, tag, beats, kind=GOOD):
        return self.sector(tag, kind, beats, last_at=-1, label="unterminated")

    def fast_fail_params(self):
        """The channel's set with caps of one pass and one iteration."""
        regs = self.params.to_regs()
        params = ParamSet.from_regs(regs)
        params.pass_cap = 1
        params.iter_cap = 1
        params.budget = 1
        return params
