# ============================================================================
# test_bittrue.py : bit-true unit models against independent references
# ============================================================================

import math
from dataclasses import replace
from fractions import Fraction

import numpy as np
import pytest

from model.bittrue import eq, ffit, fft, llr, ls, map as mapper, tfit
from model.bittrue.chain import BitTrueChain
from model.channel import ChannelConfig
from model.firmware import frame_fft_shift
from model.float_rx import FloatReceiver, cpe_deviation, evm_db, maxlog_llr
from model.frame import (
    KIND_DATA,
    RE_DATA,
    RE_PILOT0,
    Frame,
    comb_layout,
    data_burst,
    single_pilot_frame,
    skip_symbols,
    two_layer_layout,
    worked_layout,
)
from model.link import run_link
from model.tx import FULL_SCALE, qam_map, quantize


def clip(value):
    return complex(np.clip(value.real, -32768, 32767), np.clip(value.imag, -32768, 32767))


# ----------------------------------------------------------------------------
# FFT against numpy.fft
# ----------------------------------------------------------------------------
@pytest.mark.parametrize("log2", [7, 8, 9, 10, 11, 12])
def test_fft_matches_numpy(log2):
    size = 1 << log2
    rng = np.random.default_rng(log2)
    for amplitude in (30000, 3000, 40):
        real = rng.integers(-amplitude, amplitude, size)
        imag = rng.integers(-amplitude, amplitude, size)
        _, _, exponent, _, (zi, zq) = fft.transform(real, imag, 0)
        reference = np.fft.fft(real + 1j * imag)
        error = np.abs((zi + 1j * zq) * 2.0**exponent - reference) ** 2
        sqnr = 10 * np.log10(np.mean(error) / np.mean(np.abs(reference) ** 2))
        # 18-bit stages halving at every stage lose about 3 dB per doubling
        assert sqnr < -48 - 3 * (12 - log2)


def test_fft_output_scale_and_clip():
    rng = np.random.default_rng(3)
    real = rng.integers(-20000, 20000, 256)
    imag = rng.integers(-20000, 20000, 256)
    for shift in (0, 4, 8, 15):
        yi, yq, exponent, clipped, (zi, zq) = fft.transform(real, imag, shift)
        scaled = np.fft.fft(real + 1j * imag) / 2.0**shift
        inside = (np.abs(scaled.real) < 32000) & (np.abs(scaled.imag) < 32000)
        assert np.max(np.abs(yi[inside] - scaled.real[inside])) <= 1 + 3 * 2.0 ** (exponent - shift)
        expected_clips = np.sum((np.abs(scaled.real) > 32768.5 + 8) | (np.abs(scaled.imag) > 32768.5 + 8))
        assert clipped >= expected_clips
        assert np.all(np.abs(yi) <= 32768) and np.all(np.abs(yq) <= 32768)


def test_fft_input_shift():
    assert fft.input_shift(0) == 15
    assert fft.input_shift(1) == 14
    assert fft.input_shift(0x4000) == 0
    assert fft.input_shift(0x8000) == 0
    assert fft.input_shift(0x2000) == 1


# ----------------------------------------------------------------------------
# Ramp phasor and raw estimate against floating point
# ----------------------------------------------------------------------------
def test_ramp_phasor_within_half_lsb():
    for u in range(4096):
        c, s = mapper.ramp_phasor(u)
        angle = 2 * np.pi * u / 4096
        assert abs(c - 16384 * np.cos(angle)) <= 0.5 and abs(s - 16384 * np.sin(angle)) <= 0.5, f"u = {u}"


def test_raw_estimate_within_one_lsb():
    rng = np.random.default_rng(9)
    for boost in (1.0, 4 / 3, np.sqrt(2)):
        word = ls.rboost_word(boost)
        for _ in range(200):
            seq = int(rng.integers(0, 8))
            value = complex(rng.integers(-20000, 20000), rng.integers(-20000, 20000))
            out = ls.raw_estimate(value.real, value.imag, seq, word)
            expected = clip(value * np.exp(-1j * np.pi * seq / 4) * word / 16384)
            assert abs(out[0] - expected.real) <= 1.5 and abs(out[1] - expected.imag) <= 1.5


# ----------------------------------------------------------------------------
# Fits against numpy.linalg.lstsq (acceptance: within one LSB)
# ----------------------------------------------------------------------------
@pytest.mark.parametrize("period,rot", [(1, 0b1111), (2, 0b0101), (2, 0b1010), (4, 0b0001), (3, 0b0011)])
def test_time_fit_matches_lstsq(period, rot):
    rng = np.random.default_rng(period * 16 + rot)
    for la in range(0, 7):
        for lb in range(0, 14 - la):
            slope, intercept, count = tfit.shape_weights(la, lb, rot, period)
            terms = tfit.shape_terms(la, lb, rot, period)
            if count < 2:
                continue
            pilots = {i: (int(rng.integers(-30000, 30000)), int(rng.integers(-30000, 30000))) for i, _ in terms}
            value, residual = tfit.fit_stream(pilots, slope, intercept, lb)
            times = np.array([t for _, t in terms], dtype=float)
            samples = np.array([complex(*pilots[i]) for i, _ in terms])
            design = np.stack([times, np.ones_like(times)], axis=1)
            solution, lsq_residual, _, _ = np.linalg.lstsq(design, samples, rcond=None)
            fitted = clip(solution[1])
            assert abs(value[0] - fitted.real) <= 1.0
            assert abs(value[1] - fitted.imag) <= 1.0


@pytest.mark.parametrize("snr,bias_db", [(0, 0.01), (20, 0.02), (30, 0.1)])
def test_time_fit_residual_precision(snr, bias_db):
    # pilots of magnitude 8000 on a sloped line, noise at snr
    rng = np.random.default_rng(snr)
    ratios = []
    for period, rot in [(1, 0b1111), (2, 0b0101), (2, 0b1010)]:
        for la in range(7):
            for lb in range(14 - la):
                slope, intercept, count = tfit.shape_weights(la, lb, rot, period)
                if count < 3:
                    continue
                terms = tfit.shape_terms(la, lb, rot, period)
                times = np.array([t for _, t in terms], dtype=float)
                line = 8000 * np.exp(2j * np.pi * rng.random()) + 300 * times * np.exp(2j * np.pi * rng.random())
                noise = 8000 * 10 ** (-snr / 20) / np.sqrt(2) * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
                samples = np.round(line + noise)
                pilots = {i: (int(v.real), int(v.imag)) for (i, _), v in zip(terms, samples)}
                _, residual = tfit.fit_stream(pilots, slope, intercept, lb)
                design = np.stack([times, np.ones(count)], axis=1)
                solution = np.linalg.lstsq(design, samples, rcond=None)[0]
                ratios.append(residual / 64 / np.sum(np.abs(samples - design @ solution) ** 2))
    assert abs(10 * np.log10(np.mean(ratios))) <= bias_db


@pytest.mark.parametrize("amplitude", [4000, 8000, 16000])
def test_frequency_fit_matches_lstsq(amplitude):
    rng = np.random.default_rng(amplitude)
    for size in (8, 14, 16, 32):
        for count in range(1, min(8, size // 2) + 1):
            positions = np.sort(rng.choice(size, count, replace=False))
            values = [
                (int(rng.integers(-amplitude, amplitude)), int(rng.integers(-amplitude, amplitude)))
                for _ in positions
            ]
            weight_a, weight_b = ffit.weight_set(positions)
            out = ffit.channel(values, weight_a, weight_b, range(size))
            samples = np.array([complex(*v) for v in values])
            if count == 1:
                expected = np.full(size, samples[0])
            else:
                design = np.stack([np.ones(count), positions], axis=1)
                solution = np.linalg.lstsq(design, samples, rcond=None)[0]
                expected = solution[0] + solution[1] * np.arange(size)
            expected = np.clip(expected.real, -32768, 32767) + 1j * np.clip(expected.imag, -32768, 32767)
            got = np.array([complex(*h) for h in out])
            assert np.max(np.abs(got.real - expected.real)) <= 1.0
            assert np.max(np.abs(got.imag - expected.imag)) <= 1.0


def test_noise_estimate_is_mean_of_scaled_residuals():
    recip = tfit.recip_table()
    residuals = [640000, 1280000, 64 * 5000]
    scale = 16384 // 2
    scaled = [tfit.scaled_residual(r, scale) for r in residuals]
    noise = tfit.noise_estimate(scaled, recip)
    assert noise == pytest.approx(np.mean(residuals) / 64 / 2, rel=1e-4)
    assert tfit.noise_estimate([], recip) is None


# ----------------------------------------------------------------------------
# Fixed-point chain against the floating-point model (acceptance: 0.3 dB)
# ----------------------------------------------------------------------------
@pytest.mark.parametrize("snr", [0, 10, 20, 30])
def test_chain_channel_mse_within_0p3_db(snr):
    layout = worked_layout(256, 12)
    frame = Frame(
        fft_log2=8,
        guard=1,
        layout=layout,
        symbols=skip_symbols(1) + data_burst(10, mod=(1, 1)),
        lookback=4,
        lookahead=5,
    )
    link = run_link(frame, 2, ChannelConfig(profile="pedestrian", snr_db=snr, seed=40 + snr), backoff_db=12)
    floating = FloatReceiver(frame, 2).run(link.received, link.window_start)
    shift = 4
    fixed = BitTrueChain(frame, 2, fft_shift=shift).run(link.received, link.window_start)
    scale = np.sqrt(frame.fft_size) / 2**shift
    error_float = []
    error_fixed = []
    for index, result in floating.items():
        reference = link.references[index][:, :, result.data_sc].transpose(2, 0, 1)
        error_float.append(np.mean(np.abs(result.channel - reference) ** 2))
        error_fixed.append(np.mean(np.abs(fixed[index].channel / scale - reference) ** 2))
    gap = 10 * np.log10(np.mean(error_fixed) / np.mean(error_float))
    assert abs(gap) <= 0.3


# ----------------------------------------------------------------------------
# CPE sums
# ----------------------------------------------------------------------------
def nearest(numerator):
    """numerator / 256 rounded to nearest, ties upwards, in exact integers."""
    return math.floor(Fraction(numerator, 256) + Fraction(1, 2))


def test_cpe_terms_round_to_nearest():
    rng = np.random.default_rng(12)
    edges = [(-32768, -32768), (-32768, 32767), (32767, 32767), (0, 0), (1, 128), (-1, 128), (1, 127), (-1, 129)]
    pairs = []
    for ri, fi in edges:
        pairs.append(((ri, 0), (fi, 0)))
        pairs.append(((0, ri), (fi, 0)))
    for _ in range(500):
        raw = tuple(int(v) for v in rng.integers(-32768, 32768, 2))
        fit = tuple(int(v) for v in rng.integers(-32768, 32768, 2))
        pairs.append((raw, fit))
    floored = 0
    for (ri, rq), (fi, fq) in pairs:
        x, y = ls.cpe_sums([((ri, rq), (fi, fq))])
        assert x == nearest(ri * fi + rq * fq), f"X of {(ri, rq)} and {(fi, fq)}"
        assert y == nearest(rq * fi - ri * fq), f"Y of {(ri, rq)} and {(fi, fq)}"
        floored += x != (ri * fi + rq * fq) // 256
    assert floored > len(pairs) // 4
    assert ls.cpe_sums([((1, 0), (128, 0))]) == (1, 0)
    assert ls.cpe_sums([((-1, 0), (128, 0))]) == (0, 0)
    assert ls.cpe_sums([((0, 1), (-129, 0))]) == (0, -1)
    x, y = ls.cpe_sums(pairs)
    assert (x, y) == (sum(ls.cpe_sums([pair])[0] for pair in pairs), sum(ls.cpe_sums([pair])[1] for pair in pairs))


def test_cpe_antenna_set():
    # pair (a, k) of antenna a and beat k has raw and fit (256 + 16 * (4a + k), 0),
    # so E_L is zero, the fit powers are close and the lower antennas take part
    def value(a, k):
        return 256 + 16 * (4 * a + k)

    def beats(counts):
        return [[((value(a, k), 0), (value(a, k), 0)) for k in range(count)] for a, count in enumerate(counts)]

    def sums(counts, stride):
        choice = ls.cpe_choice(beats(counts), stride)
        assert choice.every_antenna
        return choice.x, choice.y

    def expected(counts, stride):
        taken = [(a, k) for a, count in enumerate(counts[:-1]) for k in range(count)]
        taken += [(len(counts) - 1, k) for k in range(min(stride, counts[-1]))]
        return sum(nearest(value(a, k) ** 2) for a, k in taken), 0

    for counts, stride in (([3, 2, 4, 5], 2), ([3, 4], 1), ([3, 4], 4), ([2, 1], 3), ([2, 0], 2)):
        assert sums(counts, stride) == expected(counts, stride), (counts, stride)
    assert sums([4], 1) == (sum(nearest(value(0, k) ** 2) for k in range(4)), 0)


def test_cpe_power_terms_round_to_nearest():
    rng = np.random.default_rng(13)
    for _ in range(500):
        raw = tuple(int(v) for v in rng.integers(-32768, 32768, 2))
        fit = tuple(int(v) for v in rng.integers(-32768, 32768, 2))
        x, _, p, e, q = ls.cpe_terms(raw, fit)
        assert p == nearest(fit[0] ** 2 + fit[1] ** 2)
        assert e == nearest((raw[0] - fit[0]) ** 2 + (raw[1] - fit[1]) ** 2)
        assert q == (x - p) ** 2
    assert ls.cpe_terms((0, 0), (11, 0))[2:4] == (0, 0)
    assert ls.cpe_terms((0, 0), (12, 0))[2:4] == (1, 1)
    assert ls.cpe_terms((256 + 1, 0), (256, 0))[4] == 1


def rule_beats(lower_fit, lower_length=3, highest_count=8, antennas=4):
    """Beats of the lower antennas with raw and fit (lower_fit, 0), so E_L is
    zero, and of the highest antenna with raw (2048, k + 1) and fit
    (2048, 0) at beat k, so each highest beat has its own Y and Q_H is
    zero."""
    lower = [[((lower_fit, 0), (lower_fit, 0))] * lower_length for _ in range(antennas - 1)]
    highest = [((2048, k + 1), (2048, 0)) for k in range(highest_count)]
    return lower + [highest]


def rule_y(count):
    """Y of the first count beats of rule_beats' highest antenna."""
    return sum(nearest(2048 * (k + 1)) for k in range(count))


def test_cpe_rule_power_ratio():
    # p = 16384 per highest beat, so the lower antennas take part from a
    # fit power of 1024 per beat, a fit of 512 (p = 1024) and not 511
    # (p = 1020). Without them the highest antenna, whose Q_H is zero,
    # forms the CPE at its fourth beat or the t-th if that is later.
    for fit, every in ((2048, True), (512, True), (511, False), (0, False)):
        for stride in (1, 2, 4):
            choice = ls.cpe_choice(rule_beats(fit, lower_length=1, antennas=2), stride)
            p = nearest(fit**2)
            count = stride if every else max(stride, 4)
            assert (choice.lower_power, choice.lower_error, choice.lower_beats) == (p, 0, 1), fit
            assert (choice.highest_power, choice.highest_beats) == (count * 16384, count), fit
            assert choice.every_antenna == (16 * stride * p >= 16384 * stride) == every, (fit, stride)
            assert choice.highest_sums == (count * nearest(2048 * 2048), rule_y(count))
            assert choice.lower_sums == (p, 0)
            assert choice.y == rule_y(count), (fit, stride)
            assert choice.x == count * nearest(2048 * 2048) + (p if every else 0), (fit, stride)


def test_cpe_rule_signal():
    # three lower beats of fit (2048, 0), p = 16384 each, with raw
    # (2048 + d, 0): E_L = 3 * nearest(d^2) against P_L = 3 * 16384, so
    # they take part up to e = 2048, an error d of 724 (e = 2048) and not
    # 725 (e = 2053)
    for error, every in ((0, True), (700, True), (724, True), (725, False), (2000, False)):
        beats = rule_beats(2048, lower_length=1)
        beats[:-1] = [[((2048 + error, 0), (2048, 0))] for _ in range(3)]
        choice = ls.cpe_choice(beats, 4)
        e = nearest(error**2)
        assert (choice.lower_power, choice.lower_error) == (3 * 16384, 3 * e), error
        assert choice.every_antenna == (16384 >= 8 * e) == every, error
        assert choice.highest_beats == 4 and choice.y == rule_y(4), error


def test_cpe_rule_counts_beats():
    # three lower antennas of three beats and a highest antenna of two or
    # eight: n_L = 9, and n_H is the stride or the highest antenna's beats
    for highest_count, stride, count in ((8, 4, 4), (2, 4, 2), (8, 1, 1)):
        choice = ls.cpe_choice(rule_beats(600, highest_count=highest_count), stride)
        assert (choice.lower_beats, choice.lower_power) == (9, 9 * nearest(600**2))
        assert (choice.highest_beats, choice.highest_power) == (count, count * 16384)
        assert choice.every_antenna and choice.y == rule_y(count)
    # 9 beats of p = 1024 against 4 of 16384 sit exactly on the ratio
    assert ls.cpe_choice(rule_beats(512), 4).every_antenna
    assert not ls.cpe_choice(rule_beats(511), 4).every_antenna


def precision_beats(errors, lower_length=3):
    """Lower antennas with a zero fit, which never take part, and a highest
    antenna whose beat k has fit (2048, 0) and raw (2048 + errors[k], k + 1),
    so u = 8 * errors[k]."""
    lower = [[((2048, 0), (0, 0))] * lower_length for _ in range(3)]
    return lower + [[((2048 + error, k + 1), (2048, 0)) for k, error in enumerate(errors)]]


def formed_beat(errors, stride):
    """The beat that forms a CPE of precision_beats' highest antenna alone,
    and Q_H there, from q = (8 * error)^2 in exact integers."""
    spread = [64 * error**2 for error in errors]
    first = min(stride, len(errors))
    for count in range(first, len(errors) + 1):
        if count >= 4 and (count * 16384) ** 2 >= 2**12 * sum(spread[:count]):
            return count, sum(spread[:count])
    return len(errors), sum(spread)


def test_cpe_rule_precision():
    # p = 16384 per beat and q = 64 * error^2, so n beats of equal error
    # pass P_H^2 >= 2^12 * Q_H from n >= error^2 / 1024: an error of 64
    # passes at the fourth beat, 70 at the fifth and 78 at the sixth
    for error, formed in ((0, 4), (64, 4), (70, 5), (78, 6), (200, 8)):
        choice = ls.cpe_choice(precision_beats([error] * 8), 4)
        assert formed_beat([error] * 8, 4) == (formed, choice.highest_spread), error
        assert not choice.every_antenna and choice.lower_power == 0, error
        assert (choice.highest_beats, choice.alone_beats) == (formed, formed), error
        assert choice.highest_power == formed * 16384, error
        assert (choice.x, choice.y) == (formed * nearest(2048 * (2048 + error)), rule_y(formed)), error
        assert choice.highest_sums == (choice.x, choice.y) == choice.alone_sums, error

    # the test needs four beats, also at a stride of one or two
    for stride in (1, 2):
        assert ls.cpe_choice(precision_beats([0] * 8), stride).highest_beats == 4

    # the test runs from the t-th beat on, on the sums up to each beat, so
    # noisy first beats hold it back until quiet later ones bring it in
    errors = [300, 300] + [0] * 30
    choice = ls.cpe_choice(precision_beats(errors), 2)
    assert (choice.highest_beats, choice.highest_spread) == formed_beat(errors, 2)
    assert 4 < choice.highest_beats < len(errors)

    # a highest antenna that ends first forms the CPE at its last beat
    for count in (2, 3):
        choice = ls.cpe_choice(precision_beats([0] * count), 4)
        assert (choice.highest_beats, choice.alone_beats) == (count, count)

    # with both lower-antenna tests the CPE is formed at the t-th beat, whatever Q_H
    beats = precision_beats([200] * 8)
    beats[:-1] = [[((2048, 0), (2048, 0))] * 3 for _ in range(3)]
    choice = ls.cpe_choice(beats, 4)
    assert choice.every_antenna and choice.highest_beats == 4 and choice.alone_beats == 8
    assert (choice.x, choice.y) == choice.every_sums != choice.alone_sums


def test_cpe_rule_exact_ratio():
    # the integer tests against the ratios per beat in exact fractions, on
    # random sums up to the widths of the datasheet
    rng = np.random.default_rng(21)
    cases = [(1, 1024, 0, 1, 16384), (1, 1023, 0, 1, 16384), (1, 1024, 129, 1, 16384), (3072, 0, 0, 8, 0), (12, 5, 0, 0, 0)]
    for _ in range(3000):
        lower_beats = int(rng.integers(1, 3073))
        highest_beats = int(rng.integers(1, 9))
        highest_power = int(rng.integers(0, highest_beats * 2**23 + 1))
        ratio = Fraction(int(rng.integers(1, 4000)), 4000 * 16)
        lower_power = int(Fraction(highest_power * lower_beats, highest_beats) * ratio * 2)
        lower_error = int(rng.integers(0, max(1, lower_power // 4)))
        cases.append((lower_beats, lower_power, lower_error, highest_beats, highest_power))
    chosen = 0
    for lower_beats, lower_power, lower_error, highest_beats, highest_power in cases:
        got = ls.lower_take_part(lower_beats, lower_power, lower_error, highest_beats, highest_power)
        carry = Fraction(lower_power) >= 8 * Fraction(lower_error)
        if lower_beats and highest_beats:
            share = 16 * Fraction(lower_power, lower_beats) >= Fraction(highest_power, highest_beats)
        else:
            share = 16 * highest_beats * lower_power >= lower_beats * highest_power
        assert got == (carry and share), (lower_beats, lower_power, lower_error, highest_beats, highest_power)
        chosen += got
    assert 0 < chosen < len(cases)

    # the precision test against an angle deviation of at most 1/64 rad
    # from four beats on
    passed = 0
    for _ in range(3000):
        beats = int(rng.integers(1, 2048))
        power = int(rng.integers(1, 2**34))
        spread = int(rng.integers(0, max(1, power * power >> 11)))
        got = ls.highest_precise(beats, power, spread)
        assert got == (beats >= 4 and Fraction(spread, power * power) <= Fraction(1, 64**2)), (beats, power, spread)
        passed += got
    assert 0 < passed < 3000
    assert ls.highest_precise(4, 0, 0) and not ls.highest_precise(3, 0, 0)


def test_cpe_rule_one_antenna_and_empty_beats():
    # one antenna sums every beat, whatever the stride
    one = ls.cpe_choice(rule_beats(0, antennas=1), 2)
    assert (one.x, one.y) == (8 * nearest(2048 * 2048), rule_y(8)) and one.every_antenna

    # an empty first beat forms a zero CPE, also when later antennas have beats
    for beats in ([[], [], []], [[]], [[], [], rule_beats(0)[-1]]):
        choice = ls.cpe_choice(beats, 4)
        assert (choice.x, choice.y, choice.empty_first) == (0, 0, True)

    # an empty highest antenna after lower antennas with pilots: n_H = 0 and
    # P_H = 0, so the lower antennas take part alone when they carry signal
    choice = ls.cpe_choice(rule_beats(700)[:-1] + [[]], 4)
    assert (choice.highest_beats, choice.highest_power) == (0, 0) and choice.every_antenna
    assert (choice.x, choice.y) == (9 * nearest(700 * 700), 0) and not choice.empty_first
    # and otherwise the empty highest antenna forms a zero CPE
    choice = ls.cpe_choice(precision_beats([]), 4)
    assert not choice.every_antenna and (choice.x, choice.y, choice.highest_beats) == (0, 0, 0)


def burst_frame(symbols):
    layout = comb_layout(128, 6, 1)
    return Frame(fft_log2=7, guard=1, layout=layout, symbols=symbols, num_layer=1, lookback=4, lookahead=4)


def low_snr_link(bursts, snr_db=8, antennas=4, seed=4):
    symbols = skip_symbols(1)
    for length in bursts:
        symbols += data_burst(length, mod=(0, 0))
    frame = burst_frame(symbols + skip_symbols(1))
    link = run_link(frame, antennas, ChannelConfig(profile="flat", snr_db=snr_db, static=True, seed=seed), backoff_db=12)
    return frame, link


def independent_sums(chain, frame, index, result, every, count=None):
    """X and Y from the history and fits by exact fractions, with every beat
    of the lower antennas when every is true and the first count pilots of
    the highest antenna, by default those of its first allocated cluster."""
    layout = frame.layout
    row = frame.burst_symbol_index()[index] % layout.period
    if count is None:
        count = int(np.sum(layout.pattern[row, : layout.cluster_size] >= RE_PILOT0))
    x = 0
    y = 0
    for ant in range(chain.num_ant):
        if ant < chain.num_ant - 1 and not every:
            continue
        taken = 0
        for ordinal, cluster in enumerate(layout.allocated_clusters()):
            scs = layout.cluster_scs(cluster)
            for number, (position, layer) in enumerate(chain.streams):
                if layout.pattern[row, position] != RE_PILOT0 + layer:
                    continue
                if ant == chain.num_ant - 1 and taken == count:
                    continue
                taken += 1
                (ri, rq), (fi, fq) = chain.history[(index, ant)][scs[position]], result.values[(ant, ordinal, number)]
                x += nearest(ri * fi + rq * fq)
                y += nearest(rq * fi - ri * fq)
    return x, y


@pytest.mark.parametrize("bursts", [(6,), (5, 5)])
def test_chain_low_snr_every_antenna(bursts):
    # balanced antennas at 8 dB: the lower antennas take part in every
    # symbol, the first of a burst included, and the float receiver agrees
    frame, link = low_snr_link(bursts)
    chain = BitTrueChain(frame, 4, fft_shift=frame_fft_shift(frame))
    results = chain.run(link.received, link.window_start)
    floating = FloatReceiver(frame, 4).run(link.received, link.window_start)
    assert len(results) == sum(bursts)
    for index, result in sorted(results.items()):
        choice = result.cpe_choice
        assert choice.every_antenna, f"symbol {index}"
        assert (choice.lower_beats, choice.highest_beats) == (3 * 4 * 6, 4), f"symbol {index}"
        assert result.cpe_sums == independent_sums(chain, frame, index, result, True)
        assert result.cpe_sums != independent_sums(chain, frame, index, result, False)
        assert floating[index].cpe_every_antenna, f"symbol {index}"


def pilot_free_link(pattern_rows, bursts, snr_db, fade_db=None, turns=None, seed=4):
    """low_snr_link's frame with PERIOD 2: pattern_rows holds True for the
    row that keeps the pilots. With fade_db the lower antennas are faded
    as in faded_link, and turns gives a common phase turn in degrees per
    data symbol."""
    frame, _ = low_snr_link(bursts)
    pilots = frame.layout.pattern[0]
    empty = np.full_like(pilots, RE_DATA)
    frame.layout.period = 2
    frame.layout.pattern = np.vstack([pilots if row else empty for row in pattern_rows])
    if fade_db is None:
        link = run_link(frame, 4, ChannelConfig(profile="flat", snr_db=snr_db, static=True, seed=seed), backoff_db=12)
        return frame, link, link.received
    link = run_link(frame, 4, ChannelConfig(profile="flat", static=True, seed=seed))
    clean = link.received
    if turns is not None:
        data = [i for i, symbol in enumerate(frame.symbols) if symbol.kind == KIND_DATA]
        clean = clean.copy()
        for index, degrees in zip(data, turns):
            start = int(link.signal.symbol_start[index])
            clean[:, start : start + frame.symbol_length] *= np.exp(1j * np.radians(degrees))
    rng = np.random.default_rng(seed)
    gains = np.full(4, 10 ** (-fade_db / 20))
    gains[-1] = 1.0
    noisy = clean * gains[:, None]
    sigma = np.sqrt(np.mean(np.abs(noisy[-1]) ** 2) * 10 ** (-snr_db / 10) / 2)
    noisy = noisy + sigma * (rng.standard_normal(noisy.shape) + 1j * rng.standard_normal(noisy.shape))
    gain = FULL_SCALE * 10 ** (-12 / 20) / np.sqrt(np.mean(np.abs(noisy[-1]) ** 2))
    received, _ = quantize(noisy, None, gain=gain)
    return frame, link, received


def independent_choice(chain, frame, index, result):
    """Whether every antenna takes part, from P_L, E_L and n_L over the lower
    antennas and P_H and n_H over the highest antenna's first cluster,
    summed from the history and fits with exact rounding."""
    layout = frame.layout
    row = frame.burst_symbol_index()[index] % layout.period
    stride = int(np.sum(layout.pattern[row, : layout.cluster_size] >= RE_PILOT0))
    sums = {"lower": [0, 0, 0], "highest": [0, 0, 0]}
    for ant in range(chain.num_ant):
        side = "highest" if ant == chain.num_ant - 1 else "lower"
        for ordinal, cluster in enumerate(layout.allocated_clusters()):
            scs = layout.cluster_scs(cluster)
            for number, (position, layer) in enumerate(chain.streams):
                if layout.pattern[row, position] != RE_PILOT0 + layer:
                    continue
                if side == "highest" and sums[side][2] == stride:
                    continue
                (ri, rq), (fi, fq) = chain.history[(index, ant)][scs[position]], result.values[(ant, ordinal, number)]
                sums[side][0] += nearest(fi * fi + fq * fq)
                sums[side][1] += nearest((ri - fi) ** 2 + (rq - fq) ** 2)
                sums[side][2] += 1
    (lower_power, lower_error, lower_beats), (highest_power, _, highest_beats) = sums["lower"], sums["highest"]
    carry = Fraction(lower_power) >= 8 * Fraction(lower_error)
    return carry and 16 * Fraction(lower_power, lower_beats) >= Fraction(highest_power, highest_beats)


@pytest.mark.parametrize("pattern_rows", [(True, False), (False, True)])
@pytest.mark.parametrize("snr_db", [12, 2])
def test_chain_pilot_free_rows(pattern_rows, snr_db):
    # rows without pilots have an empty first beat and a zero CPE, whatever
    # came before them in the burst. The rows with pilots on balanced
    # antennas take every antenna at 12 dB. At 2 dB the signal test leaves
    # the lower antennas out where their fits give the own pilot a small
    # weight, and the highest antenna then stands alone through the beat
    # that the precision test or its last beat gives. The float receiver
    # makes the same choices.
    bursts = (7, 7)
    frame, link, received = pilot_free_link(pattern_rows, bursts, snr_db)
    chain = BitTrueChain(frame, 4, fft_shift=frame_fft_shift(frame))
    results = chain.run(received, link.window_start)
    floating = FloatReceiver(frame, 4).run(received, link.window_start)
    rows = frame.burst_symbol_index()
    assert len(results) == sum(bursts)
    found = set()
    for index, result in sorted(results.items()):
        choice = result.cpe_choice
        if pattern_rows[rows[index] % 2]:
            every = independent_choice(chain, frame, index, result)
            found.add(every)
            assert choice.every_antenna == every and not choice.empty_first, f"symbol {index}"
            assert floating[index].cpe_every_antenna == every, f"symbol {index}"
            assert floating[index].cpe_power[5] == choice.highest_beats, f"symbol {index}"
            beats = pilot_beats(chain, frame, index, result)
            if not every:
                precise = ls.highest_precise(choice.highest_beats, choice.highest_power, choice.highest_spread)
                assert precise or choice.highest_beats == len(beats[-1]), f"symbol {index}"
            assert result.cpe_sums == independent_sums(chain, frame, index, result, every, choice.highest_beats)
        else:
            assert choice.empty_first and result.cpe_sums == (0, 0), f"symbol {index}"
            assert floating[index].cpe == 0.0 and floating[index].cpe_power is None, f"symbol {index}"
    assert found == ({True} if snr_db == 12 else {True, False})


def pilot_beats(chain, frame, index, result):
    """(raw, fit) pairs of every antenna of one symbol, from the history
    and the fitted stream values."""
    layout = frame.layout
    row = frame.burst_symbol_index()[index] % layout.period
    beats = []
    for ant in range(chain.num_ant):
        pairs = []
        for ordinal, cluster in enumerate(layout.allocated_clusters()):
            scs = layout.cluster_scs(cluster)
            for number, (position, layer) in enumerate(chain.streams):
                if layout.pattern[row, position] == RE_PILOT0 + layer:
                    pairs.append((chain.history[(index, ant)][scs[position]], result.values[(ant, ordinal, number)]))
        beats.append(pairs)
    return beats


# A symbol whose CPE rests on pilots of known SNR must be turned back within
# this many standard deviations of the angle of that CPE.
TURN_SIGMAS = 4


def test_chain_pilot_free_rows_faded_highest_alone():
    # odd rows without pilots, the lower antennas 40 dB down and 30 dB on
    # the highest, with a common phase turn per symbol. Every symbol with
    # pilots leaves the lower antennas out and takes the highest antenna's
    # pilots until its sum is precise, the float receiver chooses alike,
    # and every such symbol is turned back onto the sent points within
    # TURN_SIGMAS standard deviations of a CPE of those pilots.
    turns = (3.0, -4.0, 5.0, -2.5, 4.0, -3.0, 2.0)
    snr_db = 30
    frame, link, received = pilot_free_link((True, False), (7,), snr_db, fade_db=40, turns=turns, seed=5)
    chain = BitTrueChain(frame, 4, fft_shift=frame_fft_shift(frame))
    results = chain.run(received, link.window_start)
    floating = FloatReceiver(frame, 4).run(received, link.window_start)
    rows = frame.burst_symbol_index()
    piloted = [index for index in sorted(results) if rows[index] % 2 == 0]
    assert len(piloted) == 4
    for index in piloted:
        result = results[index]
        choice = result.cpe_choice
        assert not choice.every_antenna and choice.highest_beats >= 4, f"symbol {index}"
        assert ls.highest_precise(choice.highest_beats, choice.highest_power, choice.highest_spread), f"symbol {index}"
        assert not floating[index].cpe_every_antenna, f"symbol {index}"
        assert floating[index].cpe_power[5] == choice.highest_beats, f"symbol {index}"
        assert ls.cpe_choice(pilot_beats(chain, frame, index, result), 4) == choice
        assert result.cpe_sums == independent_sums(chain, frame, index, result, False, choice.highest_beats)
        limit = TURN_SIGMAS * np.degrees(cpe_deviation(snr_db, frame.layout.boost[0], choice.highest_beats))
        sent = qam_map(link.signal.bits[index][0], 2)
        turn = np.degrees(np.angle(np.vdot(sent, result.symbols[:, 0])))
        assert abs(turn) <= limit, f"symbol {index} turned by {turn:.2f} degrees, limit {limit:.2f}"


def test_chain_faded_lower_antennas_highest_alone():
    # one pilot per cluster: the CPE rests on the highest antenna's first
    # pilots, at least four. The first symbol's fit window holds two
    # pilots, so its fits meet the raw pilots, Q_H is zero and the CPE is
    # formed at the fourth pilot with a zero angle.
    frame = single_pilot_frame(7, 6, seed=7)
    link, received = faded_link(frame, 4)
    chain = BitTrueChain(frame, 4, fft_shift=frame_fft_shift(frame))
    results = chain.run(received, link.window_start)
    floating = FloatReceiver(frame, 4).run(received, link.window_start)
    for index, result in results.items():
        choice = result.cpe_choice
        assert not choice.every_antenna, f"symbol {index}"
        assert not floating[index].cpe_every_antenna, f"symbol {index}"
        assert floating[index].cpe_power[5] == choice.highest_beats, f"symbol {index}"
        assert result.cpe_sums == independent_sums(chain, frame, index, result, False, choice.highest_beats)
        if index == 1:
            assert (choice.highest_beats, choice.highest_spread, choice.y) == (4, 0, 0)


def faded_link(frame, antennas, snr_db=40, fade_db=40, seed=2):
    """The highest antenna at snr_db, every lower one fade_db weaker with the
    same noise, quantized 12 dB below full scale on the highest antenna."""
    link = run_link(frame, antennas, ChannelConfig(profile="flat", static=True, seed=seed))
    rng = np.random.default_rng(seed)
    gains = np.full(antennas, 10 ** (-fade_db / 20))
    gains[-1] = 1.0
    sigma = np.sqrt(10 ** (-snr_db / 10) / 2)
    noisy = link.received * gains[:, None]
    noisy = noisy + sigma * (rng.standard_normal(noisy.shape) + 1j * rng.standard_normal(noisy.shape))
    gain = FULL_SCALE * 10 ** (-12 / 20) / np.sqrt(np.mean(np.abs(noisy[-1]) ** 2))
    received, _ = quantize(noisy, None, gain=gain)
    return link, received


@pytest.mark.parametrize("antennas", [2, 4])
def test_cpe_with_faded_lower_antennas(antennas):
    # The lower antennas hold the signal near the noise, so the CPE must rest
    # on the highest antenna's pilots, whose angle is within TURN_SIGMAS
    # standard deviations of zero.
    snr_db = 40
    frame = single_pilot_frame(7, 11, seed=7)
    link, received = faded_link(frame, antennas, snr_db=snr_db)
    chain = BitTrueChain(frame, antennas, fft_shift=frame_fft_shift(frame))
    results = chain.run(received, link.window_start)
    floating = FloatReceiver(frame, antennas).run(received, link.window_start)
    assert len(results) == 11
    for index, result in results.items():
        assert not result.cpe_choice.every_antenna, f"symbol {index}"
        limit = TURN_SIGMAS * cpe_deviation(snr_db, frame.layout.boost[0], result.cpe_choice.highest_beats)
        angle, _ = ls.cpe_reference(*result.cpe_sums)
        assert min(angle, 65536 - angle) <= limit * 65536 / (2 * np.pi), f"symbol {index}: CPE angle {angle}"
        assert abs(floating[index].cpe) <= limit, f"symbol {index}: float CPE {floating[index].cpe}"
        hard = (result.llr[0] < 0).astype(int)
        assert np.array_equal(hard, link.signal.bits[index][0]), f"symbol {index}"


def test_cpe_one_antenna_sums_every_beat():
    frame = single_pilot_frame(7, 4, seed=7)
    link = run_link(frame, 1, ChannelConfig(profile="flat", snr_db=30, static=True, seed=9), backoff_db=12)
    chain = BitTrueChain(frame, 1, fft_shift=frame_fft_shift(frame))
    results = chain.run(link.received, link.window_start)
    for index, result in results.items():
        pairs = []
        for ordinal, cluster in enumerate(frame.layout.allocated_clusters()):
            sc = frame.layout.cluster_scs(cluster)[8]
            pairs.append((chain.history[(index, 0)][sc], result.values[(0, ordinal, 0)]))
        x = sum(nearest(ri * fi + rq * fq) for (ri, rq), (fi, fq) in pairs)
        y = sum(nearest(rq * fi - ri * fq) for (ri, rq), (fi, fq) in pairs)
        assert result.cpe_sums == (x, y)
        assert len(pairs) == 6


def test_cpe_highest_antenna_first_cluster():
    # two layers with four pilots per cluster and row, balanced at 30 dB:
    # every lower beat and the four pilots of the highest antenna's first
    # allocated cluster, in position order
    frame = chain_frame(2, (1, 1), 3)
    link = run_link(frame, 4, ChannelConfig(profile="flat", snr_db=30, static=True, seed=10), backoff_db=12)
    chain = BitTrueChain(frame, 4, fft_shift=4)
    results = chain.run(link.received, link.window_start)
    layout = frame.layout
    rows = frame.burst_symbol_index()
    first = layout.allocated_clusters()[0]
    for index, result in results.items():
        row = rows[index] % layout.period
        terms = []
        for ant in range(4):
            for ordinal, cluster in enumerate(layout.allocated_clusters()):
                if ant == 3 and cluster != first:
                    continue
                scs = layout.cluster_scs(cluster)
                for position in np.flatnonzero(layout.pattern[row] >= RE_PILOT0):
                    number = chain.streams.index((position, layout.pattern[row, position] - RE_PILOT0))
                    (ri, rq), (fi, fq) = chain.history[(index, ant)][scs[position]], result.values[(ant, ordinal, number)]
                    terms.append((nearest(ri * fi + rq * fq), nearest(rq * fi - ri * fq)))
        assert len(terms) == 3 * 4 * len(layout.allocated_clusters()) + 4
        assert result.cpe_choice.every_antenna and result.cpe_choice.highest_beats == 4
        assert result.cpe_sums == (sum(t[0] for t in terms), sum(t[1] for t in terms))


# ----------------------------------------------------------------------------
# Equalizer and demapper
# ----------------------------------------------------------------------------
def test_reciprocal_error_below_2_pow_minus_13():
    for mantissa in range(1 << 15):
        operand = (1 << 15) | mantissa
        for shift in (0, 9):
            value = operand << shift
            r, e, _, _ = eq.reciprocal(value)
            assert abs(r * 2.0**-e * value - 1) < 2**-13


def test_rank_deficient_channel_gives_zero():
    column = [(3000, -1000), (1500, 2500), (-700, 800), (100, -2000)]
    h = [[value, value] for value in column]
    y = [(1000, 1000)] * 4
    symbols, words, rank = eq.equalize(h, y, 0, 0, (16384, 0))
    assert rank
    assert words == [0, 0]
    assert symbols == [(0, 0), (0, 0)]


@pytest.mark.parametrize("mod", [0, 1, 2, 3])
def test_demapper_matches_maxlog(mod):
    rng = np.random.default_rng(mod)
    bits_per_re = 2 * (mod + 1)
    for _ in range(100):
        point = complex(rng.uniform(-1.3, 1.3), rng.uniform(-1.3, 1.3))
        word = (4 << 12) | int(rng.integers(2048, 4096))
        sinr = eq.sinr_value(word)
        symbol = (int(round(point.real * 4096)), int(round(point.imag * 4096)))
        llrs, _ = llr.demap(symbol, word, mod, 4)
        expected = maxlog_llr(np.array([complex(*symbol) / 4096]), np.array([sinr]), bits_per_re)[0]
        expected = np.clip(expected, -127, 127)
        assert np.max(np.abs(np.array(llrs) - expected)) <= 1.5


def chain_frame(layers, mod, length=6):
    layout = worked_layout(256, 12) if layers == 1 else two_layer_layout(256, 12)
    return Frame(
        fft_log2=8,
        guard=1,
        layout=layout,
        symbols=skip_symbols(1) + data_burst(length, mod=mod),
        num_layer=layers,
        lookback=4,
        lookahead=2,
    )


@pytest.mark.parametrize("layers,antennas", [(1, 2), (2, 4)])
def test_chain_noiseless_evm(layers, antennas):
    frame = chain_frame(layers, (3, 3), 4)
    link = run_link(frame, antennas, ChannelConfig(profile="flat", static=True, seed=5), backoff_db=12)
    results = BitTrueChain(frame, antennas, fft_shift=4).run(link.received, link.window_start)
    for index, result in results.items():
        for layer in range(layers):
            sent = qam_map(link.signal.bits[index][layer], 8)
            assert evm_db(result.symbols[:, layer], sent) <= -40


@pytest.mark.parametrize("layers,antennas,mod", [(1, 2, (1, 1)), (2, 4, (2, 0))])
def test_chain_llrs_follow_float_model(layers, antennas, mod):
    frame = chain_frame(layers, mod, 8)
    frame.noise_floor = 1e-9
    link = run_link(frame, antennas, ChannelConfig(profile="vehicular_a", snr_db=8, static=True, seed=5), backoff_db=12)
    floating = FloatReceiver(frame, antennas).run(link.received, link.window_start)
    shift = 2
    fixed = BitTrueChain(frame, antennas, fft_shift=4, llr_shift=shift).run(link.received, link.window_start)
    # symbols whose windows hold enough pilots for a residual
    for index in (4, 5):
        for layer in range(layers):
            expected = np.clip(floating[index].llr[layer] * 2.0 ** (shift - 4), -127, 127)
            assert np.max(np.abs(fixed[index].llr[layer] - expected)) <= 1.5


def test_chain_hard_decisions_at_high_snr():
    frame = chain_frame(2, (1, 1), 6)
    link = run_link(frame, 4, ChannelConfig(profile="flat", snr_db=25, static=True, seed=8), backoff_db=12)
    results = BitTrueChain(frame, 4, fft_shift=4).run(link.received, link.window_start)
    for index, result in results.items():
        for layer in range(2):
            hard = (result.llr[layer] < 0).astype(int)
            assert np.array_equal(hard, link.signal.bits[index][layer])


def test_worked_layout_recovers_four_streams():
    # 14-subcarrier clusters, pilots 4 and 8 on even rows and 0 and 12 on odd
    # rows, boost 4/3 and a 10-symbol burst fitted over a 10-symbol window
    layout = worked_layout(256, 12)
    frame = Frame(
        fft_log2=8,
        guard=1,
        layout=layout,
        symbols=skip_symbols(1) + data_burst(10, mod=(1, 1)),
        lookback=9,
        lookahead=0,
    )
    link = run_link(frame, 2, ChannelConfig(profile="vehicular_a", snr_db=20, seed=3), backoff_db=12)
    chain = BitTrueChain(frame, 2, fft_shift=4)
    results = chain.run(link.received, link.window_start)
    assert [position for position, _ in chain.streams] == [0, 4, 8, 12]
    last = max(results)
    rows = frame.burst_symbol_index()
    for ordinal, cluster in enumerate(layout.allocated_clusters()):
        scs = layout.cluster_scs(cluster)
        for number, (position, _) in enumerate(chain.streams):
            times = [t for t in range(1, last + 1) if layout.pattern[rows[t] % 2, position] == 2]
            assert len(times) == 5
            for ant in range(2):
                samples = np.array([complex(*chain.history[(t, ant)][scs[position]]) for t in times])
                design = np.stack([np.array(times, dtype=float) - last, np.ones(len(times))], axis=1)
                expected = clip(np.linalg.lstsq(design, samples, rcond=None)[0][1])
                value = results[last].values[(ant, ordinal, number)]
                assert abs(value[0] - expected.real) <= 1.0 and abs(value[1] - expected.imag) <= 1.0


# ----------------------------------------------------------------------------
# Frame end and unvisited pattern positions
# ----------------------------------------------------------------------------
def test_chain_open_burst_as_if_ended():
    # a burst left open before the frame's closing skip symbol gives the
    # results of the same burst with BURST_END on its last data symbol
    frame = chain_frame(1, (1, 1), 5)
    frame.lookback = 2
    frame.lookahead = 3
    frame.symbols[-1].burst_end = False
    frame.symbols += skip_symbols(1)
    link = run_link(frame, 2, ChannelConfig(profile="pedestrian", snr_db=25, static=True, seed=6), backoff_db=12)
    open_results = BitTrueChain(frame, 2, fft_shift=4).run(link.received, link.window_start)
    ended = replace(frame, symbols=[replace(symbol) for symbol in frame.symbols])
    ended.symbols[-2].burst_end = True
    ended_results = BitTrueChain(ended, 2, fft_shift=4).run(link.received, link.window_start)
    assert sorted(open_results) == [1, 2, 3, 4, 5]
    for index, result in open_results.items():
        assert result.values == ended_results[index].values
        assert result.packets == ended_results[index].packets


def test_chain_ignores_unvisited_pattern_positions():
    frame = chain_frame(2, (1, 1), 4)
    link = run_link(frame, 4, ChannelConfig(profile="flat", snr_db=25, static=True, seed=7), backoff_db=12)
    clear = BitTrueChain(frame, 4, fft_shift=4).run(link.received, link.window_start)
    layout = frame.layout
    layout.unvisited = np.random.default_rng(7).integers(0, 4, size=(4, 32 - layout.cluster_size))
    filled = BitTrueChain(frame, 4, fft_shift=4).run(link.received, link.window_start)
    for index, result in clear.items():
        assert result.packets == filled[index].packets


def test_chain_rank_count_after_phasor():
    # two layers on one antenna: every data RE is rank-deficient, and
    # equalizing again with a CPE phasor counts each RE once
    frame = chain_frame(2, (1, 1), 1)
    link = run_link(frame, 1, ChannelConfig(profile="flat", snr_db=40, static=True, seed=4), backoff_db=12)
    chain = BitTrueChain(frame, 1, fft_shift=4)
    results = chain.run(link.received, link.window_start)
    for result in results.values():
        chain.equalize(result, (16384, 0))
        assert result.rank == len(result.data_sc)
