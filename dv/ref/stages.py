# ============================================================================
# stages.py : bit-true chain against the reference receiver per stage
# ============================================================================

from math import erfc

import numpy as np

from model.bittrue import fft as bit_fft
from model.bittrue.chain import BitTrueChain, stream_list
from model.channel import ChannelConfig
from model.frame import KIND_DATA, Frame, data_burst, skip_symbols, two_layer_layout
from model.link import run_stream
from model.tx import sync_sequence

from .ref_rx import ReferenceReceiver


def error_db(estimate, reference):
    """Error power against reference power, in dB."""
    estimate = np.asarray(estimate, dtype=complex).ravel()
    reference = np.asarray(reference, dtype=complex).ravel()
    error = np.mean(np.abs(estimate - reference) ** 2)
    return 10 * np.log10(max(error, 1e-30) / np.mean(np.abs(reference) ** 2))


def true_sinr(channel, noise):
    """Unbiased MMSE SINR per RE and layer of channel (REs x antennas x
    layers) at the actual noise power."""
    layers = channel.shape[2]
    out = np.zeros((channel.shape[0], layers))
    for re, h in enumerate(channel):
        inverse = np.linalg.inv(h.conj().T @ h + noise * np.eye(layers))
        out[re] = 1.0 / (noise * np.real(np.diag(inverse))) - 1.0
    return out


def qam_bit_error(sinr, bits_per_re):
    """Bit error rate of Gray square QAM at each SINR, nearest-neighbour
    approximation (exact for QPSK)."""
    order = 2**bits_per_re
    argument = np.sqrt(3.0 * np.maximum(sinr, 0.0) / (order - 1))
    tail = np.array([0.5 * erfc(x / np.sqrt(2.0)) for x in np.ravel(argument)]).reshape(np.shape(sinr))
    return 4.0 / bits_per_re * (1 - 1 / np.sqrt(order)) * tail


def tracking_frame(fft_log2, num_layer=2, length=3):
    """The frame of the top-level half-subcarrier tracking case: one burst of
    three two-layer 16-QAM symbols over three quarters of the band."""
    size = 1 << fft_log2
    layout = two_layer_layout(size, max(1, (size * 3 // 4) // 16))
    symbols = skip_symbols(1) + data_burst(length, mod=(1, 1)) + skip_symbols(1)
    return Frame(fft_log2=fft_log2, guard=1, layout=layout, symbols=symbols, num_layer=num_layer, lookback=4, lookahead=2)


def tracking_stimulus(fft_log2, num_ant=4, snr_db=30, seed=1, length=3):
    """The stream of that case without its frequency offset, at 12 dB back-off."""
    frame = tracking_frame(fft_log2, length=length)
    sync = sync_sequence(min(256, frame.fft_size))
    config = ChannelConfig(profile="flat", snr_db=snr_db, seed=seed)
    stream = run_stream([frame], num_ant, [config], sync=sync)
    return stream, stream.frames[0]


def compare(stream, stream_frame, num_ant, fft_shift):
    """Per-stage agreement of the bit-true chain (FFT_SHIFT fft_shift) with
    the reference receiver on the same samples and windows."""
    frame = stream_frame.frame
    layout = frame.layout
    samples = stream.received
    starts = stream_frame.window_start
    chain = BitTrueChain(frame, num_ant, fft_shift)
    fixed = chain.run(samples, starts)
    reference = ReferenceReceiver(frame, num_ant, fft_shift).run(samples, starts)
    true_noise = stream.channels[0].noise_variance() * stream.gain**2 * frame.fft_size / 4.0**fft_shift
    streams = stream_list(layout)
    clusters = layout.allocated_clusters()

    # FFT output
    clipped = 0
    bins = 0
    for index, symbol in enumerate(frame.symbols):
        if symbol.kind != KIND_DATA:
            continue
        for ant in range(num_ant):
            window = samples[ant, starts[index] : starts[index] + frame.fft_size]
            clipped += bit_fft.transform(np.real(window).astype(np.int64), np.imag(window).astype(np.int64), fft_shift)[3]
            bins += frame.fft_size

    stages = {name: [[], []] for name in ("fft", "raw", "streams", "channel", "symbols")}
    noise = [[], []]
    sinr = [[], []]
    sign_differs = 0
    bit_errors = {"bittrue": 0, "reference": 0}
    bit_count = 0
    expected_errors = 0.0
    for index in sorted(fixed):
        bt = fixed[index]
        rf = reference[index]
        for ant in range(num_ant):
            stages["fft"][0] += [complex(i, q) for _, i, q in bt.data[ant]]
            stages["fft"][1] += list(reference_spectrum(rf, reference_rx_spectrum(stream, stream_frame, index, ant, fft_shift)))
            history = chain.history[(index, ant)]
            for sc, (ri, rq) in history.items():
                stages["raw"][0].append(complex(ri, rq))
                stages["raw"][1].append(raw_reference(frame, index, ant, sc, stream, stream_frame, fft_shift))
        for (ant, ordinal, number), (vi, vq) in bt.values.items():
            position, layer = streams[number]
            stages["streams"][0].append(complex(vi, vq))
            stages["streams"][1].append(rf.streams[(clusters[ordinal], position, layer)][ant])
        stages["channel"][0] += list(bt.channel.ravel())
        stages["channel"][1] += list(rf.channel.ravel())
        stages["symbols"][0] += list(bt.symbols.ravel())
        stages["symbols"][1] += list(rf.symbols.ravel())
        for ordinal, cluster in enumerate(clusters):
            noise[0].append(bt.noise[ordinal])
            noise[1].append(rf.noise[cluster])
        sinr[0] += list(bt.sinr.ravel())
        sinr[1] += list(rf.sinr.ravel())
        for layer in range(frame.num_layer):
            sent = stream_frame.signal.bits[index][layer]
            bit_llr = bt.llr[layer].reshape(sent.shape)
            ref_llr = rf.llr[layer]
            sign_differs += int(np.sum((bit_llr < 0) != (ref_llr < 0)))
            bit_errors["bittrue"] += int(np.sum((bit_llr < 0) != sent))
            bit_errors["reference"] += int(np.sum((ref_llr < 0) != sent))
            bit_count += sent.size
            expected_errors += np.sum(qam_bit_error(true_sinr(rf.channel, true_noise)[:, layer], sent.shape[1])) * sent.shape[1]

    figures = {name: error_db(*pair) for name, pair in stages.items()}
    figures["clipped_percent"] = 100.0 * clipped / bins
    figures["noise_ratio_db"] = float(10 * np.log10(np.mean(noise[0]) / np.mean(noise[1])))
    # medians, because symbols at the start of a segment have only the noise floor
    sinr_db = [10 * np.log10(np.maximum(np.asarray(values), 1e-12)) for values in sinr]
    figures["sinr_ratio_db"] = float(np.median(sinr_db[0] - sinr_db[1]))
    figures["true_noise_db"] = float(10 * np.log10(true_noise))
    estimated = [value for value in noise[1] if value > 1.0]
    figures["reference_noise_db"] = float(10 * np.log10(np.mean(estimated))) if estimated else float("-inf")
    figures["reference_sinr_db"] = float(np.median(sinr_db[1]))
    actual = np.concatenate([true_sinr(reference[i].channel, true_noise).ravel() for i in sorted(reference)])
    figures["true_sinr_db"] = float(np.median(10 * np.log10(actual)))
    figures["sign_differs"] = sign_differs
    figures["bittrue_errors"] = bit_errors["bittrue"]
    figures["reference_errors"] = bit_errors["reference"]
    figures["bits"] = bit_count
    figures["expected_errors"] = expected_errors
    return figures


def reference_rx_spectrum(stream, stream_frame, index, ant, fft_shift):
    """Ideal DFT of one antenna window over 2^fft_shift, indexed by subcarrier."""
    frame = stream_frame.frame
    size = frame.fft_size
    start = stream_frame.window_start[index]
    window = np.asarray(stream.received[ant, start : start + size], dtype=complex)
    spectrum = np.fft.fft(window) * 2.0**-fft_shift
    return spectrum[(np.arange(size) + size // 2) % size]


def reference_spectrum(result, spectrum):
    """The ideal spectrum at the data subcarriers of a symbol, in visiting order."""
    return spectrum[result.data_sc]


def raw_reference(frame, index, ant, sc, stream, stream_frame, fft_shift):
    row = frame.burst_symbol_index()[index] % frame.layout.period
    kind = frame.layout.pattern[row, (sc - frame.layout.first_sc) % frame.layout.cluster_size]
    spectrum = reference_rx_spectrum(stream, stream_frame, index, ant, fft_shift)
    return spectrum[sc] / frame.layout.pilot_value(row, kind - 2, sc)
