import numpy as np
import pytest

from mtmodel import code_tables
from mtmodel.accuracy import (CandidateDecoder, QuantizedDecoder, draw_sectors, fixed_channel_metrics, fixed_sector,
                              setup)
from mtmodel.code import default_code
from mtmodel.decoder import CheckState, decode
from mtmodel.detector import detect
from mtmodel.float_ref import (FloatDecodeResult, float_channel_metrics, float_decode, float_detect,
                               float_detect_cached)
from mtmodel.params import MODE_JOINT, MODE_READER0
from mtmodel.sector import run_sector

N = 36864


def test_cached_channel_metrics_give_the_same_llrs():
    settings = setup(MODE_JOINT, 5.4)
    sectors = draw_sectors(MODE_JOINT, 5.4, [700, 707])
    rng = np.random.default_rng(70)
    apriori = rng.normal(0.0, 4.0, (2, N))
    fp0, fp1 = settings.reference
    direct = float_detect(sectors.samples, sectors.erased, apriori, fp0, log_map=False, samples1=sectors.samples1,
                          erased1=sectors.erased1, fp1=fp1, windows=True)
    channel = float_channel_metrics(sectors.samples, sectors.erased, fp0, sectors.samples1, sectors.erased1, fp1)
    assert np.array_equal(float_detect_cached(channel, apriori, log_map=False, windows=True), direct)


def _layered_min_sum(parity_check, llr, iterations, offset, close=None, gap=0.0, second=None):
    # one message an edge, layers of the base matrix in the code's layer order
    checks = parity_check.check
    bits = parity_check.bit
    messages = np.zeros(len(checks))
    posterior = np.array(llr, dtype=float)
    for _ in range(iterations):
        for row in code_tables.LAYER_ORDER:
            edges = np.flatnonzero(checks // 256 == row)
            q = posterior[bits[edges]] - messages[edges]
            local = checks[edges]
            magnitude = np.empty(len(edges))
            negative = np.empty(len(edges), dtype=bool)
            for check in np.unique(local):
                members = np.flatnonzero(local == check)
                lowest = np.sort(np.abs(q[members]))
                first = members[np.argmin(np.abs(q[members]))]
                near = close if close is not None and lowest[1] - lowest[0] <= gap else offset
                far = offset if second is None else second
                for position in members:
                    others = members[members != position]
                    magnitude[position] = max(np.abs(q[others]).min() - (far if position == first else near), 0.0)
                    negative[position] = np.sum(q[others] < 0) % 2 == 1
            messages[edges] = np.where(negative, -magnitude, magnitude)
            posterior[bits[edges]] = q + messages[edges]
    return posterior


@pytest.mark.parametrize("offset", [0.0, 0.5])
def test_float_decoder_is_layered_offset_min_sum(parity_check, offset):
    code = default_code()
    rng = np.random.default_rng(71)
    codeword, _ = code.encode_payload(rng.bytes(4220))
    sigma = 0.9
    llr = 2.0 * ((1.0 - 2.0 * codeword) + rng.normal(0, sigma, N)) / sigma ** 2
    result = float_decode(llr, 1, code, offset=offset)
    assert not result.converged
    assert np.allclose(result.posterior, _layered_min_sum(parity_check, llr, 1, offset), rtol=0, atol=1e-9)


@pytest.mark.parametrize("close, gap, second", [(0.75, 0.25, None), (1.0, 0.5, 0.25)])
def test_float_decoder_takes_the_gap_rule(parity_check, close, gap, second):
    code = default_code()
    rng = np.random.default_rng(73)
    codeword, _ = code.encode_payload(rng.bytes(4220))
    sigma = 0.9
    llr = 2.0 * ((1.0 - 2.0 * codeword) + rng.normal(0, sigma, N)) / sigma ** 2
    result = float_decode(llr, 1, code, offset=0.5, close=close, gap=gap, second=second)
    expected = _layered_min_sum(parity_check, llr, 1, 0.5, close, gap, second)
    assert np.allclose(result.posterior, expected, rtol=0, atol=1e-9)
    assert not np.allclose(result.posterior, _layered_min_sum(parity_check, llr, 1, 0.5), rtol=0, atol=1e-9)


def test_quantized_decoder_rounds_saturates_and_returns_reference_units():
    seen = {}

    def recording(lc, budget, final, offset, code):
        seen.update(lc=lc, budget=budget, final=final, offset=offset)
        extrinsic = np.resize(np.array([-31, -3, 0, 5, 31]), N)
        return FloatDecodeResult(False, budget, lc.astype(float), (lc < 0).astype(np.uint8), extrinsic)

    x = np.resize(np.array([-20.0, -0.26, -0.24, 0.24, 0.26, 1.0, 20.0]), N)
    result = QuantizedDecoder(2.0, 3, decoder=recording)(x, 7, False)
    assert np.array_equal(seen["lc"][:7], [-31, -1, 0, 0, 1, 2, 31])
    assert (seen["budget"], seen["final"], seen["offset"]) == (7, False, 3)
    assert np.array_equal(result.extrinsic[:5], [-15.5, -1.5, 0.0, 2.5, 15.5])


def test_fixed_sector_follows_run_sector():
    for mode, snr, seeds in ((MODE_READER0, 8.25, [300000, 300007]), (MODE_JOINT, 5.3, [300000])):
        settings = setup(mode, snr)
        sectors = draw_sectors(mode, snr, seeds)
        for index in range(len(seeds)):
            reader1 = {}
            if mode == MODE_JOINT:
                reader1 = dict(samples1=sectors.samples1[index], erased1=sectors.erased1[index])
            expected = run_sector(sectors.samples[index], sectors.erased[index], settings.registers,
                                  keep_debug=False, **reader1)
            d = fixed_channel_metrics(sectors, index, settings.registers)
            got = fixed_sector(d, settings.registers)
            assert expected.passes > 1
            assert got == (expected.status, expected.dataword, expected.passes, expected.iterations)
            assert fixed_sector(d, settings.registers, pass_offsets=[settings.registers.offset]) == got


@pytest.fixture(scope="module")
def channel_llrs():
    settings = setup(MODE_READER0, 8.2)
    sectors = draw_sectors(MODE_READER0, 8.2, [400000])
    return detect(sectors.samples[0], sectors.erased[0], np.zeros(N, dtype=np.int64), settings.registers)


def _same(a, b):
    extrinsic = (a.extrinsic is None and b.extrinsic is None) or np.array_equal(a.extrinsic, b.extrinsic)
    return (a.converged, a.iterations, a.unsat, a.crc_ok) == (b.converged, b.iterations, b.unsat, b.crc_ok) \
        and np.array_equal(a.posterior, b.posterior) and extrinsic


def test_candidate_decoder_defaults_are_the_model(channel_llrs):
    for final in (False, True):
        assert _same(CandidateDecoder()(channel_llrs, 5, final, 2), decode(channel_llrs, 5, final, 2))
        assert _same(CandidateDecoder(hold_offset=True)(channel_llrs, 5, final, 2),
                     decode(channel_llrs, 5, final, 2))


def test_candidate_offsets(channel_llrs):
    # the late offset from the first iteration is that offset throughout
    assert _same(CandidateDecoder(late_offset=1, switch=1)(channel_llrs, 4, False, 3),
                 decode(channel_llrs, 4, False, 1))
    assert _same(CandidateDecoder(late_offset=1, switch=5)(channel_llrs, 4, False, 3),
                 decode(channel_llrs, 4, False, 3))
    late = CandidateDecoder(late_offset=1, switch=3)(channel_llrs, 4, False, 3)
    assert not np.array_equal(late.posterior, decode(channel_llrs, 4, False, 3).posterior)


def test_candidate_gap_rule(channel_llrs):
    # a threshold below every gap leaves OFFSET, one above every gap takes the close offset throughout
    assert _same(CandidateDecoder(close_offset=3, gap=-1)(channel_llrs, 4, False, 2),
                 decode(channel_llrs, 4, False, 2))
    assert _same(CandidateDecoder(close_offset=3, gap=31, second_offset=3)(channel_llrs, 4, False, 2),
                 decode(channel_llrs, 4, False, 3))
    result = CandidateDecoder(close_offset=3, gap=2)(channel_llrs, 4, False, 2)
    assert not np.array_equal(result.posterior, decode(channel_llrs, 4, False, 2).posterior)
    assert not np.array_equal(result.posterior, decode(channel_llrs, 4, False, 3).posterior)


def test_candidate_gap_rule_messages():
    rng = np.random.default_rng(74)
    q = rng.integers(-12, 13, (5, 256))
    state = CheckState(5)
    state.update(q)
    messages = CandidateDecoder(close_offset=4, gap=2, second_offset=1).messages(state, 2)
    close = 0
    for lane in range(256):
        magnitudes = list(np.abs(q[:, lane]))
        first = magnitudes.index(min(magnitudes))
        min1, min2 = sorted(magnitudes)[:2]
        close += min2 - min1 <= 2
        for position in range(5):
            if position == first:
                magnitude = max(min2 - 1, 0)
            else:
                magnitude = max(min1 - (4 if min2 - min1 <= 2 else 2), 0)
            negative = (np.sum(q[:, lane] < 0) - (q[position, lane] < 0)) % 2 == 1
            assert messages[position, lane] == (-magnitude if negative else magnitude)
    assert 0 < close < 256


def test_candidate_extrinsic_scale(channel_llrs):
    result = CandidateDecoder(escale=6)(channel_llrs, 3, False, 2)
    plain = decode(channel_llrs, 3, False, 2)
    assert np.array_equal(result.posterior, plain.posterior)
    difference = plain.posterior - channel_llrs
    assert np.array_equal(result.extrinsic, np.clip(np.floor(difference * 0.75 + 0.5), -31, 31))


def test_reference_runs_the_turbo_loop_of_the_registers(monkeypatch):
    from dataclasses import replace

    from mtmodel import accuracy

    seen = {}

    def recording(samples, erased, fp, **options):
        seen.update(options)
        return []

    monkeypatch.setattr(accuracy, "float_sectors", recording)
    settings = setup(MODE_READER0, 8.3)
    settings = replace(settings, registers=replace(settings.registers, pass_cap=5, iter_cap=33, budget=7))
    accuracy.reference_failures(draw_sectors(MODE_READER0, 8.3, []), settings, 0.8)
    assert (seen["pass_cap"], seen["iter_cap"], seen["budget"]) == (5, 33, 7)


def test_kept_messages_continue_the_float_decoder():
    code = default_code()
    rng = np.random.default_rng(72)
    codeword, _ = code.encode_payload(rng.bytes(4220))
    sigma = 0.9
    llr = 2.0 * ((1.0 - 2.0 * codeword) + rng.normal(0, sigma, N)) / sigma ** 2
    first = float_decode(llr, 2, code)
    assert not first.converged
    again = float_decode(llr, 1, code, messages=first.messages)
    assert np.allclose(again.posterior, float_decode(llr, 3, code).posterior, rtol=0, atol=1e-9)


def test_kept_check_state_continues_the_fixed_point_decoder(channel_llrs):
    decoder = CandidateDecoder(keep=True)
    first = decoder(channel_llrs, 2, False, 2)
    assert np.abs(first.posterior).max() < 127
    again = decoder(channel_llrs, 1, False, 2)
    straight = decode(channel_llrs, 3, False, 2)
    assert np.array_equal(again.posterior, straight.posterior)
    assert np.array_equal(again.extrinsic, straight.extrinsic)
