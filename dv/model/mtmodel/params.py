from dataclasses import dataclass, field

TAPS = 5
NP_SETS = 8
TAP_W = 6
COEF_W = 5

# reader modes
MODE_W = 2
MODE_READER0 = 0
MODE_READER1 = 1
MODE_JOINT = 2
MODE_UNUSED = 3

# parameter set bus, as in mt_params.vh
PS_TAPS_LSB = 0
PS_NP_LSB = 30
PS_DSHIFT_LSB = 110
PS_ASHIFT_LSB = 113
PS_OSHIFT_LSB = 116
PS_OSCALE_LSB = 120
PS_MODE_LSB = 124
PS_TAPS1_LSB = 126
PS_NP1_LSB = 156
PS_DSHIFT1_LSB = 236
PS_OFFSET_LSB = 239
PS_PASS_CAP_LSB = 242
PS_ITER_CAP_LSB = 245
PS_BUDGET_LSB = 251
PS_OFFSET_B_LSB = 257
PSET_W = 260
DET_PARAM_W = 239

RESET_REGS = (0x00020C0A, 0, 0, 0, 0, 0, 0x01040302, 0x0A280621)

# reader 1 block: R1_TARGET0, R1_TARGET1, R1_NP0 to R1_NP3, R1_DET_SCALE, READER_MODE
READER1_REGS = 8
RESET_READER1_REGS = (0x00020C0A, 0, 0, 0, 0, 0, 0x00000002, 0)


def _signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def _field(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


def _check_signed(value, width, name):
    low = -(1 << (width - 1))
    high = (1 << (width - 1)) - 1
    if not low <= value <= high:
        raise ValueError(f"{name} = {value} outside [{low}, {high}]")


def _check_unsigned(value, width, name):
    if not 0 <= value < (1 << width):
        raise ValueError(f"{name} = {value} outside [0, {(1 << width) - 1}]")


# target and predictor fields, shared by both readers' registers and bus fields

def _target_from_regs(regs):
    taps = [_signed(_field(regs[0], 8 * i, TAP_W), TAP_W) for i in range(4)]
    taps.append(_signed(_field(regs[1], 0, TAP_W), TAP_W))
    coefs = []
    for n in range(4):
        for half in range(2):
            p1 = _signed(_field(regs[2 + n], 16 * half, COEF_W), COEF_W)
            p2 = _signed(_field(regs[2 + n], 16 * half + 8, COEF_W), COEF_W)
            coefs.append([p1, p2])
    return taps, coefs


def _target_to_regs(taps, coefs):
    tap_mask = (1 << TAP_W) - 1
    coef_mask = (1 << COEF_W) - 1
    target0 = 0
    for i in range(4):
        target0 |= (taps[i] & tap_mask) << (8 * i)
    regs = [target0, taps[4] & tap_mask]
    for n in range(4):
        value = 0
        for half in range(2):
            p1, p2 = coefs[2 * n + half]
            value |= (p1 & coef_mask) << (16 * half)
            value |= (p2 & coef_mask) << (16 * half + 8)
        regs.append(value)
    return regs


def _target_to_bus(taps, coefs, taps_lsb, np_lsb):
    tap_mask = (1 << TAP_W) - 1
    coef_mask = (1 << COEF_W) - 1
    bus = 0
    for i, tap in enumerate(taps):
        bus |= (tap & tap_mask) << (taps_lsb + TAP_W * i)
    for j, (p1, p2) in enumerate(coefs):
        bus |= (p1 & coef_mask) << (np_lsb + 2 * COEF_W * j)
        bus |= (p2 & coef_mask) << (np_lsb + 2 * COEF_W * j + COEF_W)
    return bus


def _target_from_bus(bus, taps_lsb, np_lsb):
    taps = [_signed(_field(bus, taps_lsb + TAP_W * i, TAP_W), TAP_W) for i in range(TAPS)]
    coefs = []
    for j in range(NP_SETS):
        lsb = np_lsb + 2 * COEF_W * j
        coefs.append([_signed(_field(bus, lsb, COEF_W), COEF_W),
                      _signed(_field(bus, lsb + COEF_W, COEF_W), COEF_W)])
    return taps, coefs


@dataclass
class ParamSet:
    taps: list = field(default_factory=lambda: [10, 12, 2, 0, 0])
    np: list = field(default_factory=lambda: [[0, 0] for _ in range(NP_SETS)])
    dshift: int = 2
    ashift: int = 3
    oshift: int = 4
    oscale: int = 1
    offset: int = 1
    pass_cap: int = 6
    iter_cap: int = 40
    budget: int = 10
    mode: int = MODE_READER0
    taps1: list = field(default_factory=lambda: [10, 12, 2, 0, 0])
    np1: list = field(default_factory=lambda: [[0, 0] for _ in range(NP_SETS)])
    dshift1: int = 2
    offset_b: int = 2

    def __post_init__(self):
        self.taps = [int(t) for t in self.taps]
        self.np = [[int(p[0]), int(p[1])] for p in self.np]
        self.taps1 = [int(t) for t in self.taps1]
        self.np1 = [[int(p[0]), int(p[1])] for p in self.np1]
        self.validate()

    def validate(self):
        for suffix, taps, coefs in (("", self.taps, self.np), (" of reader 1", self.taps1, self.np1)):
            if len(taps) != TAPS or len(coefs) != NP_SETS:
                raise ValueError(f"a target has 5 taps and 8 predictor sets{suffix}")
            for i, tap in enumerate(taps):
                _check_signed(tap, TAP_W, f"h_{i}{suffix}")
            for j, (p1, p2) in enumerate(coefs):
                _check_signed(p1, COEF_W, f"p1_{j}{suffix}")
                _check_signed(p2, COEF_W, f"p2_{j}{suffix}")
        _check_unsigned(self.mode, MODE_W, "READER_MODE")
        _check_unsigned(self.dshift1, 3, "DSHIFT of reader 1")
        _check_unsigned(self.dshift, 3, "DSHIFT")
        _check_unsigned(self.ashift, 3, "ASHIFT")
        _check_unsigned(self.oshift, 4, "OSHIFT")
        _check_unsigned(self.oscale, 4, "OSCALE")
        _check_unsigned(self.offset, 3, "OFFSET")
        _check_unsigned(self.offset_b, 3, "OFFSET_B")
        _check_unsigned(self.pass_cap, 3, "PASS_CAP")
        _check_unsigned(self.iter_cap, 6, "ITER_CAP")
        _check_unsigned(self.budget, 6, "BUDGET")

    # caps as used by the schedule, a zero field counts as one
    @property
    def pass_limit(self):
        return max(self.pass_cap, 1)

    @property
    def iter_limit(self):
        return max(self.iter_cap, 1)

    @property
    def budget_limit(self):
        return max(self.budget, 1)

    # mode as the detector runs it, the unused code acts as reader 0
    @property
    def detector_mode(self):
        return MODE_READER0 if self.mode == MODE_UNUSED else self.mode

    @property
    def readers_used(self):
        mode = self.detector_mode
        return (0, 1) if mode == MODE_JOINT else (mode,)

    def for_code(self, code):
        """The set as a sector of the given code decodes with it (OFFSET_B in OFFSET for code B)."""
        from dataclasses import replace
        from .code import get_code
        if get_code(code).name == "B":
            return replace(self, offset=self.offset_b)
        return self

    def reader(self, index):
        """Target, predictor sets and DSHIFT of one reader."""
        if index == 0:
            return self.taps, self.np, self.dshift
        if index == 1:
            return self.taps1, self.np1, self.dshift1
        raise ValueError(f"no reader {index}")

    @classmethod
    def reset(cls):
        return cls.from_regs(RESET_REGS)

    @classmethod
    def from_regs(cls, regs, reader1_regs=RESET_READER1_REGS):
        regs = [int(r) & 0xFFFFFFFF for r in regs]
        if len(regs) != 8:
            raise ValueError("a parameter set is eight registers")
        reader1 = [int(r) & 0xFFFFFFFF for r in reader1_regs]
        if len(reader1) != READER1_REGS:
            raise ValueError("a reader 1 block is eight registers")
        taps, coefs = _target_from_regs(regs)
        taps1, coefs1 = _target_from_regs(reader1)
        return cls(
            taps=taps,
            np=coefs,
            mode=_field(reader1[7], 0, MODE_W),
            taps1=taps1,
            np1=coefs1,
            dshift1=_field(reader1[6], 0, 3),
            dshift=_field(regs[6], 0, 3),
            ashift=_field(regs[6], 8, 3),
            oshift=_field(regs[6], 16, 4),
            oscale=_field(regs[6], 24, 4),
            offset=_field(regs[7], 0, 3),
            offset_b=_field(regs[7], 4, 3),
            pass_cap=_field(regs[7], 8, 3),
            iter_cap=_field(regs[7], 16, 6),
            budget=_field(regs[7], 24, 6),
        )

    def to_regs(self):
        self.validate()
        regs = _target_to_regs(self.taps, self.np)
        regs.append(self.dshift | (self.ashift << 8) | (self.oshift << 16) | (self.oscale << 24))
        regs.append(self.offset | (self.offset_b << 4) | (self.pass_cap << 8) | (self.iter_cap << 16) | (self.budget << 24))
        return regs

    def reader1_regs(self):
        """The eight registers of the reader 1 block."""
        self.validate()
        regs = _target_to_regs(self.taps1, self.np1)
        regs.append(self.dshift1)
        regs.append(self.mode)
        return regs

    def to_bus(self):
        self.validate()
        bus = _target_to_bus(self.taps, self.np, PS_TAPS_LSB, PS_NP_LSB)
        bus |= _target_to_bus(self.taps1, self.np1, PS_TAPS1_LSB, PS_NP1_LSB)
        bus |= self.mode << PS_MODE_LSB
        bus |= self.dshift1 << PS_DSHIFT1_LSB
        bus |= self.dshift << PS_DSHIFT_LSB
        bus |= self.ashift << PS_ASHIFT_LSB
        bus |= self.oshift << PS_OSHIFT_LSB
        bus |= self.oscale << PS_OSCALE_LSB
        bus |= self.offset << PS_OFFSET_LSB
        bus |= self.pass_cap << PS_PASS_CAP_LSB
        bus |= self.iter_cap << PS_ITER_CAP_LSB
        bus |= self.budget << PS_BUDGET_LSB
        bus |= self.offset_b << PS_OFFSET_B_LSB
        return bus

    @classmethod
    def from_bus(cls, bus):
        bus = int(bus)
        taps, coefs = _target_from_bus(bus, PS_TAPS_LSB, PS_NP_LSB)
        taps1, coefs1 = _target_from_bus(bus, PS_TAPS1_LSB, PS_NP1_LSB)
        return cls(
            taps=taps,
            np=coefs,
            mode=_field(bus, PS_MODE_LSB, MODE_W),
            taps1=taps1,
            np1=coefs1,
            dshift1=_field(bus, PS_DSHIFT1_LSB, 3),
            dshift=_field(bus, PS_DSHIFT_LSB, 3),
            ashift=_field(bus, PS_ASHIFT_LSB, 3),
            oshift=_field(bus, PS_OSHIFT_LSB, 4),
            oscale=_field(bus, PS_OSCALE_LSB, 4),
            offset=_field(bus, PS_OFFSET_LSB, 3),
            pass_cap=_field(bus, PS_PASS_CAP_LSB, 3),
            iter_cap=_field(bus, PS_ITER_CAP_LSB, 6),
            budget=_field(bus, PS_BUDGET_LSB, 6),
            offset_b=_field(bus, PS_OFFSET_B_LSB, 3),
        )


# erasure windows of a recovery job, as in mt_params.vh
POS_W = 16
EW_EN_LSB = 0
EW_FIRST_LSB = 1
EW_LAST_LSB = 17
EW_READERS_LSB = 33
EW_ONE_W = 35
EWIN_W = 2 * EW_ONE_W
WINDOWS = 2

# EW_READERS code of one window to its reader mask, bit r for reader r
EW_READER_MASKS = (0b11, 0b01, 0b10, 0b11)


def window_fields(ew, ew_ctrl, ew_readers):
    """(enable, first, last, reader mask) of both windows from EW0, EW1, EW_CTRL and EW_READERS."""
    fields = []
    for index in range(WINDOWS):
        fields.append((bool(ew_ctrl >> index & 1), ew[index] & 0xFFFF, ew[index] >> 16 & 0xFFFF,
                       EW_READER_MASKS[ew_readers >> (2 * index) & 3]))
    return fields


def enabled_windows(ew, ew_ctrl, ew_readers=0):
    """Enabled windows as (first, last, reader mask), the form run_sector takes."""
    return tuple((first, last, mask) for enable, first, last, mask in window_fields(ew, ew_ctrl, ew_readers)
                 if enable)


def ewin_to_bus(fields):
    bus = 0
    for index, (enable, first, last, mask) in enumerate(fields):
        _check_unsigned(first, POS_W, "first sample")
        _check_unsigned(last, POS_W, "last sample")
        _check_unsigned(mask, 2, "reader mask")
        one = (int(enable) << EW_EN_LSB) | (first << EW_FIRST_LSB) | (last << EW_LAST_LSB)
        bus |= (one | (mask << EW_READERS_LSB)) << (index * EW_ONE_W)
    return bus


def ewin_from_bus(bus):
    fields = []
    for index in range(WINDOWS):
        one = _field(int(bus), index * EW_ONE_W, EW_ONE_W)
        fields.append((bool(_field(one, EW_EN_LSB, 1)), _field(one, EW_FIRST_LSB, POS_W),
                       _field(one, EW_LAST_LSB, POS_W), _field(one, EW_READERS_LSB, 2)))
    return fields
