from dataclasses import dataclass, field

TAPS = 5
NP_SETS = 8
TAP_W = 6
COEF_W = 5

# parameter set bus, as in mt_params.vh
PS_TAPS_LSB = 0
PS_NP_LSB = 30
PS_DSHIFT_LSB = 110
PS_ASHIFT_LSB = 113
PS_OSHIFT_LSB = 116
PS_OSCALE_LSB = 120
PS_OFFSET_LSB = 124
PS_PASS_CAP_LSB = 127
PS_ITER_CAP_LSB = 130
PS_BUDGET_LSB = 136
PSET_W = 142
DET_PARAM_W = 124

RESET_REGS = (0x00020C0A, 0, 0, 0, 0, 0, 0x01040302, 0x0A280601)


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

    def __post_init__(self):
        self.taps = [int(t) for t in self.taps]
        self.np = [[int(p[0]), int(p[1])] for p in self.np]
        self.validate()

    def validate(self):
        if len(self.taps) != TAPS or len(self.np) != NP_SETS:
            raise ValueError("a parameter set has 5 taps and 8 predictor sets")
        for i, tap in enumerate(self.taps):
            _check_signed(tap, TAP_W, f"h_{i}")
        for j, (p1, p2) in enumerate(self.np):
            _check_signed(p1, COEF_W, f"p1_{j}")
            _check_signed(p2, COEF_W, f"p2_{j}")
        _check_unsigned(self.dshift, 3, "DSHIFT")
        _check_unsigned(self.ashift, 3, "ASHIFT")
        _check_unsigned(self.oshift, 4, "OSHIFT")
        _check_unsigned(self.oscale, 4, "OSCALE")
        _check_unsigned(self.offset, 3, "OFFSET")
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

    @classmethod
    def reset(cls):
        return cls.from_regs(RESET_REGS)

    @classmethod
    def from_regs(cls, regs):
        regs = [int(r) & 0xFFFFFFFF for r in regs]
        if len(regs) != 8:
            raise ValueError("a parameter set is eight registers")
        taps = [_signed(_field(regs[0], 8 * i, TAP_W), TAP_W) for i in range(4)]
        taps.append(_signed(_field(regs[1], 0, TAP_W), TAP_W))
        coefs = []
        for n in range(4):
            for half in range(2):
                p1 = _signed(_field(regs[2 + n], 16 * half, COEF_W), COEF_W)
                p2 = _signed(_field(regs[2 + n], 16 * half + 8, COEF_W), COEF_W)
                coefs.append([p1, p2])
        return cls(
            taps=taps,
            np=coefs,
            dshift=_field(regs[6], 0, 3),
            ashift=_field(regs[6], 8, 3),
            oshift=_field(regs[6], 16, 4),
            oscale=_field(regs[6], 24, 4),
            offset=_field(regs[7], 0, 3),
            pass_cap=_field(regs[7], 8, 3),
            iter_cap=_field(regs[7], 16, 6),
            budget=_field(regs[7], 24, 6),
        )

    def to_regs(self):
        self.validate()
        tap_mask = (1 << TAP_W) - 1
        coef_mask = (1 << COEF_W) - 1
        target0 = 0
        for i in range(4):
            target0 |= (self.taps[i] & tap_mask) << (8 * i)
        target1 = self.taps[4] & tap_mask
        regs = [target0, target1]
        for n in range(4):
            value = 0
            for half in range(2):
                p1, p2 = self.np[2 * n + half]
                value |= (p1 & coef_mask) << (16 * half)
                value |= (p2 & coef_mask) << (16 * half + 8)
            regs.append(value)
        regs.append(self.dshift | (self.ashift << 8) | (self.oshift << 16) | (self.oscale << 24))
        regs.append(self.offset | (self.pass_cap << 8) | (self.iter_cap << 16) | (self.budget << 24))
        return regs

    def to_bus(self):
        self.validate()
        tap_mask = (1 << TAP_W) - 1
        coef_mask = (1 << COEF_W) - 1
        bus = 0
        for i, tap in enumerate(self.taps):
            bus |= (tap & tap_mask) << (PS_TAPS_LSB + TAP_W * i)
        for j, (p1, p2) in enumerate(self.np):
            bus |= (p1 & coef_mask) << (PS_NP_LSB + 2 * COEF_W * j)
            bus |= (p2 & coef_mask) << (PS_NP_LSB + 2 * COEF_W * j + COEF_W)
        bus |= self.dshift << PS_DSHIFT_LSB
        bus |= self.ashift << PS_ASHIFT_LSB
        bus |= self.oshift << PS_OSHIFT_LSB
        bus |= self.oscale << PS_OSCALE_LSB
        bus |= self.offset << PS_OFFSET_LSB
        bus |= self.pass_cap << PS_PASS_CAP_LSB
        bus |= self.iter_cap << PS_ITER_CAP_LSB
        bus |= self.budget << PS_BUDGET_LSB
        return bus

    @classmethod
    def from_bus(cls, bus):
        bus = int(bus)
        taps = [_signed(_field(bus, PS_TAPS_LSB + TAP_W * i, TAP_W), TAP_W) for i in range(TAPS)]
        coefs = []
        for j in range(NP_SETS):
            lsb = PS_NP_LSB + 2 * COEF_W * j
            coefs.append([_signed(_field(bus, lsb, COEF_W), COEF_W),
                          _signed(_field(bus, lsb + COEF_W, COEF_W), COEF_W)])
        return cls(
            taps=taps,
            np=coefs,
            dshift=_field(bus, PS_DSHIFT_LSB, 3),
            ashift=_field(bus, PS_ASHIFT_LSB, 3),
            oshift=_field(bus, PS_OSHIFT_LSB, 4),
            oscale=_field(bus, PS_OSCALE_LSB, 4),
            offset=_field(bus, PS_OFFSET_LSB, 3),
            pass_cap=_field(bus, PS_PASS_CAP_LSB, 3),
            iter_cap=_field(bus, PS_ITER_CAP_LSB, 6),
            budget=_field(bus, PS_BUDGET_LSB, 6),
        )
