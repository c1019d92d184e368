import numpy as np
import pytest

from mtmodel.channel import (ChannelModel, ThermalAsperity, TwoReaderChannel, fit_predictors, fit_two_reader_predictors,
                             pick_registers, pick_two_reader_registers, random_payload)
from mtmodel.code import get_code

N = 36864


def test_samples_and_noise_level():
    rng = np.random.default_rng(41)
    bits = rng.integers(0, 2, N, dtype=np.uint8)
    channel = ChannelModel(snr_db=15.0, seed=42)
    samples, erased = channel.make_samples(bits)
    assert samples.shape == (N,) and erased.shape == (N,)
    assert samples.min() >= -32 and samples.max() <= 31
    assert not erased.any()
    noise = samples - channel.noiseless(bits)
    assert abs(np.var(noise) / (channel.sigma ** 2 + 1 / 12) - 1) < 0.05
    assert abs(np.abs(channel.noiseless(bits)).max() - 24) < 1e-9


def test_jitter_adds_noise():
    rng = np.random.default_rng(43)
    bits = rng.integers(0, 2, N, dtype=np.uint8)
    quiet = ChannelModel(snr_db=30.0, jitter=0.0, seed=44)
    shaky = ChannelModel(snr_db=30.0, jitter=0.1, seed=44)
    quiet_noise = quiet.analog(bits) - quiet.noiseless(bits)
    shaky_noise = shaky.analog(bits) - shaky.noiseless(bits)
    assert np.var(shaky_noise) > 2 * np.var(quiet_noise)


def test_thermal_asperity():
    rng = np.random.default_rng(45)
    bits = rng.integers(0, 2, N, dtype=np.uint8)
    channel = ChannelModel(snr_db=20.0, seed=46)
    burst = ThermalAsperity(first=5000, length=2000, amplitude=28.0, flagged=True)
    samples, erased = channel.make_samples(bits, burst)
    assert erased.sum() == 2000 and erased[5000:7000].all()
    assert samples[5000:7000].mean() > 20
    hidden = ThermalAsperity(first=5000, length=2000, amplitude=28.0, flagged=False)
    _, erased = channel.make_samples(bits, hidden)
    assert not erased.any()


def test_register_pick():
    channel = ChannelModel(snr_db=12.0, jitter=0.08, seed=47)
    fit = fit_predictors(channel)
    p = pick_registers(channel, fit=fit)
    assert p.taps == [10, 12, 2, 0, 0]
    assert any(c != [0, 0] for c in p.np)
    assert fit.residual_variance < fit.variances.max() * 1.2
    assert 0 <= p.dshift <= 7 and 0 <= p.oshift <= 15 and p.oscale == 10
    assert p.ashift == min(max(p.oshift - 4, 0), 7)


def _jitter_only(channel, bits):
    # analog minus noiseless with the electronic noise switched off by a very high snr
    return [a - c for a, c in zip(channel.analog(bits), channel.noiseless(bits))]


def test_two_readers_noise_levels():
    rng = np.random.default_rng(60)
    bits = rng.integers(0, 2, N, dtype=np.uint8)
    channel = TwoReaderChannel(target1=(1.0, 1.0, 0.3, 0.0, 0.0), snr_db=12.0, snr1_db=15.0, seed=61)
    samples0, erased0, samples1, erased1 = channel.make_samples(bits)
    assert not erased0.any() and not erased1.any()
    clean0, clean1 = channel.noiseless(bits)
    assert abs(np.abs(clean0).max() - 24) < 1e-9 and abs(np.abs(clean1).max() - 24) < 1e-9
    assert not np.allclose(clean0, clean1)
    for samples, clean, reader in ((samples0, clean0, channel.readers[0]), (samples1, clean1, channel.readers[1])):
        assert abs(np.var(samples - clean) / (reader.sigma ** 2 + 1 / 12) - 1) < 0.05
    assert channel.readers[0].sigma > 1.3 * channel.readers[1].sigma

    # electronic noise is independent between the readers
    noise0, noise1 = samples0 - clean0, samples1 - clean1
    assert abs(np.corrcoef(noise0, noise1)[0, 1]) < 0.03


def test_two_readers_jitter_correlation():
    rng = np.random.default_rng(62)
    bits = rng.integers(0, 2, N, dtype=np.uint8)
    for correlation in (0.0, 0.5, 1.0):
        channel = TwoReaderChannel(snr_db=80.0, jitter=0.1, correlation=correlation, seed=63)
        noise0, noise1 = _jitter_only(channel, bits)
        assert abs(np.var(noise0) / np.var(noise1) - 1) < 0.05
        assert abs(np.corrcoef(noise0, noise1)[0, 1] - correlation) < 0.03


def test_two_readers_interference():
    rng = np.random.default_rng(64)
    bits = rng.integers(0, 2, N, dtype=np.uint8)
    channel = TwoReaderChannel(snr_db=80.0, interference=(0.0, 0.3), seed=65)
    noise0, noise1 = _jitter_only(channel, bits)
    assert np.var(noise0) < 1e-3
    power = np.mean(channel.noiseless(bits)[1] ** 2)
    assert abs(np.var(noise1) / (0.09 * power) - 1) < 0.05
    assert abs(np.corrcoef(noise1, channel.noiseless(bits)[1])[0, 1]) < 0.03


def test_two_readers_asperity_on_one_reader():
    rng = np.random.default_rng(66)
    bits = rng.integers(0, 2, N, dtype=np.uint8)
    channel = TwoReaderChannel(snr_db=20.0, seed=67)
    burst = ThermalAsperity(first=5000, length=1000)
    samples0, erased0, samples1, erased1 = channel.make_samples(bits, burst, reader=1)
    assert not erased0.any() and erased1.sum() == 1000 and erased1[5000:6000].all()
    assert samples1[5000:6000].mean() > 20 and abs(samples0[5000:6000].mean()) < 5


def test_two_reader_register_pick():
    channel = TwoReaderChannel(target1=(1.0, 1.0, 0.3, 0.0, 0.0), snr_db=12.0, snr1_db=9.0, jitter=0.05, seed=68)
    fits = fit_two_reader_predictors(channel)
    joint = pick_two_reader_registers(channel, fits=fits)
    assert joint.mode == 2 and joint.readers_used == (0, 1)
    assert joint.taps == [10, 12, 2, 0, 0] and joint.taps1 == [10, 10, 3, 0, 0]
    assert fits[1].residual_variance > 1.5 * fits[0].residual_variance
    assert joint.dshift1 == joint.dshift + 1
    alone = pick_two_reader_registers(channel, mode=1, fits=fits)
    assert alone.mode == 1 and alone.dshift1 <= 1 and alone.oshift <= joint.oshift + 1
    same = TwoReaderChannel(snr_db=12.0, seed=69)
    equal = pick_two_reader_registers(same)
    assert equal.dshift1 == equal.dshift and equal.taps1 == equal.taps


def test_noise_change_between_sectors():
    rng = np.random.default_rng(70)
    bits = rng.integers(0, 2, N, dtype=np.uint8)
    channel = ChannelModel(snr_db=9.25, jitter=0.05, seed=71)
    before = channel.analog(bits) - channel.noiseless(bits)
    channel.change_noise(jitter=0.2)
    assert channel.snr_db == 9.25 and channel.jitter == 0.2
    after = channel.analog(bits) - channel.noiseless(bits)
    assert np.var(after) > 1.3 * np.var(before)

    # the fit follows the new noise, as a fresh channel's does
    fresh = fit_predictors(ChannelModel(snr_db=9.25, jitter=0.2))
    assert fit_predictors(channel).quantized == fresh.quantized
    assert fresh.quantized != fit_predictors(ChannelModel(snr_db=9.25, jitter=0.05)).quantized

    channel.change_noise(snr_db=30.0, jitter=0.0)
    quiet = channel.analog(bits) - channel.noiseless(bits)
    assert abs(np.var(quiet) / channel.sigma ** 2 - 1) < 0.05 and channel.sigma < 1.0


def test_two_reader_noise_change():
    rng = np.random.default_rng(72)
    bits = rng.integers(0, 2, N, dtype=np.uint8)
    channel = TwoReaderChannel(target1=(1.0, 1.0, 0.3, 0.0, 0.0), snr_db=80.0, jitter=0.1, correlation=0.5, seed=73)
    channel.change_noise(jitter=0.2, correlation=1.0)
    assert channel.jitter == 0.2 and all(reader.jitter == 0.2 for reader in channel.readers)
    noise0, noise1 = _jitter_only(channel, bits)
    assert abs(np.corrcoef(noise0, noise1)[0, 1] - 1.0) < 0.03

    channel.change_noise(snr_db=12.0, snr1_db=15.0)
    assert (channel.readers[0].snr_db, channel.readers[1].snr_db) == (12.0, 15.0)
    channel.change_noise(snr1_db=10.0)
    assert (channel.readers[0].snr_db, channel.readers[1].snr_db) == (12.0, 10.0)
    with pytest.raises(ValueError):
        channel.change_noise(correlation=1.5)


def test_write_sector_in_both_codes():
    rng = np.random.default_rng(71)
    for name, length in (("A", 4220), ("B", 4124)):
        payload = random_payload(rng, name)
        assert len(payload) == length
        channel = ChannelModel(snr_db=30.0, seed=72)
        samples, erased, codeword, dataword = channel.write_sector(payload, name)
        assert dataword[:length] == payload and len(dataword) == length + 4
        assert get_code(name).unsatisfied(codeword) == 0
        assert samples.shape == erased.shape == (36864,) and not erased.any()

        # the same draw as make_samples on the codeword
        again = ChannelModel(snr_db=30.0, seed=72).make_samples(codeword)
        assert np.array_equal(samples, again[0])


def test_two_readers_write_sector():
    rng = np.random.default_rng(73)
    payload = random_payload(rng, "B")
    burst = ThermalAsperity(first=100, length=50)
    out = TwoReaderChannel(snr_db=25.0, seed=74).write_sector(payload, "B", burst, reader=1)
    samples0, erased0, samples1, erased1, codeword, dataword = out
    assert get_code("B").unsatisfied(codeword) == 0 and len(dataword) == 4128
    assert not erased0.any() and erased1[100:150].all()
    expected = TwoReaderChannel(snr_db=25.0, seed=74).make_samples(codeword, burst, reader=1)
    assert np.array_equal(samples0, expected[0]) and np.array_equal(samples1, expected[2])
