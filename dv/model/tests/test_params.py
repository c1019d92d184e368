import numpy as np
import pytest

from mtmodel.params import (DET_PARAM_W, EWIN_W, PSET_W, RESET_READER1_REGS, ParamSet, enabled_windows, ewin_from_bus,
                            ewin_to_bus, window_fields)


def test_reset_values():
    p = ParamSet.reset()
    assert p.taps == [10, 12, 2, 0, 0]
    assert p.np == [[0, 0]] * 8
    assert (p.dshift, p.ashift, p.oshift, p.oscale) == (2, 3, 4, 1)
    assert (p.offset, p.pass_cap, p.iter_cap, p.budget) == (1, 6, 40, 10)
    assert p.offset_b == 2
    assert p.to_regs() == [0x00020C0A, 0, 0, 0, 0, 0, 0x01040302, 0x0A280621]
    assert p.mode == 0 and p.readers_used == (0,)
    assert p.taps1 == [10, 12, 2, 0, 0] and p.np1 == [[0, 0]] * 8 and p.dshift1 == 2
    assert p.reader1_regs() == [0x00020C0A, 0, 0, 0, 0, 0, 0x00000002, 0]
    assert ParamSet.from_regs(p.to_regs(), RESET_READER1_REGS) == p


def _random_set(rng):
    return ParamSet(
        mode=int(rng.integers(0, 4)),
        taps1=[int(v) for v in rng.integers(-32, 32, 5)],
        np1=[[int(v) for v in rng.integers(-16, 16, 2)] for _ in range(8)],
        dshift1=int(rng.integers(0, 8)),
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
        assert ParamSet.from_regs(p.to_regs(), p.reader1_regs()) == p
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


def _bare(**fields):
    values = dict(taps=[0] * 5, dshift=0, ashift=0, oshift=0, oscale=0, offset=0, pass_cap=0, iter_cap=0,
                  budget=0, offset_b=0, taps1=[0] * 5, dshift1=0)
    values.update(fields)
    return ParamSet(**values)


def test_bus_layout():
    assert _bare(taps=[0, 0, 0, 0, -1], np=[[0, 0]] * 7 + [[0, 1]], budget=1).to_bus() == \
        (0x3F << 24) | (1 << (30 + 75)) | (1 << 251)
    assert _bare(oscale=15).to_bus() == 0xF << 120
    assert _bare(offset=7).to_bus() == 0x7 << 239
    assert _bare(pass_cap=5, iter_cap=33).to_bus() == (5 << 242) | (33 << 245)


def test_reader1_bus_layout():
    assert _bare(mode=3).to_bus() == 3 << 124
    assert _bare(taps1=[-1, 0, 0, 0, 1]).to_bus() == (0x3F << 126) | (1 << (126 + 24))
    assert _bare(np1=[[-16, 0]] + [[0, 0]] * 6 + [[0, 15]]).to_bus() == (0x10 << 156) | (15 << (156 + 75))
    assert _bare(dshift1=7).to_bus() == 7 << 236
    p = _bare(mode=2, dshift1=7, offset=7, budget=63)
    assert p.to_bus() >> DET_PARAM_W == 7 | (63 << 12)
    assert _bare(budget=63).to_bus() >> (PSET_W - 9) == 63
    assert _bare(offset_b=7).to_bus() == 7 << (PSET_W - 3)


def test_reader1_register_fields():
    regs = [0x3F203F01, 0x21, 0x0F1F1001, 0, 0, 0x1F100F0F, 0xFFFFFFFF, 0xFFFFFFFE]
    p = ParamSet.from_regs(ParamSet.reset().to_regs(), regs)
    assert p.taps == [10, 12, 2, 0, 0] and p.np == [[0, 0]] * 8 and p.dshift == 2
    assert p.taps1 == [1, -1, -32, -1, -31]
    assert p.np1[0] == [1, -16] and p.np1[1] == [-1, 15]
    assert p.np1[6] == [15, 15] and p.np1[7] == [-16, -1]
    assert p.dshift1 == 7 and p.mode == 2
    assert p.reader1_regs() == [0x3F203F01, 0x21, 0x0F1F1001, 0, 0, 0x1F100F0F, 7, 2]


def test_reader_modes():
    assert [ParamSet(mode=m).readers_used for m in range(4)] == [(0,), (1,), (0, 1), (0,)]
    assert ParamSet(mode=3).detector_mode == 0 and ParamSet(mode=3).mode == 3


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
    with pytest.raises(ValueError):
        ParamSet(mode=4)
    with pytest.raises(ValueError):
        ParamSet(taps1=[0, 0, -33, 0, 0])
    with pytest.raises(ValueError):
        ParamSet(np1=[[0, 16]] * 8)
    with pytest.raises(ValueError):
        ParamSet(dshift1=8)


def test_erasure_window_fields():
    ew = [(200 << 16) | 100, (0xFFFF << 16) | 300]
    assert window_fields(ew, 0b11, 0) == [(True, 100, 200, 3), (True, 300, 0xFFFF, 3)]
    assert [f[3] for f in window_fields(ew, 0, 0b1001)] == [1, 2]
    assert [f[3] for f in window_fields(ew, 0, 0b0111)] == [3, 1]
    assert enabled_windows(ew, 0b10, 0b1000) == ((300, 0xFFFF, 2),)
    fields = window_fields(ew, 0b01, 0b0110)
    bus = ewin_to_bus(fields)
    assert bus < 1 << EWIN_W
    assert bus == (1 | (100 << 1) | (200 << 17) | (2 << 33)) | (((300 << 1) | (0xFFFF << 17) | (1 << 33)) << 35)
    assert ewin_from_bus(bus) == fields


def test_offset_b_fields():
    p = ParamSet.from_regs([0x00020C0A, 0, 0, 0, 0, 0, 0x01040302, 0x0A280651])
    assert (p.offset, p.offset_b) == (1, 5)
    assert ParamSet.from_bus(p.to_bus()) == p
    assert p.for_code("A").offset == 1 and p.for_code("B").offset == 5
    assert p.for_code("B").offset_b == 5 and p.offset == 1


def test_sector_takes_offset_of_its_code():
    from mtmodel.channel import ChannelModel, pick_registers, random_payload
    from mtmodel.sector import run_sector
    channel = ChannelModel(snr_db=8.6, jitter=0.05, seed=7)
    rng = np.random.default_rng(7)
    samples, erased, _, _ = channel.write_sector(random_payload(rng, "B"), "B")
    p = pick_registers(channel)
    results = []
    for offset, offset_b in ((2, 2), (7, 2), (2, 7)):
        q = ParamSet.from_regs(p.to_regs(), p.reader1_regs())
        q.offset, q.offset_b = offset, offset_b
        results.append(run_sector(samples, erased, q, code="B", keep_debug=False))
    key = [(r.status, r.passes, r.iterations, r.dataword) for r in results]
    assert key[0] == key[1]
    assert key[0] != key[2]
