import numpy as np
import pytest

from mtmodel.params import PSET_W, ParamSet


def test_reset_values():
    p = ParamSet.reset()
    assert p.taps == [10, 12, 2, 0, 0]
    assert p.np == [[0, 0]] * 8
    assert (p.dshift, p.ashift, p.oshift, p.oscale) == (2, 3, 4, 1)
    assert (p.offset, p.pass_cap, p.iter_cap, p.budget) == (1, 6, 40, 10)
    assert p.to_regs() == [0x00020C0A, 0, 0, 0, 0, 0, 0x01040302, 0x0A280601]


def _random_set(rng):
    return ParamSet(
        taps=[int(v) for v in rng.integers(-32, 32, 5)],
        np=[[int(v) for v in rng.integers(-16, 16, 2)] for _ in range(8)],
        dshift=int(rng.integers(0, 8)),
        ashift=int(rng.integers(0, 8)),
        oshift=int(rng.integers(0, 16)),
        oscale=int(rng.integers(0, 16)),
        offset=int(rng.integers(0, 8)),
        pass_cap=int(rng.integers(0, 8)),
        iter_cap=int(rng.integers(0, 64)),
        budget=int(rng.integers(0, 64)),
    )


def test_register_and_bus_round_trip():
    rng = np.random.default_rng(3)
    for _ in range(50):
        p = _random_set(rng)
        assert ParamSet.from_regs(p.to_regs()) == p
        assert ParamSet.from_bus(p.to_bus()) == p
        assert 0 <= p.to_bus() < (1 << PSET_W)


def test_register_fields():
    regs = [0x3F203F01, 0x21, 0x0F1F1001, 0, 0, 0x1F100F0F, 0x0A0F0705, 0x3F3F0707]
    p = ParamSet.from_regs(regs)
    assert p.taps == [1, -1, -32, -1, -31]
    assert p.np[0] == [1, -16] and p.np[1] == [-1, 15]
    assert p.np[6] == [15, 15] and p.np[7] == [-16, -1]
    assert (p.dshift, p.ashift, p.oshift, p.oscale) == (5, 7, 15, 10)
    assert (p.offset, p.pass_cap, p.iter_cap, p.budget) == (7, 7, 63, 63)
    assert ParamSet.from_regs(p.to_regs()) == p


def test_bus_layout():
    p = ParamSet(taps=[0, 0, 0, 0, -1], np=[[0, 0]] * 7 + [[0, 1]], dshift=0, ashift=0, oshift=0, oscale=0,
                 offset=0, pass_cap=0, iter_cap=0, budget=1)
    assert p.to_bus() == (0x3F << 24) | (1 << (30 + 75)) | (1 << 136)
    p = ParamSet(taps=[0] * 5, dshift=0, ashift=0, oshift=0, oscale=15, offset=0, pass_cap=0, iter_cap=0,
                 budget=0)
    assert p.to_bus() == 0xF << 120
    p = ParamSet(taps=[0] * 5, dshift=0, ashift=0, oshift=0, oscale=0, offset=7, pass_cap=0, iter_cap=0,
                 budget=0)
    assert p.to_bus() == 0x7 << 124


def test_zero_caps_count_as_one():
    p = ParamSet(pass_cap=0, iter_cap=0, budget=0)
    assert (p.pass_limit, p.iter_limit, p.budget_limit) == (1, 1, 1)


def test_out_of_range_rejected():
    with pytest.raises(ValueError):
        ParamSet(taps=[32, 0, 0, 0, 0])
    with pytest.raises(ValueError):
        ParamSet(oshift=16)
    with pytest.raises(ValueError):
        ParamSet(oscale=16)
