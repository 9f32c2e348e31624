# ============================================================================
# test_ref_rx.py : reference receiver and the bit-true chain per stage
# ============================================================================

import numpy as np
import pytest

from model.bittrue.chain import BitTrueChain
from model.channel import ChannelConfig
from model.firmware import frame_fft_shift
from model.frame import Frame, comb_layout, data_burst, skip_symbols, two_layer_layout
from model.link import run_link
from model.tx import FULL_SCALE, qam_map, quantize

from .ref_rx import ReferenceReceiver, lstsq_line
from .stages import compare, tracking_stimulus

# FFT_SHIFT of the top tests: 4, and N/2 + 1 from 2048 points up
FIXED_SHIFT = 4


def scale_shift(fft_log2):
    return fft_log2 // 2 + 1


def test_line_fit():
    times = np.array([-3.0, -1.0, 0.0, 2.0])
    values = (1 + 2j) + (0.25 - 0.5j) * times
    value, residual = lstsq_line(times, values, 1.0)
    assert abs(value - (1.25 + 1.5j)) < 1e-12
    assert residual < 1e-20


def test_reference_noiseless():
    """A static two-layer channel without noise: the reference recovers
    every sent point within -40 dB of EVM."""
    layout = two_layer_layout(256, 12)
    frame = Frame(
        fft_log2=8,
        guard=1,
        layout=layout,
        symbols=skip_symbols(1) + data_burst(6, mod=(1, 1)) + skip_symbols(1),
        num_layer=2,
    )
    link = run_link(frame, 4, ChannelConfig(profile="flat"), seed=3)
    results = ReferenceReceiver(frame, 4, 0, noise_floor=1e-9).run(link.received, link.window_start)
    for index, result in results.items():
        for layer in range(2):
            sent = qam_map(link.signal.bits[index][layer], 4)
            error = np.mean(np.abs(result.symbols[:, layer] - sent) ** 2)
            assert 10 * np.log10(error) < -40, f"symbol {index} layer {layer}"
            assert np.array_equal(result.llr[layer] < 0, link.signal.bits[index][layer] == 1)


# The 4096-point cases take about 20 s each, so they run in make test-long.
SIZES = [11, pytest.param(12, marks=pytest.mark.long)]


@pytest.mark.parametrize("fft_log2", SIZES)
def test_stages_without_clipping(fft_log2):
    """The half-subcarrier tracking stimulus at FFT_SHIFT N/2 + 1: every stage
    of the bit-true chain is within its quantization of the reference, and
    both make exactly the decisions the reference predicts (none wrong)."""
    stream, stream_frame = tracking_stimulus(fft_log2)
    figures = compare(stream, stream_frame, 4, scale_shift(fft_log2))
    print(figures)
    assert figures["clipped_percent"] == 0
    for stage in ("fft", "raw", "streams", "channel"):
        assert figures[stage] < -45, f"{stage} error {figures[stage]:.1f} dB"
    assert figures["symbols"] < -50
    assert figures["expected_errors"] < 0.01
    assert figures["reference_errors"] == 0
    assert figures["sign_differs"] == 0
    assert figures["bittrue_errors"] == 0


@pytest.mark.parametrize("fft_log2", SIZES)
def test_stages_fixed_shift_clip(fft_log2):
    """The same stimulus at FFT_SHIFT 4: the FFT output saturates in a third
    or more of the bins, the chain departs from the reference at the FFT
    stage, and wrong hard decisions follow that the reference does not make."""
    stream, stream_frame = tracking_stimulus(fft_log2)
    figures = compare(stream, stream_frame, 4, FIXED_SHIFT)
    print(figures)
    assert figures["clipped_percent"] > 30
    assert figures["fft"] > -15
    assert figures["reference_errors"] == 0
    assert figures["bittrue_errors"] > 0.01 * figures["bits"]


def test_stages_noise_and_sinr():
    """A burst of eight symbols at 2048 points and 20 dB, long enough for
    residuals: the noise estimate and the SINR of the bit-true chain are
    within 0.5 dB of the reference, which is within 1 dB of the actual noise
    and post-equalization SINR, and every LLR sign agrees."""
    stream, stream_frame = tracking_stimulus(11, snr_db=20, length=8)
    figures = compare(stream, stream_frame, 4, scale_shift(11))
    print(figures)
    assert abs(figures["noise_ratio_db"]) < 0.5
    assert abs(figures["sinr_ratio_db"]) < 0.5
    assert abs(figures["reference_noise_db"] - figures["true_noise_db"]) < 1.0
    assert abs(figures["reference_sinr_db"] - figures["true_sinr_db"]) < 1.0
    assert figures["sign_differs"] <= 0.001 * figures["bits"]


def balanced_link(snr_db, fade_db=None):
    """Two bursts of five QPSK symbols at 128 points on a static flat
    channel. With fade_db every antenna below the highest is fade_db weaker
    than it, with the noise of the highest on every antenna."""
    layout = comb_layout(128, 6, 1)
    symbols = skip_symbols(1) + data_burst(5, mod=(0, 0)) + data_burst(5, mod=(0, 0)) + skip_symbols(1)
    frame = Frame(fft_log2=7, guard=1, layout=layout, symbols=symbols, num_layer=1, lookback=4, lookahead=4)
    if fade_db is None:
        link = run_link(frame, 4, ChannelConfig(profile="flat", snr_db=snr_db, static=True, seed=4), backoff_db=12)
        return frame, link, link.received
    link = run_link(frame, 4, ChannelConfig(profile="flat", static=True, seed=4))
    gains = np.full(4, 10 ** (-fade_db / 20))
    gains[-1] = 1.0
    rng = np.random.default_rng(4)
    noisy = link.received * gains[:, None]
    sigma = np.sqrt(np.mean(np.abs(noisy[-1]) ** 2) * 10 ** (-snr_db / 10) / 2)
    noisy = noisy + sigma * (rng.standard_normal(noisy.shape) + 1j * rng.standard_normal(noisy.shape))
    received, _ = quantize(noisy, None, gain=FULL_SCALE * 10 ** (-12 / 20) / np.sqrt(np.mean(np.abs(noisy[-1]) ** 2)))
    return frame, link, received


@pytest.mark.parametrize("snr_db,fade_db,every", [(8, None, True), (30, None, True), (30, 40, False)])
def test_reference_cpe_follows_chain(snr_db, fade_db, every):
    """Two bursts on balanced antennas take every antenna in every symbol,
    and with the lower antennas 40 dB down every symbol leaves them out. The
    reference makes the bit-true chain's choice with the same pilot counts,
    and its angle is within 0.05 degrees of atan2(Y, X)."""
    frame, link, received = balanced_link(snr_db, fade_db)
    shift = frame_fft_shift(frame)
    chain = BitTrueChain(frame, 4, shift).run(received, link.window_start)
    reference = ReferenceReceiver(frame, 4, shift).run(received, link.window_start)
    assert len(chain) == 10
    for index, result in chain.items():
        choice = result.cpe_choice
        assert choice.every_antenna == every, f"symbol {index}"
        assert reference[index].cpe_every_antenna == every, f"symbol {index}"
        assert reference[index].cpe_power[2::3] == (choice.lower_beats, choice.highest_beats), f"symbol {index}"
        x, y = result.cpe_sums
        assert abs(np.degrees(reference[index].cpe - np.arctan2(y, x))) < 0.05, f"symbol {index}"


@pytest.mark.parametrize("pilot_row", [0, 1])
@pytest.mark.parametrize("snr_db", [12, 2])
def test_reference_cpe_pilot_free_rows(pilot_row, snr_db):
    """Two bursts of seven symbols whose rows alternate with rows free of
    pilots. A row with pilots takes every antenna at 12 dB, also as the
    first or second symbol of a burst, and at 2 dB leaves the lower
    antennas out in some symbols. A pilot-free row has a zero CPE. The
    reference makes the bit-true chain's choice in every symbol, through
    the same beat of the highest antenna."""
    layout = comb_layout(128, 6, 1)
    pilots = layout.pattern[0].copy()
    layout.period = 2
    layout.pattern = np.vstack([pilots if row == pilot_row else np.zeros_like(pilots) for row in range(2)])
    symbols = skip_symbols(1) + data_burst(7, mod=(0, 0)) + data_burst(7, mod=(0, 0)) + skip_symbols(1)
    frame = Frame(fft_log2=7, guard=1, layout=layout, symbols=symbols, num_layer=1, lookback=4, lookahead=4)
    link = run_link(frame, 4, ChannelConfig(profile="flat", snr_db=snr_db, static=True, seed=4), backoff_db=12)
    shift = frame_fft_shift(frame)
    chain = BitTrueChain(frame, 4, shift).run(link.received, link.window_start)
    reference = ReferenceReceiver(frame, 4, shift).run(link.received, link.window_start)
    rows = frame.burst_symbol_index()
    assert len(chain) == 14
    found = set()
    for index, result in chain.items():
        choice = result.cpe_choice
        if rows[index] % 2 == pilot_row:
            found.add(choice.every_antenna)
            assert not choice.empty_first, f"symbol {index}"
            assert reference[index].cpe_every_antenna == choice.every_antenna, f"symbol {index}"
            assert reference[index].cpe_power[5] == choice.highest_beats, f"symbol {index}"
            x, y = result.cpe_sums
            assert abs(np.degrees(reference[index].cpe - np.arctan2(y, x))) < 0.05, f"symbol {index}"
        else:
            assert choice.empty_first and result.cpe_sums == (0, 0), f"symbol {index}"
            assert reference[index].cpe == 0.0 and reference[index].cpe_power is None, f"symbol {index}"
    assert found == ({True} if snr_db == 12 else {True, False})
