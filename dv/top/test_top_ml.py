# ============================================================================
# test_top_ml.py : top-level tests of ML smoothing
# ============================================================================

import itertools
import os
import sys
from pathlib import Path

import numpy as np
import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent))
sys.path.insert(0, str(HERE))

import cocotb  # noqa: E402
from cocotb.triggers import ClockCycles, RisingEdge  # noqa: E402

import test_top as top  # noqa: E402
from top_env import signed16  # noqa: E402
from model import float_ml  # noqa: E402
from model.bittrue import ml as bitml  # noqa: E402
from model.bittrue.chain import BitTrueChain  # noqa: E402
from model.firmware import frame_fft_shift  # noqa: E402
from model.channel import REFERENCE_SPACING_HZ, ChannelConfig, profile_taps  # noqa: E402
from model.frame import (  # noqa: E402
    FIT_ML,
    KIND_DATA,
    KIND_PREAMBLE,
    MOD_BITS,
    RE_DATA,
    Frame,
    ml_burst,
    skip_symbols,
    two_layer_layout,
    worked_layout,
)
from model.tx import bin_of  # noqa: E402

SEED = top.SEED
EVT_ML_DROP = 6
TUSER_ERASE = 31


# ----------------------------------------------------------------------------
# Monitor of the ffit to eq link
# ----------------------------------------------------------------------------
def record_figure(line):
    """Append a measured figure to figures.txt in the build folder."""
    folder = Path(os.environ.get("MRX_BUILD", HERE.parents[1] / "build"))
    folder.mkdir(parents=True, exist_ok=True)
    with open(folder / "figures.txt", "a") as handle:
        handle.write(line + "\n")


class ChannelMonitor:
    """Channel beats of the ffit_eq link of mrx_top, by frame and symbol.
    Each RE is (cluster, sc, H as antennas x layers, noise, erase)."""

    def __init__(self, dut, num_ant, num_layer):
        self.dut = dut
        self.num_ant = num_ant
        self.num_layer = num_layer
        self.symbols = {}
        self.markers = []
        self.task = cocotb.start_soon(self.run())

    def decode(self, word):
        h = np.zeros((self.num_ant, self.num_layer), dtype=complex)
        for ant in range(self.num_ant):
            for layer in range(self.num_layer):
                lane = (word >> (32 * (ant * self.num_layer + layer))) & 0xFFFFFFFF
                h[ant, layer] = complex(signed16(lane), signed16(lane >> 16))
        return h

    async def run(self):
        dut = self.dut
        edge = RisingEdge(dut.clk)
        rise = RisingEdge(dut.ffit_eq_valid)
        key = None
        while True:
            await top.valid_edge(edge, rise, dut.ffit_eq_valid)
            if not int(dut.rst_n.value):
                continue
            if not int(dut.eq_ffit_ready.value):
                continue
            if int(dut.ffit_eq_sos.value):
                desc = int(dut.ffit_eq_desc.value)
                key = (desc & 0xFF, (desc >> 8) & 0xFF)
            if int(dut.ffit_eq_marker.value):
                self.markers.append(key)
                continue
            beat = (
                int(dut.ffit_eq_cluster.value),
                int(dut.ffit_eq_sc.value),
                self.decode(int(dut.ffit_eq_h.value)),
                int(dut.ffit_eq_noise.value),
                bool(int(dut.ffit_eq_erase.value)),
            )
            self.symbols.setdefault(key, []).append(beat)

    def stop(self):
        self.task.cancel()


class EqualizerMonitor:
    """Symbols and SINR words of every RE on the eq_llr link, by frame and
    symbol, as (cluster, [(X, SINR word) per layer], erase)."""

    def __init__(self, dut, num_layer):
        self.dut = dut
        self.num_layer = num_layer
        self.symbols = {}
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        dut = self.dut
        edge = RisingEdge(dut.clk)
        rise = RisingEdge(dut.eq_llr_valid)
        key = None
        while True:
            await top.valid_edge(edge, rise, dut.eq_llr_valid)
            if not int(dut.rst_n.value):
                continue
            if not int(dut.llr_eq_ready.value):
                continue
            if int(dut.eq_llr_sos.value):
                desc = int(dut.eq_llr_desc.value)
                key = (desc & 0xFF, (desc >> 8) & 0xFF)
            if int(dut.eq_llr_marker.value):
                continue
            symbol = int(dut.eq_llr_symbol.value)
            sinr = int(dut.eq_llr_sinr.value)
            layers = []
            for layer in range(self.num_layer):
                lane = symbol >> (32 * layer)
                layers.append(((signed16(lane), signed16(lane >> 16)), (sinr >> (16 * layer)) & 0xFFFF))
            self.symbols.setdefault(key, []).append((int(dut.eq_llr_cluster.value), layers, bool(int(dut.eq_llr_erase.value))))


# ----------------------------------------------------------------------------
# Frames
# ----------------------------------------------------------------------------
def ml_layout(fft_size, num_layer, edge=None):
    """Stock layout over about three quarters of the band. edge moves the
    whole allocation to the lowest subcarriers."""
    if num_layer == 2:
        count = max(1, (fft_size * 3 // 4) // 16)
        return two_layer_layout(fft_size, count, first_sc=edge)
    count = max(1, (fft_size * 3 // 4) // 14)
    return worked_layout(fft_size, count, first_sc=edge)


def ml_frame(
    fft_log2, num_layer, ml_m, bursts, data_length=2, guard=1, q=4, rolloff=0.5, gap=1, layout=None, shift=0.0, mod=(0, 0)
):
    """A frame of ML bursts, each of M preambles per layer and data_length
    data symbols, separated by gap skip symbols."""
    size = 1 << fft_log2
    layout = layout or ml_layout(size, num_layer)
    symbols = skip_symbols(1)
    for number in range(bursts):
        symbols += ml_burst(num_layer, ml_m, data_length, mod=mod, user=number % 4)
        symbols += skip_symbols(gap)
    frame = Frame(
        fft_log2=fft_log2,
        guard=guard,
        layout=layout,
        symbols=symbols,
        num_layer=num_layer,
        fit_mode=FIT_ML,
        ml_m=ml_m,
        ml_q=q,
        ml_rolloff=rolloff,
        ml_shift=shift,
    )
    frame.extra["ml_antennas"] = 2 * num_layer
    return frame


def pedestrian_shift(fft_log2):
    """Half the longest delay of the pedestrian profile in samples at the
    model's sample rate, which centres its span on the filter (RAMP)."""
    power, delay = profile_taps("pedestrian")
    return float(np.max(delay)) * (1 << fft_log2) * REFERENCE_SPACING_HZ / 2


def data_indices(stream_frame):
    """Data symbols of a frame (preambles carry no bits)."""
    frame = stream_frame.frame
    return {i for i in stream_frame.signal.bits if frame.symbols[i].kind == KIND_DATA}


def burst_data_symbols(frame):
    """Data symbol indices of every burst, in order."""
    return [[i for i in range(first, last + 1) if frame.symbols[i].kind == KIND_DATA] for first, last in frame.bursts()]


# ----------------------------------------------------------------------------
# Expected values
# ----------------------------------------------------------------------------
async def bittrue_results(
    env,
    stream,
    stream_frame,
    samples=None,
    window_start=None,
    segments=None,
    dropped=(),
    no_bank=(),
    kept_noise=None,
):
    """Bit-true chain of a frame on the fe samples of the RTL. Without
    samples they are read from the fe link and checked as in test_top."""
    frame = stream_frame.frame
    if samples is None:
        samples = await top.front_end_samples(env, stream)
        shift = await top.frame_start_shift(env, stream, stream_frame)
        assert abs(shift) <= frame.guard_size // 4, f"frame start found {shift} samples from the model's"
        if window_start is None:
            window_start = stream_frame.window_start + shift
    chain = BitTrueChain(frame, env.num_ant, env.frame_shift(frame), noise_floor=1, llr_shift=4, kept_noise=kept_noise)
    chain.dropped = set(dropped)
    chain.build_layers = env.num_layer
    chain.segment_spans = segments
    chain.no_bank = set(no_bank)
    start = stream_frame.window_start if window_start is None else window_start
    results = chain.run(samples, start, dropped=dropped)
    return chain, results


def check_channel(monitor, results, frame, frame_count):
    """H and noise of every data RE on the ffit_eq link against the model."""
    layers = frame.num_layer
    for index, result in sorted(results.items()):
        beats = monitor.symbols.get((frame_count, index), [])
        assert len(beats) == len(result.data_sc), f"symbol {index}: {len(beats)} channel beats, {len(result.data_sc)} expected"
        per = len(result.data_sc) // max(1, len(result.noise))
        for re, (cluster, sc, h, noise, erase) in enumerate(beats):
            want_noise = result.noise[re // per]
            assert noise == want_noise, f"symbol {index} cluster {cluster}: noise {noise} against {want_noise}"
            want = result.channel[re, :, :layers]
            assert np.array_equal(h[:, :layers], want), f"symbol {index} sc {sc}: H {h[:, :layers]} against {want}"


def check_equalizer(equalizer, result, frame, frame_count):
    """Symbols and SINR words of every data RE on the eq_llr link."""
    beats = equalizer.symbols.get((frame_count, result.index), [])
    assert len(beats) == len(result.sinr_words), f"symbol {result.index}: {len(beats)} equalizer beats"
    for re, (cluster, layers, _) in enumerate(beats):
        for layer in range(frame.num_layer):
            (xi, xq), word = layers[layer]
            want_word = result.sinr_words[re][layer]
            want_x = result.symbols[re, layer] * 4096
            assert word == want_word, (
                f"symbol {result.index} cluster {cluster} RE {re} layer {layer}: SINR word {word:#06x} "
                f"against {want_word:#06x}, X ({xi}, {xq}) against ({want_x.real:.0f}, {want_x.imag:.0f})"
            )


async def check_llrs(
    env, packets, stream, stream_frame, dropped=(), frame_count=None, cpe=None, monitor=None, equalizer=None, **options
):
    """Every LLR of the frame equals the bit-true model, with the design's
    CPE phasor checked against the model's sums and then used, as
    check_against_bittrue does. Symbols in dropped send nothing, and data
    symbols of erased ML bursts are zero and flagged. cpe is an iterator
    over env.cpe shared by the frames of one run."""
    chain, results = await bittrue_results(env, stream, stream_frame, dropped=dropped, **options)
    frame = stream_frame.frame
    if monitor is not None:
        check_channel(monitor, results, frame, frame_count or 1)
    cpe = iter(env.cpe) if cpe is None else cpe
    phasors = {}
    for index in sorted(results):
        angle, phasor = next(cpe)
        x, y = results[index].cpe_sums
        if getattr(results[index], "erased", False):
            assert (angle, phasor) == (0, (16384, 0)), f"symbol {index}: CPE of an erased symbol is not zero"
            continue
        exact = np.arctan2(y, x)
        error = (angle - exact * 65536 / (2 * np.pi) + 32768) % 65536 - 32768
        assert abs(error) <= top.CPE_ANGLE_TOLERANCE, f"symbol {index}: CPE angle {angle} off by {error:.2f} LSB"
        phasors[index] = phasor

    expected = []
    for index in sorted(results):
        if index in phasors:
            chain.equalize(results[index], phasors[index])
            if equalizer is not None:
                check_equalizer(equalizer, results[index], frame, frame_count or 1)
        erase = getattr(results[index], "erased", False)
        for cluster, layer, eos, llrs in results[index].packets:
            expected.append((index, cluster, layer, eos and frame.num_layer == env.num_layer, erase, llrs))
    layers = frame.num_layer
    got = [
        (p.symbol, p.cluster, p.layer, p.eos, p.erase, p.llrs)
        for p in packets
        if p.symbol in results and p.layer < layers and (frame_count is None or p.frame_count == frame_count)
    ]
    for want, seen in zip(expected, got):
        assert want == seen, f"symbol {want[0]} cluster {want[1]} layer {want[2]}: expected {want[3:]} seen {seen[3:]}"
    assert len(got) == len(expected), f"{len(got)} packets against {len(expected)} expected"
    return chain, results


def rtl_scale(frame):
    """FFT output units per unit of the float model's spectrum, which is the
    DFT over the square root of N (Y approximates X / 2^FFT_SHIFT)."""
    return np.sqrt(frame.fft_size) / (1 << frame_fft_shift(frame))


def matched(estimate, reference):
    """reference scaled by the complex gain that best fits estimate. The
    preambles of a layer meet the residual NCO offset of the acquisition at
    their own times, which rotates and slightly shrinks their average."""
    gain = np.vdot(reference, estimate) / np.vdot(reference, reference)
    return reference * gain


def error_variance(monitor, stream, stream_frame, symbol, centre):
    """Mean |H - H_true|^2 of one data symbol over the centre subcarriers,
    every antenna and layer, in FFT output units, after one complex gain per
    layer (matched). H_true is the response of the last channel of the
    stream, which carries the frame's symbols."""
    frame = stream_frame.frame
    key = next(k for k in monitor.symbols if k[1] == symbol)
    beats = [b for b in monitor.symbols[key] if b[1] in centre]
    assert beats, f"symbol {symbol}: no channel beat in the centre"
    estimate = np.array([b[2] for b in beats])
    useful = int(stream_frame.offset + stream_frame.signal.symbol_start[symbol] + frame.guard_size)
    window = int(stream_frame.window_start[symbol])
    truth = stream.channels[-1].response(useful, window) * stream.gain * rtl_scale(frame)
    reference = np.array([truth[:, : frame.num_layer, b[1]] for b in beats])
    errors = []
    for layer in range(frame.num_layer):
        layer_estimate = estimate[:, :, layer].ravel()
        errors.append(np.abs(layer_estimate - matched(layer_estimate, reference[:, :, layer].ravel())) ** 2)
    return float(np.mean(np.concatenate(errors)))


def raw_noise_variance(stream, frame, layer=0):
    """Variance of a raw pilot estimate in FFT output units."""
    return stream.channels[-1].noise_variance() * stream.gain**2 * rtl_scale(frame) ** 2 / frame.layout.boost[layer] ** 2


def float_error_variance(samples, stream, stream_frame, burst, centre):
    """The floating-point model's error on the same fe samples: FFT, raw
    estimates, ML smoothing with the float taps, and the same measure."""
    frame = stream_frame.frame
    size = frame.fft_size
    layout = frame.layout
    positions = np.concatenate([layout.cluster_scs(c) for c in layout.allocated_clusters()])
    first, last = burst
    taps = float_ml.filter_taps(frame.ml_q, frame.ml_rolloff)
    shift = bitml.ramp_shift(frame)
    origin = bitml.grid_origin(frame)
    rows = frame.burst_symbol_index()
    data = [i for i in range(first, last + 1) if frame.symbols[i].kind == KIND_DATA][0]
    useful = int(stream_frame.offset + stream_frame.signal.symbol_start[data] + frame.guard_size)
    truth = stream.channels[-1].response(useful, int(stream_frame.window_start[data])) * stream.gain * rtl_scale(frame)
    estimate = []
    reference = []
    for layer in range(frame.num_layer):
        preambles = [
            i
            for i in range(first, last + 1)
            if frame.symbols[i].kind == KIND_PREAMBLE and frame.symbols[i].pre_layer == layer
        ]
        for ant in range(samples.shape[0]):
            raws = []
            for index in preambles:
                start = int(stream_frame.window_start[index])
                spectrum = np.fft.fft(samples[ant, start : start + size]) / (1 << frame_fft_shift(frame))
                row = rows[index] % layout.period
                pilots = np.array([layout.pilot_value(row, layer, sc) for sc in positions])
                raws.append(spectrum[bin_of(positions, size)] / pilots)
            smoothed = float_ml.smooth(np.array(raws), positions, frame.ml_q, taps, shift, size, origin)
            keep = np.isin(positions, np.array(sorted(centre)))
            estimate.append(smoothed[keep])
            reference.append(truth[ant, layer, positions[keep]])
    errors = []
    count = len(estimate) // frame.num_layer
    for layer in range(frame.num_layer):
        layer_estimate = np.concatenate(estimate[layer * count : (layer + 1) * count])
        layer_reference = np.concatenate(reference[layer * count : (layer + 1) * count])
        errors.append(np.abs(layer_estimate - matched(layer_estimate, layer_reference)) ** 2)
    return float(np.mean(np.concatenate(errors)))


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
def frame_size():
    return int(os.environ.get("MRX_FFT_LOG2", "8"))


def snr_setting():
    return float(os.environ.get("MRX_ML_SNR", "10"))


async def variance_runs(dut, snr_db, averages):
    """Error variance of the ML channel against the true channel in the
    centre subcarriers, in dB against the filter-energy prediction, for the
    RTL and the float model, one frame of four bursts per M. Also returns
    the RTL variance per unit raw-estimate variance."""
    figures = {}
    env = top.TopEnv(dut)
    for ml_m in averages:
        await env.reset()
        env.packets = []
        monitor = ChannelMonitor(dut, env.num_ant, env.num_layer)
        frame = ml_frame(frame_size(), env.num_layer, ml_m, bursts=4, data_length=1)
        # The acquisition beacon in the lead-in goes through a channel of its
        # own at 30 dB, because acquisition at 0 dB fails for some seeds.
        # Every symbol of the frame goes through the last channel.
        configs = [
            ChannelConfig(profile="flat", static=True, snr_db=30, seed=SEED),
            ChannelConfig(profile="flat", static=True, snr_db=snr_db, seed=SEED + ml_m),
        ]
        users = {user: 1 for user in range(4)}
        stream, packets = await top.run_frames(env, [frame], configs, user_channel=users)
        stream_frame = stream.frames[0]
        samples = await top.front_end_samples(env, stream)
        monitor.stop()

        layout = frame.layout
        positions = np.concatenate([layout.cluster_scs(c) for c in layout.allocated_clusters()])
        taps = bitml.tap_values(frame)
        centre = set(float_ml.centre_positions(positions, frame.ml_q, taps).tolist())
        rtl = []
        model = []
        for burst, data in zip(frame.bursts(), burst_data_symbols(frame)):
            rtl.append(error_variance(monitor, stream, stream_frame, data[0], centre))
            model.append(float_error_variance(samples, stream, stream_frame, burst, centre))
        data_centre = [
            sc
            for sc in centre
            if layout.pattern[frame.burst_symbol_index()[burst_data_symbols(frame)[0][0]] % layout.period][
                (sc - layout.first_sc) % layout.cluster_size
            ]
            == RE_DATA
        ]
        origin = bitml.grid_origin(frame)
        raw = raw_noise_variance(stream, frame)
        predicted = float_ml.predicted_variance(raw, np.array(data_centre), frame.ml_q, taps, ml_m, origin)
        rtl_db = 10 * np.log10(np.mean(rtl) / predicted)
        model_db = 10 * np.log10(np.mean(model) / predicted)
        dut._log.info("%g dB, M = %d: RTL %+.2f dB, float %+.2f dB against the prediction", snr_db, ml_m, rtl_db, model_db)
        record_figure(
            f"ml_error_variance {snr_db:g} dB M={ml_m}: RTL {rtl_db:+.2f} dB, float {model_db:+.2f} dB against the prediction"
        )
        figures[ml_m] = (rtl_db, model_db, np.mean(rtl) / raw)
    return figures


def check_prediction(snr_db, ml_m, rtl_db, model_db):
    assert abs(rtl_db) <= 0.5, f"{snr_db:g} dB, M = {ml_m}: RTL error variance {rtl_db:+.2f} dB from the prediction"
    assert abs(model_db) <= 0.5, f"{snr_db:g} dB, M = {ml_m}: float error variance {model_db:+.2f} dB from the prediction"
    assert abs(rtl_db - model_db) <= 0.3, f"{snr_db:g} dB, M = {ml_m}: RTL {rtl_db:+.2f} dB against float {model_db:+.2f} dB"


@top.top_test
async def ml_error_variance(dut):
    """Error variance of the ML channel against the true channel in the
    centre subcarriers, M = 1, within 0.5 dB of the filter-energy
    prediction, and the RTL within 0.3 dB of the float model."""
    snr_db = snr_setting()
    figures = await variance_runs(dut, snr_db, (1,))
    check_prediction(snr_db, 1, *figures[1][:2])


@top.top_test
async def ml_averaging(dut):
    """M = 1, 2 and 4 at one SNR: each error variance within 0.5 dB of its
    prediction, and M times the variance of M preambles within 0.3 dB of
    the variance of one."""
    snr_db = snr_setting()
    figures = await variance_runs(dut, snr_db, (1, 2, 4))
    for ml_m in (2, 4):
        ratio_db = 10 * np.log10(figures[ml_m][2] * ml_m / figures[1][2])
        dut._log.info("%g dB, M = %d: average divides the variance by M within %+.2f dB", snr_db, ml_m, ratio_db)
        record_figure(f"ml_averaging {snr_db:g} dB M={ml_m}: M times the variance against M = 1 {ratio_db:+.2f} dB")
    for ml_m in (1, 2, 4):
        check_prediction(snr_db, ml_m, *figures[ml_m][:2])
    for ml_m in (2, 4):
        ratio_db = 10 * np.log10(figures[ml_m][2] * ml_m / figures[1][2])
        assert abs(ratio_db) <= 0.3, f"{snr_db:g} dB, M = {ml_m}: variance ratio {ratio_db:+.2f} dB from 1/M"


@top.top_test
async def ml_noiseless_evm(dut):
    """A noiseless static flat channel in FIT_MODE 2 with 256-QAM: EVM of the
    equalized symbols on the mrx_eq to mrx_llr link against the sent points
    is at most -40 dB, over the data REs at least 2K + 1 subcarriers from
    the allocation edges (MRX_ML_EVM_SPAN centre) or over every data RE
    (every). Both figures are logged."""
    span = os.environ.get("MRX_ML_EVM_SPAN", "centre")
    env = top.TopEnv(dut, memory=False)
    await env.reset()
    frame = ml_frame(frame_size(), env.num_layer, 1, bursts=2, data_length=2, mod=(3, 3))
    monitor = top.SymbolMonitor(dut, env.num_layer)
    channel = ChannelConfig(profile="flat", static=True, seed=SEED)
    stream, packets = await top.run_frames(env, [frame], [channel], capture=False)
    monitor.task.cancel()
    signal = stream.frames[0].signal
    count = packets[0].frame_count
    layout = frame.layout
    positions = np.concatenate([layout.cluster_scs(c) for c in layout.allocated_clusters()])
    centre = set(float_ml.centre_positions(positions, frame.ml_q, bitml.tap_values(frame)).tolist())
    rows = frame.burst_symbol_index()
    figures = {"every": [], "centre": []}
    for layer in range(env.num_layer):
        totals = {name: [0.0, 0.0] for name in figures}
        for index, bits in signal.bits.items():
            if frame.symbols[index].kind != KIND_DATA:
                continue
            row = rows[index] % layout.period
            data_sc = [sc for sc in positions if layout.pattern[row][(sc - layout.first_sc) % layout.cluster_size] == RE_DATA]
            sent = top.qam_map(bits[layer], MOD_BITS[frame.symbols[index].mod[layer]])
            got = np.array([symbols[layer] for symbols, _, _ in monitor.records[(count, index)]])
            assert len(got) == len(sent) == len(data_sc), f"symbol {index}: {len(got)} REs on the link for {len(sent)}"
            inner = np.isin(data_sc, sorted(centre))
            for name, keep in (("every", np.ones(len(sent), dtype=bool)), ("centre", inner)):
                totals[name][0] += float(np.sum(np.abs(got[keep] - sent[keep]) ** 2))
                totals[name][1] += float(np.sum(np.abs(sent[keep]) ** 2))
        for name in figures:
            figures[name].append(10 * np.log10(totals[name][0] / totals[name][1]))
    text = "; ".join(f"{name} {', '.join(f'{value:.1f}' for value in values)}" for name, values in figures.items())
    dut._log.info("ML noiseless EVM per layer (dB): %s", text)
    record_figure(f"ml_noiseless_evm per layer (dB): {text}")
    assert max(figures[span]) <= -40.0, f"EVM {text} dB"


@top.top_test
async def ml_bittrue(dut):
    """An ML frame of two bursts: every LLR equals the bit-true model and
    hard decisions equal the sent bits."""
    env = top.TopEnv(dut)
    await env.reset()
    frame = ml_frame(frame_size(), env.num_layer, 2, bursts=2, data_length=2, shift=pedestrian_shift(frame_size()))
    config = ChannelConfig(profile="pedestrian", static=True, snr_db=30, seed=SEED)
    channel = ChannelMonitor(dut, env.num_ant, env.num_layer)
    equalizer = EqualizerMonitor(dut, env.num_layer)
    stream, packets = await top.run_frames(env, [frame], [config])
    seen = top.check_hard_decisions(packets, stream.frames[0], lambda p: True)
    assert seen == data_indices(stream.frames[0])
    await check_llrs(env, packets, stream, stream.frames[0], monitor=channel, equalizer=equalizer)


@top.top_test
async def ml_back_to_back(dut):
    """Two ML bursts back to back with different channels and the sink ready
    on 70% of cycles: each burst is equalized with its own bank."""
    env = top.TopEnv(dut)
    await env.reset()
    links = ChannelMonitor(dut, env.num_ant, env.num_layer), EqualizerMonitor(dut, env.num_layer)
    frame = ml_frame(frame_size(), env.num_layer, 1, bursts=2, data_length=3, gap=0, shift=pedestrian_shift(frame_size()))
    channels = [ChannelConfig(profile="pedestrian", static=True, snr_db=30, seed=SEED + n) for n in range(2)]
    stream, packets = await top.run_frames(env, [frame], channels, user_channel={0: 0, 1: 1}, ready_percent=70)
    seen = top.check_hard_decisions(packets, stream.frames[0], lambda p: True)
    assert seen == data_indices(stream.frames[0])
    await check_llrs(env, packets, stream, stream.frames[0], monitor=links[0], equalizer=links[1])


@top.top_test
async def ml_first_data_symbol(dut):
    """128 points, guard N/32: the first data symbol right after the last
    preamble is equalized with the finished ML pass."""
    env = top.TopEnv(dut)
    await env.reset()
    links = ChannelMonitor(dut, env.num_ant, env.num_layer), EqualizerMonitor(dut, env.num_layer)
    frame = ml_frame(7, env.num_layer, 1, bursts=2, data_length=2, guard=3, shift=pedestrian_shift(7))
    config = ChannelConfig(profile="pedestrian", static=True, snr_db=30, seed=SEED)
    stream, packets = await top.run_frames(env, [frame], [config])
    seen = top.check_hard_decisions(packets, stream.frames[0], lambda p: True)
    assert seen == data_indices(stream.frames[0])
    await check_llrs(env, packets, stream, stream.frames[0], monitor=links[0], equalizer=links[1])


async def hold_sink(env, until):
    """Keep the sink from taking beats until the awaitable until returns."""
    env.sink.set_pause_generator(itertools.repeat(True))
    await until
    env.set_ready(100)


async def any_event(env, indices):
    while not any([await env.firmware.event_count(index) for index in indices]):
        await ClockCycles(env.dut.clk, 200)


class BankMonitor:
    """Cycles of the events that claim and release ML banks: the first beat
    of every ML symbol on the ls_ffit link, and the last beat of every symbol
    that mrx_eq accepts, by frame and symbol."""

    def __init__(self, dut):
        self.dut = dut
        self.first = {}
        self.left = {}
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        dut = self.dut
        cycle = 0
        key = None
        while True:
            await RisingEdge(dut.clk)
            cycle += 1
            if not int(dut.rst_n.value):
                continue
            if int(dut.ls_ffit_valid.value):
                kind = int(dut.ls_ffit_type.value)
                if kind == 3 or (kind == 1 and int(dut.ls_ffit_first.value)):
                    desc = int(dut.ls_ffit_desc.value)
                    self.first.setdefault((desc & 0xFF, (desc >> 8) & 0xFF), cycle)
            if int(dut.ffit_eq_valid.value) and int(dut.eq_ffit_ready.value):
                if int(dut.ffit_eq_sos.value):
                    desc = int(dut.ffit_eq_desc.value)
                    key = (desc & 0xFF, (desc >> 8) & 0xFF)
                if int(dut.ffit_eq_eos.value):
                    self.left[key] = cycle


def bankless_bursts(frame, banks, frame_count=1, margin=16):
    """Bursts that find no free bank under the ownership rules of the
    datasheet: a burst claims the bank after the last one claimed if that
    bank's burst has had its last symbol accepted by mrx_eq, and a burst
    without a bank changes nothing. A claim within margin cycles of the
    release it depends on is too close to call and fails the test."""
    release = {0: None, 1: None}
    last_claimed = 1
    missing = set()
    for number, (first, last) in enumerate(frame.bursts()):
        start = banks.first[(frame_count, first)]
        bank = 1 - last_claimed
        held_until = release[bank]
        if held_until is not None:
            assert abs(start - held_until) > margin, f"burst {number}: claim {start} too close to release {held_until}"
        if held_until is None or held_until < start:
            release[bank] = banks.left.get((frame_count, last), float("inf"))
            last_claimed = bank
        else:
            missing.add(number)
    return missing


@top.top_test
async def ml_no_free_bank(dut):
    """ML bursts of one data symbol while the sink is held: a burst that
    finds its bank still owned is dropped (one ML_DROP per preamble), its
    data symbols are erased and flagged, and the burst after the sink is
    released gets a bank. Which burst finds no bank depends on how much of
    the held bursts mrx_eq can still accept, so it is derived from the
    observed claim and release events by the ownership rules."""
    env = top.TopEnv(dut)
    await env.reset()
    links = ChannelMonitor(dut, env.num_ant, env.num_layer), EqualizerMonitor(dut, env.num_layer)
    banks = BankMonitor(dut)
    frame = ml_frame(7, env.num_layer, 1, bursts=5, data_length=1, mod=(3, 3))
    stream, sync = top.make_stream(env, [frame], [ChannelConfig(profile="flat", static=True, snr_db=30, seed=SEED)])
    await top.start_acquisition(env, stream, sync)
    env.stream = stream
    cocotb.start_soon(hold_sink(env, any_event(env, [EVT_ML_DROP, top.EVT_MAP_DROP, top.EVT_CP_DROP])))
    env.feed(stream.received)
    watchdog = cocotb.start_soon(env.watchdog(4 * stream.received.shape[1] * 3 + 200000))
    expected = top.data_symbol_count(frame)
    packets = await env.collect(expected, top.modulation_lookup([frame]))
    watchdog.cancel()

    no_bank = bankless_bursts(frame, banks)
    dut._log.info("bursts without a bank: %s", sorted(no_bank))
    assert no_bank, "every burst found a bank, so the held sink never blocked a claim"
    assert len(frame.bursts()) - 1 not in no_bank, "the burst after the release found no bank"
    preambles = sum(
        1 for n in no_bank for i in range(frame.bursts()[n][0], frame.bursts()[n][1] + 1)
        if frame.symbols[i].kind == KIND_PREAMBLE
    )
    drops = await env.events([EVT_ML_DROP, top.EVT_MAP_DROP, top.EVT_CP_DROP])
    assert drops == {EVT_ML_DROP: preambles, top.EVT_MAP_DROP: 0, top.EVT_CP_DROP: 0}, f"drop events {drops}"
    top.sample_event("ML_DROP")
    erased = {s for n in no_bank for s in burst_data_symbols(frame)[n]}
    for packet in packets:
        if packet.symbol in erased:
            assert packet.erase and not any(packet.llrs), f"symbol {packet.symbol}: not erased"
    await check_llrs(env, packets, stream, stream.frames[0], no_bank=no_bank, monitor=links[0], equalizer=links[1])


class DropMonitor:
    """Symbols passed to mrx_ls as DROP markers, by frame and symbol."""

    def __init__(self, dut):
        self.dut = dut
        self.dropped = []
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            if int(dut.rst_n.value) and int(dut.map_ls_valid.value) and int(dut.map_ls_type.value) == 3:
                desc = int(dut.map_ls_desc.value)
                if (desc >> 76) & 1:
                    self.dropped.append((desc & 0xFF, (desc >> 8) & 0xFF))


@top.top_test
async def ml_burst_drops(dut):
    """The sink is held until a preamble and the last data symbol of an ML
    burst have been dropped, or until 16 symbol periods after the last
    sample. The burst that lost a preamble is erased, the other symbols
    equal the bit-true model, nothing stalls, and a burst after the drops
    is received, so no bank leaked."""
    env = top.TopEnv(dut)
    await env.reset()
    links = ChannelMonitor(dut, env.num_ant, env.num_layer), EqualizerMonitor(dut, env.num_layer)
    banks = BankMonitor(dut)
    frame = ml_frame(7, env.num_layer, 2, bursts=6, data_length=3, gap=0)
    tail = ml_frame(7, env.num_layer, 2, bursts=1, data_length=3)
    frame.symbols += skip_symbols(4) + tail.symbols[1:]
    stream, sync = top.make_stream(env, [frame], [ChannelConfig(profile="flat", static=True, snr_db=30, seed=SEED)])
    drops = DropMonitor(dut)
    await top.start_acquisition(env, stream, sync)
    tail_first = frame.bursts()[-1][0]
    preambles = {i for i, s in enumerate(frame.symbols) if s.kind == KIND_PREAMBLE}
    watched = {i for i in preambles if i < tail_first}
    last_data = {data[-1] for data in burst_data_symbols(frame)[:-1]}

    # mrx_map may hand out enough slots that nothing is dropped, so the sink
    # is also released 16 symbol periods after the last sample
    async def both_dropped():
        quiet = 0
        while quiet < 16 * 4 * frame.symbol_length:
            await ClockCycles(dut.clk, 100)
            seen = {symbol for _, symbol in drops.dropped}
            if seen & watched and seen & last_data:
                return
            if env.fed.is_set():
                quiet += 100

    cocotb.start_soon(hold_sink(env, both_dropped()))
    env.feed(stream.received)
    watchdog = cocotb.start_soon(env.watchdog(4 * stream.received.shape[1] * 4 + 200000))
    await both_dropped()
    await env.feeding_done()
    dropped = {symbol for _, symbol in drops.dropped}
    top.report_figure(dut, "ML symbols dropped by mrx_map under the held sink", str(sorted(dropped)))
    bursts = frame.bursts()
    lost = {n for n, (first, last) in enumerate(bursts) if any(first <= i <= last for i in dropped & preambles)}
    expected = top.data_symbol_count(frame) - len(dropped - preambles)
    packets = await env.collect(expected, top.modulation_lookup([frame]))
    watchdog.cancel()

    # While the sink is held the two oldest bursts keep both banks, so later
    # bursts may also find none. Those are recognized by their ML_DROP
    # events and their erased data, and a lost preamble must erase its burst.
    erased = set()
    for number, data in enumerate(burst_data_symbols(frame)):
        beats = [b for s in data for b in links[0].symbols.get((1, s), [])]
        if beats and all(b[4] for b in beats):
            erased.add(number)
    no_bank = erased - lost
    dut._log.info("dropped symbols %s, lost preambles in %s, no bank for %s", sorted(dropped), sorted(lost), sorted(no_bank))
    assert lost <= erased, f"bursts {sorted(lost - erased)} lost a preamble but were not erased"
    if no_bank:
        assert await env.firmware.event_count(EVT_ML_DROP) > 0, "bursts erased without an ML_DROP"
    first, last = bursts[-1]
    assert not dropped & set(range(first, last + 1)), "the burst after the drops lost symbols"
    if any(first in dropped for first, _ in bursts):
        assert len(bursts) - 1 not in erased, "the burst after the drops was erased, so a bank leaked"
    else:
        # Without a dropped burst start every claim is seen, so the bursts
        # without a bank follow from the ownership rules. The last burst can
        # then find both banks still held by the bursts behind the sink.
        expected = bankless_bursts(frame, banks)
        assert no_bank == expected, f"bursts without a bank {sorted(no_bank)}, by the ownership rules {sorted(expected)}"
    await check_llrs(
        env, packets, stream, stream.frames[0], dropped=dropped, no_bank=erased, monitor=links[0], equalizer=links[1]
    )


ML_DROP_BURSTS = 24

# Place the tail burst 28 idle symbols after the held bursts. The backlog
# left by the held sink still owns both ML banks about 12 symbol periods
# after a tail four symbols later would claim, and a claim before those
# releases is correctly refused a bank.
ML_TAIL_GAP = 28


@top.top_test
async def ml_burst_drops_held(dut):
    """The sink is held until mrx_map has dropped more than two bursts'
    worth of symbols, or until 16 symbol periods after the last sample. The
    frame is long enough that the held symbols fill mrx_map's stores, so the
    drops run over whole bursts and take both a preamble and a burst's last
    data symbol, which the test checks from MAP_DROP and the symbols missing
    at the LLR port. The burst that lost a preamble is erased, the other
    symbols equal the bit-true model, nothing stalls, and a burst that
    claims after every earlier burst has left mrx_ffit gets a bank, so no
    bank leaked."""
    env = top.TopEnv(dut)
    await env.reset()
    links = ChannelMonitor(dut, env.num_ant, env.num_layer), EqualizerMonitor(dut, env.num_layer)
    banks = BankMonitor(dut)
    frame = ml_frame(7, env.num_layer, 2, bursts=ML_DROP_BURSTS, data_length=3, gap=0)
    tail = ml_frame(7, env.num_layer, 2, bursts=1, data_length=3)
    frame.symbols += skip_symbols(ML_TAIL_GAP) + tail.symbols[1:]
    stream, sync = top.make_stream(env, [frame], [ChannelConfig(profile="flat", static=True, snr_db=30, seed=SEED)])
    drops = DropMonitor(dut)
    await top.start_acquisition(env, stream, sync)
    preambles = {i for i, s in enumerate(frame.symbols) if s.kind == KIND_PREAMBLE}
    last_data = {data[-1] for data in burst_data_symbols(frame)[:-1]}

    # The drops are read from MAP_DROP. More than two bursts of consecutive
    # drops hold a whole burst, and the sink is also released 16 symbol
    # periods after the last sample in case fewer are dropped.
    burst_length = frame.bursts()[0][1] - frame.bursts()[0][0] + 1
    wanted = 2 * burst_length + 2

    async def both_dropped():
        quiet = 0
        while quiet < 16 * 4 * frame.symbol_length:
            await ClockCycles(dut.clk, 400)
            if await env.firmware.event_count(top.EVT_MAP_DROP) >= wanted:
                return
            if env.fed.is_set():
                quiet += 400

    cocotb.start_soon(hold_sink(env, both_dropped()))
    env.feed(stream.received)
    watchdog = cocotb.start_soon(env.watchdog(4 * stream.received.shape[1] * 4 + 200000))
    await both_dropped()
    await env.feeding_done()
    dropped = {symbol for _, symbol in drops.dropped}
    top.report_figure(dut, "ML symbols dropped by mrx_map under the held sink", str(sorted(dropped)))
    bursts = frame.bursts()
    lost = {n for n, (first, last) in enumerate(bursts) if any(first <= i <= last for i in dropped & preambles)}
    expected = top.data_symbol_count(frame) - len(dropped - preambles)
    packets = await env.collect(expected, top.modulation_lookup([frame]))
    watchdog.cancel()

    # both cases reached, from the counters and the LLR port alone
    map_drops = await env.firmware.event_count(top.EVT_MAP_DROP)
    delivered = {p.symbol for p in packets if p.frame_count == 1}
    data_symbols = {i for i, s in enumerate(frame.symbols) if s.kind == KIND_DATA}
    missing = data_symbols - delivered
    dut._log.info("MAP_DROP %d, data symbols missing at the port %s", map_drops, sorted(missing))
    assert map_drops > len(missing), f"MAP_DROP {map_drops} with {len(missing)} data symbols missing: no preamble dropped"
    assert missing & last_data, "no burst lost its last data symbol"
    assert map_drops == len(dropped), f"MAP_DROP {map_drops} against {len(dropped)} drop markers"

    # While the sink is held the two oldest bursts keep both banks, so later
    # bursts may also find none. Those are recognized by their ML_DROP
    # events and their erased data, and a lost preamble must erase its burst.
    erased = set()
    for number, data in enumerate(burst_data_symbols(frame)):
        beats = [b for s in data for b in links[0].symbols.get((1, s), [])]
        if beats and all(b[4] for b in beats):
            erased.add(number)
    no_bank = erased - lost
    dut._log.info("dropped symbols %s, lost preambles in %s, no bank for %s", sorted(dropped), sorted(lost), sorted(no_bank))
    # A burst dropped whole delivers no data symbol that could show its erasure
    shown = {n for n in lost if set(burst_data_symbols(frame)[n]) - dropped}
    assert shown <= erased, f"bursts {sorted(shown - erased)} lost a preamble but were not erased"
    if no_bank:
        assert await env.firmware.event_count(EVT_ML_DROP) > 0, "bursts erased without an ML_DROP"
    first, last = bursts[-1]
    assert not dropped & set(range(first, last + 1)), "the burst after the drops lost symbols"
    if any(first in dropped for first, _ in bursts):
        # Both banks are free only once every earlier symbol has left
        claim = banks.first.get((1, first))
        earlier = [cycle for (count, symbol), cycle in banks.left.items() if count == 1 and symbol < first]
        dut._log.info("last burst claims at cycle %s, the earlier bursts have left by %s", claim, max(earlier))
        assert claim is not None, "the burst after the drops never reached mrx_ffit"
        assert claim > max(earlier) + 16, f"the burst after the drops claims at {claim}, before the release at {max(earlier)}"
        assert len(bursts) - 1 not in erased, "the burst after the drops was erased, so a bank leaked"
    else:
        # Without a dropped burst start every claim is seen, so the bursts
        # without a bank follow from the ownership rules. The last burst can
        # then find both banks still held by the bursts behind the sink.
        expected = bankless_bursts(frame, banks)
        assert no_bank == expected, f"bursts without a bank {sorted(no_bank)}, by the ownership rules {sorted(expected)}"
    await check_llrs(
        env, packets, stream, stream.frames[0], dropped=dropped, no_bank=erased, monitor=links[0], equalizer=links[1]
    )


LIMITS = {"low": (2, 255), "high": (16, 256)}


@top.top_test
async def ml_taps_limits(dut):
    """Q and roll-off at the limits of rule R8 (Q = 2 with roll-off 255/256,
    Q = 16 with roll-off 1 and 65 taps): every LLR equals the bit-true model."""
    env = top.TopEnv(dut)
    await env.reset()
    links = ChannelMonitor(dut, env.num_ant, env.num_layer), EqualizerMonitor(dut, env.num_layer)
    q, rolloff = LIMITS[os.environ.get("MRX_ML_LIMIT", "low")]
    frame = ml_frame(frame_size(), env.num_layer, 1, bursts=2, data_length=2, q=q, rolloff=rolloff / 256)
    frame.extra.update(ml_rolloff_word=rolloff, ml_antennas=env.num_ant)
    config = ChannelConfig(profile="flat", static=True, snr_db=30, seed=SEED)
    stream, packets = await top.run_frames(env, [frame], [config])
    seen = top.check_hard_decisions(packets, stream.frames[0], lambda p: True)
    assert seen == data_indices(stream.frames[0])
    await check_llrs(env, packets, stream, stream.frames[0], monitor=links[0], equalizer=links[1])


@top.top_test
async def ml_taps_refused(dut):
    """Q = 2 with roll-off 1 breaks Q > 1 + roll-off: the frame start is
    rejected (REJECT) and no symbol is received."""
    env = top.TopEnv(dut)
    await env.reset()
    frame = ml_frame(frame_size(), env.num_layer, 1, bursts=1, data_length=2, q=2, rolloff=1.0)
    frame.extra.update(ml_rolloff_word=256, ml_antennas=env.num_ant)
    assert bitml.taps_refused(2, bitml.half_length(frame), 256)
    stream, sync = top.make_stream(env, [frame], [ChannelConfig(profile="flat", static=True, snr_db=30, seed=SEED)])
    await top.start_acquisition(env, stream, sync)
    env.feed(stream.received)
    await env.feeding_done()
    await ClockCycles(dut.clk, 4 * frame.symbol_length * 4)
    events = await env.events([top.EVT_REJECT, top.EVT_FRAME_START])
    assert events[top.EVT_REJECT] >= 1, "the frame start was not rejected"
    assert events[top.EVT_FRAME_START] == 0, "a frame started with a refused ML_TAPS set"
    assert env.sink.empty(), "LLRs left for a rejected frame"
    top.sample_event("REJECT")


def insert_sample(stream, at):
    """Delay everything from sample at by one sample (a timing step)."""
    received = stream.received
    stream.received = np.concatenate([received[:, :at], received[:, at - 1 : at], received[:, at:]], axis=1)


@top.top_test
async def ml_timing_step(dut):
    """The delay grows by one sample in the prefix of the first data symbol
    after the preambles: tracking steps the window with the signal, mrx_map
    leaves every RE unrotated, every LLR equals the bit-true model with the
    observed windows and no ramp removal, and the symbols after the step are
    recovered with the preamble estimate."""
    import test_top_power as tpw

    env = top.TopEnv(dut)
    await env.reset()
    links = ChannelMonitor(dut, env.num_ant, env.num_layer), EqualizerMonitor(dut, env.num_layer)
    frame = ml_frame(frame_size(), env.num_layer, 1, bursts=1, data_length=8)
    stream, sync = top.make_stream(env, [frame], [ChannelConfig(profile="flat", static=True, snr_db=30, seed=SEED)])
    stream_frame = stream.frames[0]
    first_data = burst_data_symbols(frame)[0][0]
    at = stream_frame.offset + int(stream_frame.signal.symbol_start[first_data]) + 2 + top.stream_delay(stream)
    insert_sample(stream, at)
    steps = tpw.StepMonitor(dut)
    await tpw.start_tracking(env, stream, sync, step_limit=1)
    packets = await tpw.receive(env, stream, [frame])
    samples = await tpw.tracked_samples(env, stream)
    dut._log.info("steps %s", steps.steps)
    assert [s for _, s in steps.steps] == [1], f"steps {steps.steps} for a one-sample delay"
    offsets = tpw.symbol_offsets(stream, steps.steps)[0]
    shift = [offsets[i] for i in range(len(frame.symbols))]
    await check_llrs(
        env,
        packets,
        stream,
        stream_frame,
        monitor=links[0],
        equalizer=links[1],
        samples=samples,
        window_start=stream_frame.window_start + np.array(shift),
    )
    after = [i for i in burst_data_symbols(frame)[0] if shift[i] == 1]
    assert after, "no data symbol after the step"
    seen = top.check_hard_decisions([p for p in packets if p.symbol in after], stream_frame, lambda p: True)
    assert seen == set(after), "symbols after the step were not recovered"


# ----------------------------------------------------------------------------
# pytest entries
# ----------------------------------------------------------------------------
def checkers():
    """Bound checkers of the tree whose RTL runs (MRX_RTL), else ours."""
    rtl = os.environ.get("MRX_RTL")
    if rtl and (Path(rtl).parent / "dv" / "sva").is_dir():
        return sorted(str(p) for p in (Path(rtl).parent / "dv" / "sva").glob("*_checker.sv"))
    return top.checkers()


def run_ml(testcase, build, fft_log2=8, extra_env=None):
    from mrx_runner import LARGE, SMALL, run

    parameters = LARGE if build == "large" else SMALL
    env = {"MRX_FFT_LOG2": str(fft_log2), "PYTHONPATH": str(HERE.parent)}
    env.update(extra_env or {})
    run(
        toplevel="mrx_top",
        sources=top.sources(),
        test_module=sys.modules[__name__],
        build_name=f"top_{build}",
        parameters=parameters,
        checkers=checkers(),
        testcase=testcase,
        extra_env=env,
    )


# At 0 and 30 dB the M = 1 run and its checks are the first part of
# test_ml_averaging, with the same frame, channel and seed, so they run there.
@pytest.mark.parametrize("snr_db", [10, 20])
def test_ml_error_variance(snr_db):
    run_ml("ml_error_variance", "large", 9, {"MRX_ML_SNR": str(snr_db)})


@pytest.mark.parametrize("snr_db", [0, 30])
def test_ml_averaging(snr_db):
    run_ml("ml_averaging", "large", 9, {"MRX_ML_SNR": str(snr_db)})


@pytest.mark.parametrize("build", top.BUILDS)
def test_ml_noiseless_evm(build):
    run_ml("ml_noiseless_evm", build, 9, {"MRX_ML_EVM_SPAN": "centre"})


@pytest.mark.xfail(
    strict=True,
    reason="the smoothing loses the channel near the allocation edges (every data RE -24.4 and -26.8 dB per layer, "
    "centre -60.5 and -60.3 dB, Q 4, K 12, roll-off 0.5, 512 points)",
)
def test_ml_noiseless_evm_every_re():
    run_ml("ml_noiseless_evm", "large", 9, {"MRX_ML_EVM_SPAN": "every"})


@pytest.mark.parametrize("build", top.BUILDS)
@pytest.mark.parametrize("fft_log2", [7, 9])
def test_ml_bittrue(build, fft_log2):
    run_ml("ml_bittrue", build, fft_log2)


def test_ml_back_to_back():
    run_ml("ml_back_to_back", "large", 8)


@pytest.mark.parametrize("build", top.BUILDS)
def test_ml_first_data_symbol(build):
    run_ml("ml_first_data_symbol", build, 7)


def test_ml_no_free_bank():
    run_ml("ml_no_free_bank", "large", 7)


def test_ml_burst_drops():
    run_ml("ml_burst_drops", "large", 7)


def test_ml_burst_drops_held():
    run_ml("ml_burst_drops_held", "large", 7)


@pytest.mark.parametrize("limit", ["low", "high"])
def test_ml_taps_limits(limit):
    run_ml("ml_taps_limits", "large", 7, {"MRX_ML_LIMIT": limit})


def test_ml_taps_refused():
    run_ml("ml_taps_refused", "small", 7)


def test_ml_timing_step():
    run_ml("ml_timing_step", "large", 8)
