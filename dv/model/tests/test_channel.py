import numpy as np

from mtmodel.channel import ChannelModel, ThermalAsperity, fit_predictors, pick_registers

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
