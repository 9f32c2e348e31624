# ============================================================================
# ref_rx.py : floating-point reference receiver, stage by stage
# ============================================================================

from dataclasses import dataclass, field

import numpy as np

from model.frame import FIT_TIME, KIND_DATA, RE_DATA, RE_PILOT0
from model.tx import qam_points


# ----------------------------------------------------------------------------
# Stages of one data symbol
# ----------------------------------------------------------------------------
@dataclass
class RefSymbol:
    index: int
    data_sc: np.ndarray
    streams: dict
    channel: np.ndarray
    noise: dict
    cpe: float
    symbols: np.ndarray
    sinr: np.ndarray
    llr: dict = field(default_factory=dict)
    cpe_every_antenna: bool = True
    cpe_power: tuple = None


def lstsq_line(times, values, at):
    """Value at `at` and residual sum of the least-squares line through
    (times, values), by numpy.linalg.lstsq. One point gives a constant."""
    times = np.asarray(times, dtype=float)
    values = np.asarray(values, dtype=complex)
    if len(times) == 1:
        return values[0], 0.0
    design = np.stack([times - at, np.ones_like(times)], axis=1)
    coefficients = np.linalg.lstsq(design, values, rcond=None)[0]
    residual = float(np.sum(np.abs(values - design @ coefficients) ** 2))
    return coefficients[1], residual


def maxlog(symbols, sinr, bits_per_re):
    """SINR-scaled max-log metric per bit, positive for a likely 0."""
    points, labels = qam_points(bits_per_re)
    distance = np.abs(symbols[:, None] - points[None, :]) ** 2
    out = np.zeros((len(symbols), bits_per_re))
    for bit in range(bits_per_re):
        one = labels[:, bit] == 1
        out[:, bit] = distance[:, one].min(axis=1) - distance[:, ~one].min(axis=1)
    return out * sinr[:, None]


# ----------------------------------------------------------------------------
# Receiver
# ----------------------------------------------------------------------------
class ReferenceReceiver:
    """Ideal FFT, LS pilot estimates, time and frequency line fits by
    numpy.linalg.lstsq, unbiased MMSE and max-log, all in floating point.

    Every value is in the units of the design's FFT output (the DFT over
    2^scale_log2), so each stage compares with the bit-true chain directly.
    Fit modes other than the time fit are not modelled."""

    def __init__(self, frame, num_ant, scale_log2, noise_floor=1.0):
        if frame.fit_mode != FIT_TIME:
            raise ValueError("only the time fit is modelled")
        self.frame = frame
        self.layout = frame.layout
        self.num_ant = num_ant
        self.scale = 2.0**-scale_log2
        self.noise_floor = noise_floor
        self.rows = frame.burst_symbol_index()
        self.spectrum = {}
        self.raw = {}

    def row(self, index):
        return self.rows[index] % self.layout.period

    def streams(self):
        """(position, layer) of every pilot stream over all pattern rows."""
        pattern = self.layout.pattern
        found = {(int(p), int(k) - RE_PILOT0) for r in range(pattern.shape[0]) for p, k in enumerate(pattern[r]) if k >= RE_PILOT0}
        return sorted(found)

    # FFT and raw pilots
    def transform(self, received, window_start):
        size = self.frame.fft_size
        bins = (np.arange(size) + size // 2) % size
        for index, symbol in enumerate(self.frame.symbols):
            if symbol.kind != KIND_DATA:
                continue
            start = int(window_start[index])
            window = np.asarray(received[:, start : start + size], dtype=complex)
            self.spectrum[index] = np.fft.fft(window, axis=1)[:, bins] * self.scale
            row = self.row(index)
            raw = {}
            for cluster in self.layout.allocated_clusters():
                for position, sc in enumerate(self.layout.cluster_scs(cluster)):
                    kind = self.layout.pattern[row, position]
                    if kind >= RE_PILOT0:
                        layer = kind - RE_PILOT0
                        raw[sc] = self.spectrum[index][:, sc] / self.layout.pilot_value(row, layer, sc)
            self.raw[index] = raw

    # Time fit
    def fit_time(self, segment, index):
        """Stream values {(cluster, position, layer): per-antenna array} at
        index and the residual terms of each cluster."""
        frame = self.frame
        first = max(index - frame.lookback, segment[0])
        last = min(index + frame.lookahead, segment[1])
        values = {}
        terms = {}
        for cluster in self.layout.allocated_clusters():
            scs = self.layout.cluster_scs(cluster)
            terms[cluster] = []
            for position, layer in self.streams():
                times = [
                    t
                    for t in range(first, last + 1)
                    if frame.symbols[t].kind == KIND_DATA and self.layout.pattern[self.row(t), position] == RE_PILOT0 + layer
                ]
                if not times:
                    continue
                fitted = np.zeros(self.num_ant, dtype=complex)
                for ant in range(self.num_ant):
                    pilots = [self.raw[t][scs[position]][ant] for t in times]
                    fitted[ant], residual = lstsq_line(times, pilots, index)
                    if len(times) >= 3:
                        terms[cluster].append(residual * self.layout.boost[layer] ** 2 / (len(times) - 2))
                values[(cluster, position, layer)] = fitted
        return values, terms

    # Common phase error
    def fit_cpe(self, index, values):
        """Angle, choice of sums and (P_L, E_L, n_L, P_H, Q_H, n_H) of the
        CPE against the symbol's own fitted lines, in real arithmetic, with
        d = raw - fit and u = Re(d * conj(fit)). The lower antennas take
        part when P_L >= 8 * E_L and their fit power per pilot is at least
        1/16 of that of the highest antenna's first allocated cluster.
        Without them the highest antenna's pilots are taken in order from
        that cluster on until n_H >= 4 and P_H^2 >= 4096 * Q_H or they end."""
        layout = self.layout
        row = self.row(index)
        positions = np.flatnonzero(layout.pattern[row, : layout.cluster_size] >= RE_PILOT0)
        if positions.size == 0:
            return 0.0, True, None
        raw = []
        fitted = []
        for cluster in layout.allocated_clusters():
            scs = layout.cluster_scs(cluster)
            for position in positions:
                raw.append(self.raw[index][scs[position]])
                fitted.append(values[(cluster, position, layout.pattern[row, position] - RE_PILOT0)])
        raw = np.array(raw, dtype=complex).reshape(-1, self.num_ant)
        fitted = np.array(fitted, dtype=complex).reshape(-1, self.num_ant)
        terms = raw * np.conj(fitted)
        if self.num_ant == 1:
            total = np.sum(terms)
            every = True
            power = None
        else:
            lower_power = float(np.sum(np.abs(fitted[:, :-1]) ** 2))
            lower_error = float(np.sum(np.abs(raw[:, :-1] - fitted[:, :-1]) ** 2))
            lower_pilots = fitted[:, :-1].size
            power_run = np.cumsum(np.abs(fitted[:, -1]) ** 2)
            spread_run = np.cumsum(np.real((raw[:, -1] - fitted[:, -1]) * np.conj(fitted[:, -1])) ** 2)
            first = positions.size
            carry = lower_power >= 8 * lower_error
            every = carry and 16 * first * lower_power >= lower_pilots * power_run[first - 1]
            if every:
                count = first
            else:
                counts = np.arange(1, len(power_run) + 1)
                precise = (counts >= max(first, 4)) & (power_run**2 >= 4096 * spread_run)
                count = int(np.flatnonzero(precise)[0]) + 1 if precise.any() else len(power_run)
            total = np.sum(terms[:count, -1]) + (np.sum(terms[:, :-1]) if every else 0)
            highest = (float(power_run[count - 1]), float(spread_run[count - 1]), count)
            power = (lower_power, lower_error, lower_pilots) + highest
        cpe = float(np.angle(total)) if total != 0 else 0.0
        return cpe, every, power

    # Frequency fit
    def fit_frequency(self, values, cluster, positions):
        """H (REs x antennas x layers) at the data positions of a cluster, or
        None when a layer has no present stream."""
        layers = self.frame.num_layer
        matrix = np.zeros((len(positions), self.num_ant, layers), dtype=complex)
        for layer in range(layers):
            present = [p for p, l in self.streams() if l == layer and (cluster, p, l) in values]
            if not present:
                return None
            for ant in range(self.num_ant):
                samples = [values[(cluster, p, layer)][ant] for p in present]
                for i, position in enumerate(positions):
                    matrix[i, ant, layer] = lstsq_line(present, samples, position)[0]
        return matrix

    # Whole frame
    def run(self, received, window_start, segments=None):
        self.transform(received, window_start)
        frame = self.frame
        kept = {}
        results = {}
        for segment in segments or frame.bursts():
            for index in range(segment[0], segment[1] + 1):
                if frame.symbols[index].kind != KIND_DATA:
                    continue
                results[index] = self.symbol(segment, index, kept)
        return results

    def symbol(self, segment, index, kept):
        frame = self.frame
        layout = self.layout
        layers = frame.num_layer
        row = self.row(index)
        values, terms = self.fit_time(segment, index)

        # noise per cluster
        noise = {}
        for cluster, found in terms.items():
            if found:
                kept[cluster] = float(np.mean(found))
            noise[cluster] = kept.get(cluster, self.noise_floor)

        cpe, every, power = self.fit_cpe(index, values)

        # channel, MMSE and max-log
        positions = np.flatnonzero(layout.pattern[row] == RE_DATA)
        data_sc = []
        channel = []
        symbols = []
        sinr = []
        for cluster in layout.allocated_clusters():
            scs = layout.cluster_scs(cluster)[positions]
            matrix = self.fit_frequency(values, cluster, positions)
            s2 = max(noise[cluster], self.noise_floor)
            for i, sc in enumerate(scs):
                data_sc.append(sc)
                if matrix is None:
                    channel.append(np.zeros((self.num_ant, layers), dtype=complex))
                    symbols.append(np.zeros(layers, dtype=complex))
                    sinr.append(np.zeros(layers))
                    continue
                h = matrix[i]
                y = self.spectrum[index][:, sc] * np.exp(-1j * cpe)
                gram = h.conj().T @ h + s2 * np.eye(layers)
                inverse = np.linalg.inv(gram)
                bias = np.real(np.diag(inverse @ h.conj().T @ h))
                channel.append(h)
                symbols.append((inverse @ h.conj().T @ y) / bias)
                sinr.append(1.0 / (s2 * np.real(np.diag(inverse))) - 1.0)
        result = RefSymbol(
            index=index,
            data_sc=np.array(data_sc),
            streams=values,
            channel=np.array(channel),
            noise=noise,
            cpe=cpe,
            symbols=np.array(symbols),
            sinr=np.array(sinr),
            cpe_every_antenna=every,
            cpe_power=power,
        )
        for layer in range(layers):
            bits = 2 * (frame.symbols[index].mod[layer] + 1)
            result.llr[layer] = maxlog(result.symbols[:, layer], result.sinr[:, layer], bits)
        return result
