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
from model.float_rx import FloatReceiver, evm_db, maxlog_llr
from model.frame import (
    FIT_LINEAR,
    KIND_DATA,
    KIND_PREAMBLE,
    RE_DATA,
    RE_PILOT0,
    Frame,
    Symbol,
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
    # pair (a, k) of antenna a and beat k gives X = 1000 a + k + 1 and Y = 0
    def beats(counts):
        return [[((1000 * a + k + 1, 0), (256, 0)) for k in range(count)] for a, count in enumerate(counts)]

    assert ls.cpe_sums(ls.summed_pairs(beats([3, 2, 4, 5]))) == (1 + 2 + 3 + 1001 + 1002 + 2001 + 2002 + 2003 + 2004 + 3001, 0)
    assert ls.cpe_sums(ls.summed_pairs(beats([3, 4]))) == (1 + 2 + 3 + 1001, 0)
    assert ls.cpe_sums(ls.summed_pairs(beats([4]))) == (1 + 2 + 3 + 4, 0)
    assert ls.cpe_sums(ls.summed_pairs(beats([2, 0]))) == (1 + 2, 0)
    assert ls.cpe_sums(ls.summed_pairs(beats([0, 0, 3]))) == (2001, 0)


def test_cpe_power_terms_round_to_nearest():
    rng = np.random.default_rng(13)
    for _ in range(500):
        raw = tuple(int(v) for v in rng.integers(-32768, 32768, 2))
        fit = tuple(int(v) for v in rng.integers(-32768, 32768, 2))
        _, _, p, e = ls.cpe_terms(raw, fit)
        assert p == nearest(fit[0] ** 2 + fit[1] ** 2)
        assert e == nearest((raw[0] - fit[0]) ** 2 + (raw[1] - fit[1]) ** 2)
    assert ls.cpe_terms((0, 0), (11, 0))[2:] == (0, 0)
    assert ls.cpe_terms((0, 0), (12, 0))[2:] == (1, 1)


def rule_beats(lower_error, lower_count=3, highest_count=4, antennas=4):
    """Beats whose fit is (2048, 0) on every antenna, the lower antennas'
    raw (2048 + lower_error, 0) and the highest antenna's raw (2048, k + 1)
    at beat k, so each highest beat has its own Y."""
    lower = [[((2048 + lower_error, 0), (2048, 0))] * lower_count for _ in range(antennas - 1)]
    highest = [((2048, k + 1), (2048, 0)) for k in range(highest_count)]
    return lower + [highest]


def rule_y(count):
    """Y of the first count beats of rule_beats' highest antenna."""
    return sum(nearest(2048 * (k + 1)) for k in range(count))


def test_cpe_rule_threshold():
    # p = 16384 per beat; e = 4 for an error of 30 to 33 and 5 from 34
    for error, early in ((0, True), (30, True), (33, True), (34, False), (200, False)):
        decision = ls.cpe_decision(rule_beats(error, lower_count=1, antennas=2))
        e = nearest(error**2)
        assert (decision.lower_power, decision.lower_error, decision.lower_count) == (16384, e, 1)
        assert decision.early == (16384 >= 4096 * e), error
        assert decision.early == early, error
        summed = 1 if early else 4
        assert decision.y == rule_y(summed), error
        assert decision.x == nearest(2048 * (2048 + error)) + summed * nearest(2048 * 2048), error
        assert decision.highest_power == 4 * 16384


def test_cpe_rule_counts_every_lower_beat():
    # three lower antennas of three beats: n_L = 9, P_L = 9 * 16384, so E_L
    # may reach 9 * 9 * 16384 / 4096 = 324, or e = 36 per beat, for an early CPE
    for error, early in ((96, True), (97, False)):
        decision = ls.cpe_decision(rule_beats(error))
        assert decision.lower_count == 9 and decision.lower_power == 9 * 16384
        assert decision.lower_error == 9 * nearest(error**2)
        assert decision.early == (9 * decision.lower_power >= 4096 * decision.lower_error) == early, error
        assert decision.y == rule_y(1 if early else 4)


def test_cpe_rule_previous_symbol():
    beats = rule_beats(200)
    assert not ls.cpe_decision(beats).early
    assert ls.cpe_decision(beats, previous=(5, 10)).early
    assert ls.cpe_decision(beats, previous=(5, 11)).early is False
    assert ls.cpe_decision(beats, previous=(0, 0)).early
    assert ls.cpe_decision(beats, previous=(5, 10)).y == rule_y(1)
    assert ls.cpe_decision(beats, previous=(5, 11)).y == rule_y(4)


def test_cpe_rule_bias_bound():
    # three lower antennas of 100 beats: n_L * P_L >= 4096 * E_L holds up to
    # e = 1200 per beat, P_L >= 64 * E_L only up to e = 256
    for error, early in ((256, True), (257, False), (500, False)):
        decision = ls.cpe_decision(rule_beats(error, lower_count=100))
        e = nearest(error**2)
        assert (decision.lower_count, decision.lower_power, decision.lower_error) == (300, 300 * 16384, 300 * e)
        assert decision.lower_count * decision.lower_power >= 4096 * decision.lower_error, error
        assert decision.power_test == decision.early == early, error
        assert decision.y == rule_y(1 if early else 4), error
    # the second test still applies when the bound fails
    assert ls.cpe_decision(rule_beats(257, lower_count=100), previous=(5, 10)).early


def test_cpe_rule_floor_form():
    # the unit's floor(n_L * P_L / 4096) >= E_L and floor(P_L / 64) >= E_L
    # against the products, on random sums and at the edges of both bounds
    rng = np.random.default_rng(21)
    cases = [(1, 4096, 1), (1, 4095, 1), (4096, 64, 1), (4096, 63, 1), (0, 0, 0), (12, 0, 1)]
    for _ in range(2000):
        count = int(rng.integers(0, 3073))
        power = int(rng.integers(0, 3 * 2**33))
        cases.append((count, power, int(rng.integers(0, max(1, power // 32)))))
    for count, power, error in cases:
        expected = count * power >= 4096 * error and power >= 64 * error
        assert ls.power_test(count, power, error) == expected, (count, power, error)


def test_cpe_chain_flag():
    state = {}
    assert ls.previous_sums(state, True) is None
    ls.retire(state, 0, 0, 0, True)
    assert ls.previous_sums(state, True) is None

    # a symbol with lower-antenna pilots loads the sums and sets C
    ls.retire(state, 12, 100, 300, False)
    assert ls.previous_sums(state, True) == (100, 300)
    assert ls.previous_sums(state, False) is None

    # a pilot-free symbol admitted with S keeps C and the sums
    ls.retire(state, 0, 0, 0, True)
    ls.retire(state, 0, 0, 0, True)
    assert ls.previous_sums(state, True) == (100, 300)

    # one admitted without S clears C until the next symbol with pilots
    ls.retire(state, 0, 0, 0, False)
    assert ls.previous_sums(state, True) is None
    ls.retire(state, 0, 0, 0, True)
    assert ls.previous_sums(state, True) is None
    ls.retire(state, 6, 40, 50, True)
    assert ls.previous_sums(state, True) == (40, 50)


def test_cpe_rule_one_antenna_and_empty_beats():
    one = ls.cpe_decision(rule_beats(200, antennas=1))
    assert one.y == rule_y(4) and one.x == 4 * nearest(2048 * 2048) and not one.early
    assert one.highest_power == 4 * 16384
    empty = ls.cpe_decision([[], [], []])
    assert (empty.x, empty.y, empty.early) == (0, 0, True)
    # an empty first beat of the highest antenna adds nothing to an early CPE
    first_empty = ls.cpe_decision(rule_beats(0)[:-1] + [[]])
    assert first_empty.early and first_empty.y == 0
    assert first_empty.x == 9 * nearest(2048 * 2048)
    # lower antennas without pilots in the row pass the first test
    no_lower = ls.cpe_decision([[], [], rule_beats(0)[-1]])
    assert no_lower.early and no_lower.lower_count == 0 and no_lower.y == rule_y(1)


def burst_frame(symbols):
    layout = comb_layout(128, 6, 1)
    return Frame(fft_log2=7, guard=1, layout=layout, symbols=symbols, num_layer=1, lookback=4, lookahead=4)


def test_chain_previous_symbol_of_same_burst():
    frame = burst_frame(skip_symbols(1) + data_burst(3) + data_burst(3) + skip_symbols(1))
    chain = BitTrueChain(frame, 4, fft_shift=4)
    assert not chain.same_burst(1)
    chain.admit(1)
    assert chain.same_burst(2) and chain.same_burst(3)
    chain.admit(3)
    assert not chain.same_burst(4)
    chain.admit(4)
    assert chain.same_burst(5)

    # another ANT_MASK, or a previous symbol outside FIT_MODE 0
    masked = BitTrueChain(frame, 4, fft_shift=4, ant_mask=0xB, cpe_state=chain.cpe_state)
    assert not masked.same_burst(5)
    chain.cpe_state["fit_mode"] = FIT_LINEAR
    assert not chain.same_burst(5)

    # a preamble or a DROP marker with BURST_START reaches mrx_ls, a skip symbol does not
    preamble = burst_frame(data_burst(2) + [Symbol(kind=KIND_PREAMBLE, burst_start=True)] + [Symbol(), Symbol()])
    chain = BitTrueChain(preamble, 4, fft_shift=4)
    chain.admit(1)
    assert not chain.same_burst(3)
    skipped = burst_frame(data_burst(2) + [Symbol(kind=0, burst_start=True)] + [Symbol()])
    chain = BitTrueChain(skipped, 4, fft_shift=4)
    chain.admit(1)
    assert chain.same_burst(3)

    # the state carries into the next frame, whose BURST_START breaks S
    following = burst_frame(data_burst(2))
    carried = BitTrueChain(following, 4, fft_shift=4, cpe_state=chain.cpe_state)
    assert not carried.same_burst(0)
    following.symbols[0].burst_start = False
    assert carried.same_burst(0)


def low_snr_link(bursts, snr_db=8, antennas=4, seed=4):
    symbols = skip_symbols(1)
    for length in bursts:
        symbols += data_burst(length, mod=(0, 0))
    frame = burst_frame(symbols + skip_symbols(1))
    link = run_link(frame, antennas, ChannelConfig(profile="flat", snr_db=snr_db, static=True, seed=seed), backoff_db=12)
    return frame, link


def independent_sums(chain, frame, index, result, early):
    """X and Y from the history and fits by exact fractions, with every beat
    of the lower antennas and the first or every beat of the highest."""
    layout = frame.layout
    row = frame.burst_symbol_index()[index] % layout.period
    x = 0
    y = 0
    for ant in range(chain.num_ant):
        count = 0
        for ordinal, cluster in enumerate(layout.allocated_clusters()):
            scs = layout.cluster_scs(cluster)
            for number, (position, layer) in enumerate(chain.streams):
                if layout.pattern[row, position] != RE_PILOT0 + layer:
                    continue
                if ant == chain.num_ant - 1 and early and count:
                    continue
                (ri, rq), (fi, fq) = chain.history[(index, ant)][scs[position]], result.values[(ant, ordinal, number)]
                x += nearest(ri * fi + rq * fq)
                y += nearest(rq * fi - ri * fq)
                count += 1
    return x, y


@pytest.mark.parametrize("bursts", [(6,), (5, 5)])
def test_chain_low_snr_goes_late_then_early(bursts):
    # balanced antennas at 8 dB: the lower antennas fail the first test, so
    # the first CPE of a burst is late and S keeps the others early
    frame, link = low_snr_link(bursts)
    chain = BitTrueChain(frame, 4, fft_shift=frame_fft_shift(frame))
    results = chain.run(link.received, link.window_start)
    expected = []
    for length in bursts:
        expected += [False] + [True] * (length - 1)
    assert [r.cpe_decision.early for _, r in sorted(results.items())] == expected
    previous = None
    for index, result in sorted(results.items()):
        decision = result.cpe_decision
        assert decision.lower_count * decision.lower_power < 4096 * decision.lower_error
        if previous is not None and not frame.symbols[index].burst_start:
            assert 2 * previous.lower_power >= previous.highest_power
        assert result.cpe_sums == independent_sums(chain, frame, index, result, decision.early)
        assert result.cpe_sums != independent_sums(chain, frame, index, result, not decision.early)
        previous = decision
    floating = FloatReceiver(frame, 4).run(link.received, link.window_start)
    assert [floating[i].cpe_early for i in sorted(results)] == expected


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


def test_chain_pilot_free_rows_chain_previous_sums():
    # odd rows without pilots: their CPE is early with zero sums, and they
    # keep C, so the next symbol compares the sums of the row before them
    # and stays early through S and C at 2 dB on balanced antennas
    frame, link, received = pilot_free_link((True, False), (7,), 2)
    chain = BitTrueChain(frame, 4, fft_shift=frame_fft_shift(frame))
    results = chain.run(received, link.window_start)
    floating = FloatReceiver(frame, 4).run(received, link.window_start)
    rows = frame.burst_symbol_index()
    for index, result in sorted(results.items()):
        decision = result.cpe_decision
        if rows[index] % 2:
            assert (decision.x, decision.y, decision.lower_count, decision.highest_power) == (0, 0, 0, 0)
            assert decision.early, f"symbol {index}"
        elif rows[index] > 0:
            before = results[index - 2].cpe_decision
            assert not decision.power_test, f"symbol {index}"
            assert 2 * before.lower_power >= before.highest_power, f"symbol {index}"
            assert decision.early, f"symbol {index}"
        assert floating[index].cpe_early == decision.early, f"symbol {index}"


def test_chain_pilot_free_burst_start_clears_chain():
    # row 0 without pilots: the first symbol of each burst has no S, so it
    # clears C, and the symbol after it, which fails the first test at 2 dB
    # with three window pilots, has no earlier sums to compare and is late;
    # the old zero sums would have made it early. Later pilot-free rows keep
    # C.
    bursts = (7, 7)
    frame, link, received = pilot_free_link((False, True), bursts, 2)
    chain = BitTrueChain(frame, 4, fft_shift=frame_fft_shift(frame))
    results = chain.run(received, link.window_start)
    floating = FloatReceiver(frame, 4).run(received, link.window_start)
    expected = []
    for length in bursts:
        expected += [True, False] + [True] * (length - 2)
    assert [results[i].cpe_decision.early for i in sorted(results)] == expected
    assert [floating[i].cpe_early for i in sorted(results)] == expected
    rows = frame.burst_symbol_index()
    for index, result in sorted(results.items()):
        decision = result.cpe_decision
        if rows[index] % 2:
            assert not decision.power_test, f"symbol {index}"
            assert result.cpe_sums == independent_sums(chain, frame, index, result, decision.early)
            if rows[index] == 1:
                beats = pilot_beats(chain, frame, index, result)
                assert ls.cpe_decision(beats, previous=(0, 0)).early, f"symbol {index}"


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


def test_chain_pilot_free_rows_faded_go_late():
    # odd rows without pilots, the lower antennas 40 dB down and 30 dB on
    # the highest, with a common phase turn per symbol. Every symbol after a
    # pilot-free row fails the first test and, through C, compares the sums
    # of the row before the pilot-free one, so its CPE is late; the old zero
    # sums would have made it early. The float receiver makes the same
    # choices, and the symbols after a pilot-free row are turned back within
    # a degree of the sent points.
    turns = (3.0, -4.0, 5.0, -2.5, 4.0, -3.0, 2.0)
    frame, link, received = pilot_free_link((True, False), (7,), 30, fade_db=40, turns=turns, seed=5)
    chain = BitTrueChain(frame, 4, fft_shift=frame_fft_shift(frame))
    results = chain.run(received, link.window_start)
    floating = FloatReceiver(frame, 4).run(received, link.window_start)
    rows = frame.burst_symbol_index()
    after = [index for index in sorted(results) if rows[index] % 2 == 0 and rows[index] > 0]
    assert len(after) == 3
    for index in sorted(results):
        assert floating[index].cpe_early == results[index].cpe_decision.early, f"symbol {index}"
    for index in after:
        result = results[index]
        decision = result.cpe_decision
        assert not decision.power_test and not decision.early, f"symbol {index}"
        assert ls.cpe_decision(pilot_beats(chain, frame, index, result), previous=(0, 0)).early, f"symbol {index}"
        assert result.cpe_sums == independent_sums(chain, frame, index, result, False)
        sent = qam_map(link.signal.bits[index][0], 2)
        turn = np.degrees(np.angle(np.vdot(sent, result.symbols[:, 0])))
        assert abs(turn) <= 1.0, f"symbol {index} turned by {turn:.2f} degrees"


def test_chain_faded_lower_antennas_go_late():
    frame = single_pilot_frame(7, 6, seed=7)
    link, received = faded_link(frame, 4)
    chain = BitTrueChain(frame, 4, fft_shift=frame_fft_shift(frame))
    results = chain.run(received, link.window_start)
    floating = FloatReceiver(frame, 4).run(received, link.window_start)
    # The first symbol's fit window holds two pilots, so its fit meets every
    # raw pilot, E_L is zero, the CPE is early and its angle is zero anyway.
    for index, result in results.items():
        decision = result.cpe_decision
        late = decision.lower_error > 0
        assert late == (index > 1), f"symbol {index}"
        assert decision.early != late and floating[index].cpe_early != late, f"symbol {index}"
        assert result.cpe_sums == independent_sums(chain, frame, index, result, not late)
        if not late:
            assert decision.y == 0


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
    # on the highest antenna's first beat.
    frame = single_pilot_frame(7, 11, seed=7)
    link, received = faded_link(frame, antennas)
    chain = BitTrueChain(frame, antennas, fft_shift=frame_fft_shift(frame))
    results = chain.run(received, link.window_start)
    floating = FloatReceiver(frame, antennas).run(received, link.window_start)
    assert len(results) == 11
    for index, result in results.items():
        angle, _ = ls.cpe_reference(*result.cpe_sums)
        assert min(angle, 65536 - angle) <= 3 * 65536 // 360, f"symbol {index}: CPE angle {angle}"
        assert abs(floating[index].cpe) <= np.radians(3), f"symbol {index}: float CPE {floating[index].cpe}"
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


def test_cpe_highest_antenna_first_beat():
    # the first beat is the first allocated cluster's lowest pilot position
    frame = chain_frame(2, (1, 1), 3)
    link = run_link(frame, 4, ChannelConfig(profile="flat", snr_db=30, static=True, seed=10), backoff_db=12)
    chain = BitTrueChain(frame, 4, fft_shift=4)
    results = chain.run(link.received, link.window_start)
    layout = frame.layout
    rows = frame.burst_symbol_index()
    for index, result in results.items():
        row = rows[index] % layout.period
        terms = []
        for ant in range(4):
            for ordinal, cluster in enumerate(layout.allocated_clusters()):
                scs = layout.cluster_scs(cluster)
                for number, (position, layer) in enumerate(chain.streams):
                    if layout.pattern[row, position] != RE_PILOT0 + layer:
                        continue
                    if ant == 3 and (ordinal, position) != (0, min(np.flatnonzero(layout.pattern[row] >= RE_PILOT0))):
                        continue
                    (ri, rq), (fi, fq) = chain.history[(index, ant)][scs[position]], result.values[(ant, ordinal, number)]
                    terms.append((nearest(ri * fi + rq * fq), nearest(rq * fi - ri * fq)))
        assert len(terms) == 3 * 4 * len(layout.allocated_clusters()) + 1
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
