# ============================================================================
# test_models.py : self-tests of the system reference models
# ============================================================================

import numpy as np
import pytest

from model.channel import PROFILES, Channel, ChannelConfig, jakes_gains, profile_taps
from model.float_rx import (
    FloatReceiver,
    channel_mse_db,
    evm_db,
    line_fit,
    line_weights,
    maxlog_llr,
    ml_noise_gain,
    ml_smooth,
    srrc_taps,
)
from model.frame import Frame, data_burst, ml_burst, skip_symbols, two_layer_layout, worked_layout
from model.link import run_link
from model.tx import axis_level, modulate, qam_map, qam_points

# Powers (dB) and delays (us) of Table I of "A Channel Estimation Using Least
# Square Fitting for OFDMA Downlink Partial Usage of Subchannels", typed in
# again here so a slip in either copy shows up.
TABLE_I = {
    "pedestrian": ([-3.9, -4.8, -8.8, -11.9, -11.7, -27.8], [0, 0.2, 0.8, 1.2, 2.3, 3.7]),
    "vehicular_a": ([-3.1, -4.1, -12.1, -13.1, -18.1, -23.1], [0, 0.31, 0.71, 1.09, 1.73, 2.51]),
}


# ----------------------------------------------------------------------------
# Gray mapper
# ----------------------------------------------------------------------------
def reflected_gray_level(bits):
    """Independent construction: levels from the top down follow the binary
    reflected Gray code, with every bit after the sign inverted."""
    m = len(bits)
    word = 0
    for bit in bits:
        word = (word << 1) | int(bit)
    word ^= (1 << (m - 1)) - 1
    index = 0
    while word:
        index ^= word
        word >>= 1
    return (1 << m) - 1 - 2 * index


@pytest.mark.parametrize("bits_per_re", [2, 4, 6, 8])
def test_gray_mapper_matches_reflected_code(bits_per_re):
    m = bits_per_re // 2
    for value in range(1 << m):
        bits = [(value >> (m - 1 - i)) & 1 for i in range(m)]
        assert axis_level(np.array(bits)) == reflected_gray_level(bits)


@pytest.mark.parametrize("bits_per_re", [2, 4, 6, 8])
def test_gray_mapper_power_and_neighbours(bits_per_re):
    points, labels = qam_points(bits_per_re)
    assert np.mean(np.abs(points) ** 2) == pytest.approx(1.0, abs=1e-12)
    assert len(np.unique(np.round(points, 9))) == len(points)

    # nearest neighbours differ in exactly one bit
    spacing = np.min(np.abs(points[1:] - points[0]))
    for i, point in enumerate(points):
        near = np.flatnonzero(np.isclose(np.abs(points - point), spacing))
        assert len(near) >= 2
        for j in near:
            assert np.sum(labels[i] != labels[j]) == 1


def test_gray_bit_placement():
    # b0 on I, b1 on Q: flipping b0 mirrors I only
    bits = np.zeros((2, 4), dtype=np.int64)
    bits[1, 0] = 1
    pair = qam_map(bits, 4)
    assert pair[1].real == pytest.approx(-pair[0].real)
    assert pair[1].imag == pytest.approx(pair[0].imag)


def test_maxlog_llr_qpsk_closed_form():
    rng = np.random.default_rng(5)
    symbols = rng.standard_normal(64) + 1j * rng.standard_normal(64)
    sinr = rng.uniform(0.5, 20, 64)
    llr = maxlog_llr(symbols, sinr, 2)
    expected_i = 4 * symbols.real / np.sqrt(2) * sinr
    expected_q = 4 * symbols.imag / np.sqrt(2) * sinr
    assert np.allclose(llr[:, 0], expected_i)
    assert np.allclose(llr[:, 1], expected_q)


# ----------------------------------------------------------------------------
# Fits against numpy.linalg.lstsq
# ----------------------------------------------------------------------------
@pytest.mark.parametrize("count", [2, 3, 5, 7, 14])
def test_line_fit_matches_lstsq(count):
    rng = np.random.default_rng(count)
    for _ in range(20):
        positions = np.sort(rng.choice(np.arange(-13, 14), size=count, replace=False))
        values = rng.standard_normal(count) + 1j * rng.standard_normal(count)
        at = rng.integers(-13, 14)
        design = np.stack([positions - at, np.ones(count)], axis=1).astype(complex)
        solution, residual, _, _ = np.linalg.lstsq(design, values, rcond=None)
        value, slope, sum_squares = line_fit(positions, values, at)
        assert value == pytest.approx(solution[1], abs=1e-9)
        assert slope == pytest.approx(solution[0], abs=1e-9)
        expected_residual = float(residual[0]) if len(residual) else 0.0
        assert sum_squares == pytest.approx(expected_residual, abs=1e-9)
        assert np.dot(line_weights(positions, at), values) == pytest.approx(solution[1], abs=1e-9)


def test_line_fit_single_pilot_is_constant():
    assert line_fit([3], [2 + 1j], 7)[0] == 2 + 1j
    assert np.array_equal(line_weights([3], 7), [1.0])


# ----------------------------------------------------------------------------
# FFT and framing
# ----------------------------------------------------------------------------
@pytest.mark.parametrize("fft_log2,offset", [(7, 0), (8, 3), (9, 16)])
def test_float_fft_recovers_grid(fft_log2, offset):
    size = 1 << fft_log2
    layout = worked_layout(size, 4)
    frame = Frame(fft_log2=fft_log2, guard=1, layout=layout, symbols=skip_symbols(1) + data_burst(3), win_offset=offset)
    signal = modulate(frame, seed=fft_log2)
    receiver = FloatReceiver(frame, 1)
    start = signal.symbol_start + frame.guard_size - offset
    receiver.transform(signal.samples[:1], start)
    ramp = np.exp(-2j * np.pi * ((np.arange(size) + size // 2) % size) * offset / size)
    for index in range(1, 4):
        expected = signal.grids[index][0] * ramp
        direct = np.fft.fft(signal.samples[0, start[index] : start[index] + size]) / np.sqrt(size)
        assert np.allclose(receiver.spectra[index][0], expected, atol=1e-9)
        assert np.allclose(np.fft.fftshift(direct), expected, atol=1e-9)


# ----------------------------------------------------------------------------
# Channel profiles
# ----------------------------------------------------------------------------
@pytest.mark.parametrize("name", ["pedestrian", "vehicular_a"])
def test_profile_matches_table(name):
    power_db, delay_us = TABLE_I[name]
    assert PROFILES[name]["power_db"] == tuple(power_db)
    assert PROFILES[name]["delay_us"] == tuple(delay_us)
    power, delay = profile_taps(name)
    linear = 10 ** (np.array(power_db) / 10)
    assert np.allclose(power, linear / linear.sum())
    assert np.allclose(delay, np.array(delay_us) * 1e-6)


@pytest.mark.parametrize("name", ["pedestrian", "vehicular_a"])
def test_profile_impulse_response(name):
    # a sample rate of 100 Msps puts every tap on a whole sample
    size = 1024
    config = ChannelConfig(profile=name, sample_rate=100e6, static=True, rayleigh=False, seed=4)
    channel = Channel(config, 1, 1, size)
    channel.apply(np.zeros((1, size), dtype=complex))
    response = channel.response(0, 0)[0, 0]
    impulse = np.fft.ifft(np.fft.ifftshift(response))
    power, delay = profile_taps(name)
    where = np.round(delay * 100e6).astype(int) + channel.bulk_delay
    assert np.allclose(np.abs(impulse[where]) ** 2, power, rtol=1e-6)
    others = np.setdiff1d(np.arange(size), where)
    assert np.max(np.abs(impulse[others])) < 1e-9


def test_rayleigh_tap_powers():
    size = 256
    config = ChannelConfig(profile="vehicular_a", sample_rate=10e6, static=True, seed=9)
    totals = np.zeros(6)
    trials = 400
    for trial in range(trials):
        config.seed = trial
        channel = Channel(config, 1, 1, size)
        channel.apply(np.zeros((1, 4), dtype=complex))
        totals += np.abs(channel.gains[0, 0, :, 0]) ** 2
    power, _ = profile_taps("vehicular_a")
    # 400 unit-mean draws give a relative spread near 5 %
    assert np.allclose(totals / trials, power, rtol=0.2)


@pytest.mark.parametrize("doppler", [25.56, 255.56])
def test_jakes_spectrum_is_bounded_by_doppler(doppler):
    rate = 20 * doppler
    rng = np.random.default_rng(3)
    gains = jakes_gains(doppler, rate, 1 << 14, rng, sinusoids=32)
    spectrum = np.abs(np.fft.fft(gains * np.hanning(len(gains)))) ** 2
    freq = np.fft.fftfreq(len(gains), 1 / rate)
    outside = np.abs(freq) > 1.1 * doppler
    assert spectrum[outside].sum() < 1e-3 * spectrum.sum()
    assert np.mean(np.abs(gains) ** 2) == pytest.approx(1.0, rel=0.5)


# ----------------------------------------------------------------------------
# End to end through the float receiver
# ----------------------------------------------------------------------------
def hard_errors(result, bits, layer):
    return int(np.sum((result.llr[layer] < 0).astype(int) != bits[layer]))


@pytest.mark.parametrize("mod", [0, 1, 2, 3])
def test_noiseless_flat_recovers_bits_and_evm(mod):
    layout = worked_layout(256, 8)
    frame = Frame(
        fft_log2=8,
        guard=1,
        layout=layout,
        symbols=skip_symbols(1) + data_burst(6, mod=(mod, mod)),
        noise_floor=1e-9,
    )
    link = run_link(frame, 2, ChannelConfig(profile="flat", static=True), backoff_db=12)
    results = FloatReceiver(frame, 2).run(link.received, link.window_start)
    assert len(results) == 6
    for index, result in results.items():
        bits = link.signal.bits[index]
        assert hard_errors(result, bits, 0) == 0
        sent = qam_map(bits[0], 2 * (mod + 1))
        assert evm_db(result.symbols[:, 0], sent) <= -40


def test_noiseless_two_layers_recover_bits():
    layout = two_layer_layout(256, 8)
    frame = Frame(
        fft_log2=8,
        guard=1,
        layout=layout,
        symbols=skip_symbols(1) + data_burst(5, mod=(3, 2)),
        num_layer=2,
        noise_floor=1e-9,
    )
    link = run_link(frame, 4, ChannelConfig(profile="flat", static=True, seed=21), backoff_db=12)
    results = FloatReceiver(frame, 4).run(link.received, link.window_start)
    for index, result in results.items():
        bits = link.signal.bits[index]
        assert hard_errors(result, bits, 0) == 0
        assert hard_errors(result, bits, 1) == 0
        assert evm_db(result.symbols[:, 0], qam_map(bits[0], 8)) <= -40
        assert evm_db(result.symbols[:, 1], qam_map(bits[1], 6)) <= -40


def test_static_multipath_recovers_bits():
    layout = worked_layout(256, 12)
    frame = Frame(fft_log2=8, guard=1, layout=layout, symbols=skip_symbols(1) + data_burst(10, mod=(1, 1)))
    link = run_link(frame, 2, ChannelConfig(profile="pedestrian", static=True, snr_db=35))
    results = FloatReceiver(frame, 2).run(link.received, link.window_start)
    for index, result in results.items():
        assert hard_errors(result, link.signal.bits[index], 0) == 0


def test_noise_estimate_and_channel_mse_track_snr():
    layout = worked_layout(256, 12)
    frame = Frame(fft_log2=8, guard=1, layout=layout, symbols=skip_symbols(1) + data_burst(10, mod=(0, 0)))
    mse = []
    for snr in (10, 20):
        link = run_link(frame, 2, ChannelConfig(profile="flat", static=True, snr_db=snr, seed=snr))
        results = FloatReceiver(frame, 2).run(link.received, link.window_start)
        noise = np.mean([np.mean(list(r.noise.values())) for r in results.values()])
        assert 10 * np.log10(noise) == pytest.approx(-snr, abs=1.0)
        mse.append(
            np.mean(
                [
                    channel_mse_db(r.channel, link.references[i][:, :, r.data_sc].transpose(2, 0, 1))
                    for i, r in results.items()
                ]
            )
        )
    assert mse[1] == pytest.approx(mse[0] - 10, abs=1.5)


# ----------------------------------------------------------------------------
# ML smoothing
# ----------------------------------------------------------------------------
@pytest.mark.parametrize("q,rolloff", [(4, 0.25), (8, 0.25), (6, 0.5)])
def test_srrc_taps_nearly_orthogonal(q, rolloff):
    taps = srrc_taps(q, rolloff)
    half = 2 * q
    for shift in range(0, 3):
        overlap = sum(
            taps[k + half] * taps[k - q * shift + half]
            for k in range(-half, half + 1)
            if abs(k - q * shift) <= half
        )
        # Truncation to 4Q+1 taps leaves cross terms up to about 0.09 at roll-off 0.25.
        assert overlap == pytest.approx(1.0 if shift == 0 else 0.0, abs=0.1)


def ml_error_variance(count, q, averaged, trials, rng):
    positions = np.arange(0, 192)
    taps = srrc_taps(q, 0.25)
    errors = []
    for _ in range(trials):
        noise = np.zeros(len(positions), dtype=complex)
        for _ in range(averaged):
            noise += (rng.standard_normal(len(positions)) + 1j * rng.standard_normal(len(positions))) / np.sqrt(2)
        errors.append(np.abs(ml_smooth(noise / averaged, positions, q, taps, 0.0, 256)) ** 2)
    centre = slice(64, 128)
    measured = np.mean(np.array(errors)[:, centre])
    predicted = np.mean(ml_noise_gain(positions, q, taps)[centre]) / averaged
    return measured, predicted


def test_ml_error_variance_matches_filter_energy():
    rng = np.random.default_rng(17)
    measured, predicted = ml_error_variance(192, 4, 1, 200, rng)
    assert abs(10 * np.log10(measured / predicted)) < 0.5
    averaged, _ = ml_error_variance(192, 4, 4, 200, rng)
    assert abs(10 * np.log10(measured / averaged / 4)) < 0.3


def test_ml_smoothing_keeps_a_short_channel():
    positions = np.arange(32, 224)
    size = 256
    delays = np.array([0.0, 1.0, 3.0])
    gains = np.array([0.8, 0.5j, -0.3])
    channel = np.sum(gains[:, None] * np.exp(-2j * np.pi * np.outer(delays, positions) / size), axis=0)
    # Roll-off 0.5, because with 4Q+1 taps a roll-off of 0.25 reconstructs
    # this channel only to about -19 dB.
    smooth = ml_smooth(channel, positions, 8, srrc_taps(8, 0.5), 1.5, size)
    centre = slice(48, 144)
    assert channel_mse_db(smooth[centre], channel[centre]) < -28


# ----------------------------------------------------------------------------
# Bursts left open at the frame end
# ----------------------------------------------------------------------------
def test_open_burst_ends_at_its_last_symbol():
    layout = worked_layout(128, 6)
    burst = data_burst(5)
    burst[-1].burst_end = False
    frame = Frame(fft_log2=7, guard=1, layout=layout, symbols=skip_symbols(1) + burst + skip_symbols(2))
    assert frame.bursts() == [(1, 5)]
    assert frame.burst_symbol_index() == [-1, 0, 1, 2, 3, 4, -1, -1]


def test_open_ml_burst_ends_at_its_last_symbol():
    layout = two_layer_layout(128, 6)
    burst = ml_burst(2, 1, 3)
    burst[-1].burst_end = False
    symbols = skip_symbols(1) + data_burst(2) + skip_symbols(1) + burst + skip_symbols(1)
    frame = Frame(fft_log2=7, guard=1, layout=layout, symbols=symbols, num_layer=2, fit_mode=2)
    assert frame.bursts() == [(1, 2), (4, 8)]
