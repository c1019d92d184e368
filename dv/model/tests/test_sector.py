import zlib

import numpy as np

from mtmodel.channel import ChannelModel, ThermalAsperity, pick_registers
from mtmodel.code import code_b
from mtmodel.detector import detect
from mtmodel.params import ParamSet
from mtmodel.sector import FAILED, GOOD, MISCORRECTED, apply_erasure_windows, run_sector

N = 36864


def _noiseless(bits, taps):
    x = 1 - 2 * np.asarray(bits, dtype=np.int64)
    return np.convolve(x, np.array(taps, dtype=np.int64))[:N]


def test_round_trip_high_snr(code):
    rng = np.random.default_rng(21)
    channel = ChannelModel(snr_db=20.0, jitter=0.03, seed=22)
    p = pick_registers(channel)
    for _ in range(3):
        payload = rng.bytes(4220)
        codeword, dataword = code.encode_payload(payload)
        samples, erased = channel.make_samples(codeword)
        result = run_sector(samples, erased, p)
        assert result.status == GOOD
        assert result.passes == 1
        assert result.unsat == 0
        assert result.crc_ok is True
        assert result.dataword == payload + zlib.crc32(payload).to_bytes(4, "little")
        assert result.dataword == dataword


def test_miscorrection(code):
    rng = np.random.default_rng(23)
    payload = rng.bytes(4220)
    bad_crc = (zlib.crc32(payload) ^ 0x00010000).to_bytes(4, "little")
    dataword = payload + bad_crc
    info = np.unpackbits(np.frombuffer(dataword, dtype=np.uint8), bitorder="little")
    codeword = code.encode_bits(info)
    p = ParamSet.reset()
    result = run_sector(_noiseless(codeword, p.taps), np.zeros(N, bool), p)
    assert result.status == MISCORRECTED
    assert result.crc_ok is False
    assert result.passes == 1 and result.iterations == 0 and result.unsat == 0
    assert result.dataword == dataword


def test_failure_and_counts(code, parity_check):
    rng = np.random.default_rng(24)
    channel = ChannelModel(snr_db=6.0, jitter=0.03, seed=25)
    p = pick_registers(channel, pass_cap=6, iter_cap=10, budget=4)
    codeword, _ = code.encode_payload(rng.bytes(4220))
    samples, erased = channel.make_samples(codeword)
    result = run_sector(samples, erased, p)
    assert result.status == FAILED
    assert result.passes == 3
    assert result.iterations == 10
    assert [r.iterations for r in result.invocations] == [4, 4, 2]
    last = result.invocations[-1]
    assert result.unsat == int(parity_check.syndrome(last.hard).sum()) > 0
    packed = np.packbits(last.hard[:33792], bitorder="little").tobytes()
    assert result.dataword == packed

    # every later pass reads the previous invocation's extrinsic
    assert len(result.extrinsics) == 2
    for index in (1, 2):
        expected = detect(samples, erased, result.extrinsics[index - 1], p)
        assert np.array_equal(result.channel_llrs[index], expected)


def test_pass_cap_ends_sector(code):
    rng = np.random.default_rng(26)
    channel = ChannelModel(snr_db=6.0, seed=27)
    codeword, _ = code.encode_payload(rng.bytes(4220))
    samples, erased = channel.make_samples(codeword)
    p = pick_registers(channel, pass_cap=2, iter_cap=63, budget=3)
    result = run_sector(samples, erased, p)
    assert result.status == FAILED
    assert result.passes == 2 and result.iterations == 6

    zero_caps = pick_registers(channel, pass_cap=0, iter_cap=0, budget=0)
    result = run_sector(samples, erased, zero_caps)
    assert result.status == FAILED
    assert result.passes == 1 and result.iterations == 1


def test_erasure_window_recovery(code):
    rng = np.random.default_rng(28)
    channel = ChannelModel(snr_db=14.0, jitter=0.03, seed=29)
    p = pick_registers(channel)
    codeword, dataword = code.encode_payload(rng.bytes(4220))
    burst = ThermalAsperity(first=10000, length=2000, amplitude=28.0, flagged=False)
    samples, erased = channel.make_samples(codeword, burst)
    assert not erased.any()
    plain = run_sector(samples, erased, p)
    assert plain.status == FAILED
    recovered = run_sector(samples, erased, p, erasure_windows=((10000, 11999),))
    assert recovered.status == GOOD
    assert recovered.dataword == dataword


def test_erasure_windows_per_reader():
    flags = np.zeros(N, bool)
    flags[5] = True
    windows = ((10, 19), (30, 39, 1), (50, 59, 2), (70, 79, 3))
    reader0 = apply_erasure_windows(flags, windows, 0)
    reader1 = apply_erasure_windows(flags, windows, 1)
    assert list(np.flatnonzero(reader0)) == [5] + list(range(10, 20)) + list(range(30, 40)) + list(range(70, 80))
    assert list(np.flatnonzero(reader1)) == [5] + list(range(10, 20)) + list(range(50, 60)) + list(range(70, 80))
    assert list(np.flatnonzero(apply_erasure_windows(flags, windows[:1]))) == [5] + list(range(10, 20))


def test_joint_recovery_erases_one_reader(code):
    rng = np.random.default_rng(30)
    channel = ChannelModel(snr_db=14.0, jitter=0.03, seed=31)
    other = ChannelModel(snr_db=14.0, jitter=0.03, seed=32)
    p = pick_registers(channel)
    p = ParamSet(**{**p.__dict__, "mode": 2, "taps1": p.taps, "np1": p.np, "dshift1": p.dshift + 1})
    codeword, dataword = code.encode_payload(rng.bytes(4220))
    burst = ThermalAsperity(first=10000, length=3000, amplitude=28.0, flagged=False)
    samples, erased = channel.make_samples(codeword, burst)
    samples1, erased1 = other.make_samples(codeword)
    plain = run_sector(samples, erased, p, samples1=samples1, erased1=erased1)
    assert plain.status == FAILED
    recovered = run_sector(samples, erased, p, erasure_windows=((10000, 12999, 1),), samples1=samples1,
                           erased1=erased1)
    assert recovered.status == GOOD and recovered.passes == 1
    assert recovered.dataword == dataword

    # reader 1 alone never saw the burst
    alone = ParamSet(**{**p.__dict__, "mode": 1})
    one = run_sector(samples, erased, alone, samples1=samples1, erased1=erased1)
    assert one.status == GOOD and one.dataword == dataword


# code B

def test_code_b_round_trip():
    rng = np.random.default_rng(41)
    channel = ChannelModel(snr_db=20.0, jitter=0.03, seed=42)
    p = pick_registers(channel)
    for _ in range(3):
        payload = rng.bytes(4124)
        samples, erased, codeword, dataword = channel.write_sector(payload, "B")
        result = run_sector(samples, erased, p, code="B")
        assert result.status == GOOD and result.code == "B"
        assert result.passes == 1 and result.unsat == 0 and result.crc_ok is True
        assert result.dataword == payload + zlib.crc32(payload).to_bytes(4, "little")
        assert len(result.dataword) == 4128 == 258 * 16


def test_code_b_mild_noise():
    rng = np.random.default_rng(43)
    channel = ChannelModel(snr_db=9.5, jitter=0.03, seed=44)
    p = pick_registers(channel)
    iterations = []
    for _ in range(3):
        samples, erased, codeword, dataword = channel.write_sector(rng.bytes(4124), code_b())
        lc = detect(samples, erased, np.zeros(N, dtype=np.int64), p)
        assert ((lc < 0) != codeword).sum() > 0
        result = run_sector(samples, erased, p, code=code_b())
        assert result.status == GOOD and result.dataword == dataword
        iterations.append(result.iterations)
    assert min(iterations) >= 1


def test_code_b_miscorrection():
    rng = np.random.default_rng(45)
    payload = rng.bytes(4124)
    dataword = payload + (zlib.crc32(payload) ^ 0x00800000).to_bytes(4, "little")
    codeword = code_b().encode_bits(np.unpackbits(np.frombuffer(dataword, dtype=np.uint8), bitorder="little"))
    p = ParamSet.reset()
    result = run_sector(_noiseless(codeword, p.taps), np.zeros(N, bool), p, code="B")
    assert result.status == MISCORRECTED and result.crc_ok is False
    assert result.passes == 1 and result.iterations == 0
    assert result.dataword == dataword


def test_code_b_failure_and_counts():
    rng = np.random.default_rng(46)
    channel = ChannelModel(snr_db=6.0, jitter=0.03, seed=47)
    p = pick_registers(channel, pass_cap=6, iter_cap=10, budget=4)
    samples, erased, codeword, _ = channel.write_sector(rng.bytes(4124), "B")
    result = run_sector(samples, erased, p, code="B")
    assert result.status == FAILED
    assert result.passes == 3 and result.iterations == 10
    assert [r.iterations for r in result.invocations] == [4, 4, 2]
    last = result.invocations[-1]
    assert result.unsat == code_b().unsatisfied(last.hard) > 0
    assert result.dataword == np.packbits(last.hard[:33024], bitorder="little").tobytes()


def test_code_a_sector_does_not_decode_as_code_b(code):
    rng = np.random.default_rng(48)
    channel = ChannelModel(snr_db=20.0, jitter=0.03, seed=49)
    p = pick_registers(channel, pass_cap=1, iter_cap=3, budget=3)
    codeword, _ = code.encode_payload(rng.bytes(4220))
    samples, erased = channel.make_samples(codeword)
    assert run_sector(samples, erased, p).status == GOOD
    assert run_sector(samples, erased, p, code="B").status == FAILED
