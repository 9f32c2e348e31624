# ============================================================================
# chain.py : bit-true chain from FFT window to channel matrix
# ============================================================================

from dataclasses import dataclass, field

import numpy as np

from ..frame import FIT_LINEAR, FIT_ML, FIT_TIME, KIND_DATA, RE_DATA, RE_PILOT0
from . import eq, ffit, fft, llr, ls, map as mapper, tfit


def stream_list(layout):
    """(position, layer) streams in stream order over all pattern rows."""
    streams = set()
    for row in range(layout.pattern.shape[0]):
        for position in range(layout.cluster_size):
            kind = layout.pattern[row, position]
            if kind >= 2:
                streams.add((position, kind - 2))
    return sorted(streams)


def noise_scale_word(boost, count):
    """TFIT_SCALE of a shape: boost^2 / (n - 2), 14 fraction bits, in the
    squared units of the FFT output."""
    if count < 3:
        return 0
    return int(np.floor(boost**2 / (count - 2) * 16384 + 0.5))


@dataclass
class ChainSymbol:
    index: int
    data_sc: list
    channel: np.ndarray
    noise: dict
    cpe_sums: tuple
    cpe_choice: ls.CpeSums = None
    values: dict = field(default_factory=dict)
    data: dict = field(default_factory=dict)
    symbols: np.ndarray = None
    sinr: np.ndarray = None
    llr: dict = field(default_factory=dict)
    packets: list = field(default_factory=list)
    rank: int = 0


class BitTrueChain:
    def __init__(self, frame, num_ant, fft_shift, noise_floor=1, llr_shift=4, kept_noise=None):
        self.noise_floor = noise_floor
        self.llr_shift = llr_shift
        self.frame = frame
        self.num_ant = num_ant
        self.fft_shift = fft_shift
        self.streams = stream_list(frame.layout)
        self.recip = tfit.recip_table()
        self.rboost = [ls.rboost_word(b) for b in frame.layout.boost]
        self.history = {}
        self.data = {}
        self.exponent = {}
        self.kept_noise = {} if kept_noise is None else kept_noise
        self.dropped = set()
        self.build_layers = None
        self.segment_spans = None

    # ------------------------------------------------------------------------
    # FFT, map and raw estimates
    # ------------------------------------------------------------------------
    def front(self, received, window_start):
        frame = self.frame
        size = frame.fft_size
        for index, symbol in enumerate(frame.symbols):
            if symbol.kind == 0:
                continue
            start = window_start[index]
            for ant in range(self.num_ant):
                window = received[ant, start : start + size]
                yi, yq, exponent, _, _ = fft.transform(
                    np.real(window).astype(np.int64), np.imag(window).astype(np.int64), self.fft_shift
                )
                self.exponent[(index, ant)] = exponent
                pilots, data = mapper.map_frame(frame, index, yi, yq)
                raw = {}
                for ordinal, sc, layer, seq, pi, pq in pilots:
                    raw[sc] = ls.raw_estimate(pi, pq, seq, self.rboost[layer])
                self.history[(index, ant)] = raw
                self.data[(index, ant)] = data

    # ------------------------------------------------------------------------
    # Fits
    # ------------------------------------------------------------------------
    def fit_symbol(self, segment, index, kept_noise):
        """Stream values, present streams and cluster noise of one data
        symbol. A cluster without a residual keeps the last estimate of its
        cluster index from any earlier symbol, segment or frame in
        kept_noise, or takes the floor if it has none (datasheet section
        10.7.4). Linear fallback leaves the kept estimates alone."""
        frame = self.frame
        layout = frame.layout
        period = layout.period
        rows = frame.burst_symbol_index()
        row = rows[index] % period
        lb = min(frame.lookback, index - segment[0])
        la = min(frame.lookahead, segment[1] - index)
        values = {}
        present = set()
        noise = {}
        for ordinal, cluster in enumerate(layout.allocated_clusters()):
            scs = layout.cluster_scs(cluster)
            scaled = []
            for number, (position, layer) in enumerate(self.streams):
                rot = tfit.rot_mask(layout, layer, position, row)
                if frame.fit_mode == FIT_LINEAR:
                    slope = np.zeros(14, dtype=np.int64)
                    intercept = tfit.linear_weights(la, lb, rot, period, self.recip)
                    count = len(tfit.shape_terms(la, lb, rot, period))
                else:
                    slope, intercept, count = tfit.shape_weights(la, lb, rot, period)
                if count == 0:
                    continue
                present.add(number)
                for ant in range(self.num_ant):
                    pilots = {}
                    for i, _ in tfit.shape_terms(la, lb, rot, period):
                        pilots[i] = self.history[(index - lb + i, ant)][scs[position]]
                    value, residual = tfit.fit_stream(pilots, slope, intercept, lb)
                    values[(ant, ordinal, number)] = value
                    if frame.fit_mode == FIT_TIME and count >= 3:
                        word = noise_scale_word(layout.boost[layer], count)
                        scaled.append(tfit.scaled_residual(residual, word))
            if frame.fit_mode != FIT_TIME:
                noise[ordinal] = self.noise_floor_word()
                continue
            estimate = tfit.noise_estimate(scaled, self.recip)
            if estimate is None:
                estimate = kept_noise.get(cluster, self.noise_floor_word())
            else:
                kept_noise[cluster] = estimate
            noise[ordinal] = estimate
        return values, present, noise

    def noise_floor_word(self):
        return int(self.noise_floor)

    def cpe(self, index, values):
        """CPE sums of data symbol index. In FIT_MODE 1 every beat is empty,
        so the sums are zero."""
        frame = self.frame
        layout = frame.layout
        row = frame.burst_symbol_index()[index] % layout.period
        stride = int(np.sum(layout.pattern[row, : layout.cluster_size] >= RE_PILOT0))
        beats = [[] for _ in range(self.num_ant)]
        for ant, pairs in enumerate(beats):
            if frame.fit_mode != FIT_TIME:
                continue
            for ordinal, cluster in enumerate(layout.allocated_clusters()):
                scs = layout.cluster_scs(cluster)
                for number, (position, layer) in enumerate(self.streams):
                    if layout.pattern[row, position] != 2 + layer:
                        continue
                    pairs.append((self.history[(index, ant)][scs[position]], values[(ant, ordinal, number)]))
        return ls.cpe_choice(beats, stride)

    def frequency(self, index, values, present):
        frame = self.frame
        layout = frame.layout
        row = frame.burst_symbol_index()[index] % layout.period
        data_positions = [p for p in range(layout.cluster_size) if layout.pattern[row, p] == RE_DATA]
        clusters = layout.allocated_clusters()
        matrix = np.zeros((len(clusters) * len(data_positions), self.num_ant, frame.num_layer), dtype=complex)
        for layer in range(frame.num_layer):
            numbers = [n for n, (p, l) in enumerate(self.streams) if l == layer and n in present]
            positions = [self.streams[n][0] for n in numbers]
            weight_a, weight_b = ffit.weight_set(positions)
            for ordinal in range(len(clusters)):
                for ant in range(self.num_ant):
                    stream_values = [values[(ant, ordinal, n)] for n in numbers]
                    h = ffit.channel(stream_values, weight_a, weight_b, data_positions)
                    rows = slice(ordinal * len(data_positions), (ordinal + 1) * len(data_positions))
                    matrix[rows, ant, layer] = [complex(i, q) for i, q in h]
        return matrix

    # ------------------------------------------------------------------------
    # Whole frame
    # ------------------------------------------------------------------------
    def segments(self, dropped=()):
        """Fit segments: every burst split around its dropped symbols, since a
        DROP marker ends a segment and the next symbol starts one."""
        spans = []
        for first, last in self.frame.bursts():
            start = None
            for index in range(first, last + 2):
                if index <= last and index not in dropped:
                    start = index if start is None else start
                elif start is not None:
                    spans.append((start, index - 1))
                    start = None
        return spans

    def run(self, received, window_start, dropped=()):
        self.front(received, window_start)
        frame = self.frame

        # ML smoothing frames
        if frame.fit_mode == FIT_ML:
            from . import ml

            return ml.run_frame(self, self.dropped, self.build_layers)

        results = {}
        spans = self.segment_spans if self.segment_spans is not None else self.segments(set(dropped))
        for first, last in spans:
            for index in range(first, last + 1):
                if frame.symbols[index].kind != KIND_DATA:
                    continue
                values, present, noise = self.fit_symbol((first, last), index, self.kept_noise)
                matrix = self.frequency(index, values, present)
                data = {ant: self.data[(index, ant)] for ant in range(self.num_ant)}
                choice = self.cpe(index, values)
                results[index] = ChainSymbol(
                    index=index,
                    data_sc=[sc for sc, _, _ in data[0]],
                    channel=matrix,
                    noise=noise,
                    cpe_sums=(choice.x, choice.y),
                    cpe_choice=choice,
                    values=values,
                    data=data,
                )
                self.equalize(results[index])
        return results

    # ------------------------------------------------------------------------
    # Equalizer and demapper
    # ------------------------------------------------------------------------
    def equalize(self, result, phasor=None):
        """Symbols, SINRs, LLRs and packets of one data symbol. Without a
        phasor the CPE is the rounded reference of its X and Y sums."""
        frame = self.frame
        layout = frame.layout
        symbol = frame.symbols[result.index]
        layers = frame.num_layer
        if phasor is None:
            _, phasor = ls.cpe_reference(*result.cpe_sums)
        row = frame.burst_symbol_index()[result.index] % layout.period
        per_cluster = int(np.sum(layout.pattern[row, : layout.cluster_size] == RE_DATA))
        symbols = np.zeros((len(result.data_sc), layers), dtype=complex)
        sinr = np.zeros((len(result.data_sc), layers))
        llrs = {layer: [] for layer in range(layers)}
        result.packets = []
        result.sinr_words = []
        result.rank = 0
        clusters = layout.allocated_clusters()
        for ordinal, cluster in enumerate(clusters):
            packet = {layer: [] for layer in range(layers)}
            for offset in range(per_cluster):
                re = ordinal * per_cluster + offset
                h = [
                    [(int(result.channel[re, a, l].real), int(result.channel[re, a, l].imag)) for l in range(layers)]
                    for a in range(self.num_ant)
                ]
                y = [(result.data[a][re][1], result.data[a][re][2]) for a in range(self.num_ant)]
                out, words, rank = eq.equalize(h, y, result.noise[ordinal], self.noise_floor, phasor)
                result.rank += int(rank)
                result.sinr_words.append(list(words))
                for layer in range(layers):
                    symbols[re, layer] = complex(*out[layer]) / 4096
                    sinr[re, layer] = eq.sinr_value(words[layer])
                    values, _ = llr.demap(out[layer], words[layer], symbol.mod[layer], self.llr_shift)
                    packet[layer] += values
                    llrs[layer].append(values)
            for layer in range(layers):
                eos = ordinal == len(clusters) - 1 and layer == layers - 1
                result.packets.append((cluster, layer, eos, packet[layer]))
        result.symbols = symbols
        result.sinr = sinr
        result.llr = {layer: np.array(values) for layer, values in llrs.items()}
