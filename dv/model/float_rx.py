# ============================================================================
# float_rx.py : floating-point model of the receiver algorithms
# ============================================================================

from dataclasses import dataclass, field

import numpy as np

from .float_ml import filter_taps
from .frame import FIT_LINEAR, FIT_ML, FIT_TIME, KIND_DATA, KIND_PREAMBLE, MOD_BITS, RE_DATA, RE_PILOT0
from .tx import bin_of, qam_points

# ----------------------------------------------------------------------------
# Line fits
# ----------------------------------------------------------------------------
def line_weights(positions, at):
    """Weights w with value(at) = w . p for the least-squares line through
    pilots p at positions. One pilot gives a constant."""
    positions = np.asarray(positions, dtype=float)
    if len(positions) == 0:
        raise ValueError("no pilot")
    if len(positions) == 1:
        return np.ones(1)
    design = np.stack([positions - at, np.ones_like(positions)], axis=1)
    gram = design.T @ design
    inverse = np.array([[gram[1, 1], -gram[0, 1]], [-gram[1, 0], gram[0, 0]]]) / np.linalg.det(gram)
    return (inverse @ design.T)[1]


def line_fit(positions, values, at):
    """Value at `at`, slope and residual sum of the least-squares line."""
    positions = np.asarray(positions, dtype=float)
    values = np.asarray(values)
    if len(positions) == 1:
        return values[0], 0.0, 0.0
    design = np.stack([positions - at, np.ones_like(positions)], axis=1)
    gram = design.T @ design
    inverse = np.array([[gram[1, 1], -gram[0, 1]], [-gram[1, 0], gram[0, 0]]]) / np.linalg.det(gram)
    slope, value = inverse @ (design.T @ values)
    fitted = slope * (positions - at) + value
    residual = float(np.sum(np.abs(values - fitted) ** 2))
    return value, slope, residual


# ----------------------------------------------------------------------------
# ML smoothing filter
# ----------------------------------------------------------------------------
def srrc_taps(q, rolloff):
    """Orthogonal square-root raised-cosine filter W(k), |k| <= 2Q, from
    "Interpolation-Based Maximum Likelihood Channel Estimation Using OFDM Pilot
    Symbols", Section 4, with period Q and unit energy."""
    k = np.arange(-2 * q, 2 * q + 1, dtype=float)
    t = k / q
    beta = rolloff
    taps = np.zeros_like(t)
    for i, x in enumerate(t):
        if x == 0:
            taps[i] = 1 - beta + 4 * beta / np.pi
        elif beta > 0 and np.isclose(abs(x), 1 / (4 * beta)):
            taps[i] = beta / np.sqrt(2) * (
                (1 + 2 / np.pi) * np.sin(np.pi / (4 * beta)) + (1 - 2 / np.pi) * np.cos(np.pi / (4 * beta))
            )
        else:
            numerator = np.sin(np.pi * (1 - beta) * x) + 4 * beta * x * np.cos(np.pi * (1 + beta) * x)
            taps[i] = numerator / (np.pi * x * (1 - (4 * beta * x) ** 2))
    return taps / np.sqrt(q)


def ml_smooth(raw, positions, q, taps, shift, fft_size):
    """Project raw estimates at subcarriers `positions` onto the reduced set
    and expand back. shift (samples) is the ramp that centres the delay span."""
    half = (len(taps) - 1) // 2
    positions = np.asarray(positions)
    ramp = np.exp(2j * np.pi * positions * shift / fft_size)
    centred = raw * ramp
    first = int(np.floor((positions.min() - half) / q))
    last = int(np.ceil((positions.max() + half) / q))
    coefficients = []
    for n in range(first, last + 1):
        offset = positions - q * n
        inside = np.abs(offset) <= half
        coefficients.append(np.sum(centred[inside] * taps[offset[inside] + half]))
    smooth = np.zeros(len(positions), dtype=complex)
    for index, n in enumerate(range(first, last + 1)):
        offset = positions - q * n
        inside = np.abs(offset) <= half
        smooth[inside] += coefficients[index] * taps[offset[inside] + half]
    return smooth / ramp


def ml_noise_gain(positions, q, taps):
    """Filter-energy prediction of the smoothed noise variance per unit raw noise."""
    half = (len(taps) - 1) // 2
    positions = np.asarray(positions)
    first = int(np.floor((positions.min() - half) / q))
    last = int(np.ceil((positions.max() + half) / q))
    gain = np.zeros(len(positions))
    for n in range(first, last + 1):
        offset = positions - q * n
        inside = np.abs(offset) <= half
        gain[inside] += taps[offset[inside] + half] ** 2
    return gain


# ----------------------------------------------------------------------------
# Demapping
# ----------------------------------------------------------------------------
def maxlog_llr(symbols, sinr, bits_per_re):
    """Max-log LLRs (positive for a likely 0) of unit-power unbiased symbols."""
    points, labels = qam_points(bits_per_re)
    distance = np.abs(np.asarray(symbols)[:, None] - points[None, :]) ** 2
    llr = np.zeros((len(symbols), bits_per_re))
    for bit in range(bits_per_re):
        one = labels[:, bit] == 1
        llr[:, bit] = distance[:, one].min(axis=1) - distance[:, ~one].min(axis=1)
    return llr * np.asarray(sinr)[:, None]


# ----------------------------------------------------------------------------
# Receiver
# ----------------------------------------------------------------------------
@dataclass
class SymbolResult:
    index: int
    data_sc: np.ndarray
    channel: np.ndarray
    noise: dict
    cpe: float
    symbols: np.ndarray
    sinr: np.ndarray
    llr: dict = field(default_factory=dict)
    erased: set = field(default_factory=set)
    cpe_every_antenna: bool = True
    cpe_power: tuple = None


class FloatReceiver:
    def __init__(self, frame, num_ant):
        self.frame = frame
        self.num_ant = num_ant
        self.size = frame.fft_size
        self.spectra = {}
        self.raw = {}
        self.kept_noise = {}

    # ------------------------------------------------------------------------
    # Front of the chain
    # ------------------------------------------------------------------------
    def transform(self, samples, window_start):
        """FFT of every non-skip symbol. window_start holds the receive sample
        index of each symbol's FFT window."""
        size = self.size
        for index, symbol in enumerate(self.frame.symbols):
            if symbol.kind not in (KIND_DATA, KIND_PREAMBLE):
                continue
            start = window_start[index]
            window = samples[:, start : start + size]
            spectrum = np.fft.fft(window, axis=1) / np.sqrt(size)
            self.spectra[index] = spectrum[:, bin_of(np.arange(size), size)]

    def pilot_reference(self, index, layer, sc):
        row = self.frame.burst_symbol_index()[index] % self.frame.layout.period
        return self.frame.layout.pilot_value(row, layer, sc)

    def row(self, index):
        return self.frame.burst_symbol_index()[index] % self.frame.layout.period

    def raw_pilot(self, index, ant, layer, sc):
        return self.spectra[index][ant, sc] / self.pilot_reference(index, layer, sc)

    # ------------------------------------------------------------------------
    # Time fit
    # ------------------------------------------------------------------------
    def stream_samples(self, segment, index, layer, position, cluster):
        """Times and raw pilots of one stream inside the clipped window of index."""
        frame = self.frame
        layout = frame.layout
        first = max(index - frame.lookback, segment[0])
        last = min(index + frame.lookahead, segment[1])
        sc = layout.cluster_scs(cluster)[position]
        times = []
        for t in range(first, last + 1):
            if frame.symbols[t].kind != KIND_DATA:
                continue
            if layout.pattern[self.row(t), position] == RE_PILOT0 + layer:
                times.append(t)
        return np.array(times), sc

    def fit_streams(self, segment, index):
        """Stream values at index: {(ant, layer, cluster, position): value},
        residuals {(cluster): [(res, n, layer)]} and the pilots of index itself."""
        frame = self.frame
        layout = frame.layout
        values = {}
        residuals = {}
        for cluster in layout.allocated_clusters():
            residuals[cluster] = []
            for layer in range(frame.num_layer):
                for position in layout.pilot_positions(layer):
                    times, sc = self.stream_samples(segment, index, layer, position, cluster)
                    if len(times) == 0:
                        continue
                    for ant in range(self.num_ant):
                        pilots = np.array([self.raw_pilot(t, ant, layer, sc) for t in times])
                        if frame.fit_mode == FIT_LINEAR:
                            value = self.interpolate(times, pilots, index)
                            residual = 0.0
                        else:
                            value, _, residual = line_fit(times, pilots, index)
                        values[(ant, layer, cluster, position)] = value
                        if frame.fit_mode == FIT_TIME and len(times) >= 3:
                            residuals[cluster].append((residual, len(times), layer))
        return values, residuals

    @staticmethod
    def interpolate(times, pilots, index):
        before = times <= index
        after = times >= index
        if not before.any():
            return pilots[np.argmax(after)]
        if not after.any():
            return pilots[np.flatnonzero(before)[-1]]
        low = np.flatnonzero(before)[-1]
        high = np.flatnonzero(after)[0]
        if times[high] == times[low]:
            return pilots[low]
        weight = (index - times[low]) / (times[high] - times[low])
        return pilots[low] + weight * (pilots[high] - pilots[low])

    # ------------------------------------------------------------------------
    # Frequency fit
    # ------------------------------------------------------------------------
    def frequency_fit(self, values, cluster, layer, ant, positions_out):
        layout = self.frame.layout
        present = [p for p in layout.pilot_positions(layer) if (ant, layer, cluster, p) in values]
        if not present:
            return None
        samples = np.array([values[(ant, layer, cluster, p)] for p in present])
        if len(present) == 1:
            return np.full(len(positions_out), samples[0])
        out = np.zeros(len(positions_out), dtype=complex)
        for i, position in enumerate(positions_out):
            out[i] = line_fit(present, samples, position)[0]
        return out

    # ------------------------------------------------------------------------
    # ML smoothing
    # ------------------------------------------------------------------------
    def ml_estimate(self, first, last):
        """Smoothed channel (ant x layer x subcarrier) and noise per cluster of
        the preambles of the burst [first, last]."""
        frame = self.frame
        layout = frame.layout
        positions = np.concatenate([layout.cluster_scs(c) for c in layout.allocated_clusters()])
        taps = filter_taps(frame.ml_q, frame.ml_rolloff)
        channel = np.zeros((self.num_ant, frame.num_layer, self.size), dtype=complex)
        squared = {c: [] for c in layout.allocated_clusters()}
        for layer in range(frame.num_layer):
            preambles = [
                t
                for t in range(first, last + 1)
                if frame.symbols[t].kind == KIND_PREAMBLE and frame.symbols[t].pre_layer == layer
            ]
            for ant in range(self.num_ant):
                raws = np.array([[self.raw_pilot(t, ant, layer, sc) for sc in positions] for t in preambles])
                smooth = ml_smooth(raws.mean(axis=0), positions, frame.ml_q, taps, frame.ml_shift, self.size)
                channel[ant, layer, positions] = smooth
                for t_index in range(len(preambles)):
                    error = np.abs(raws[t_index] - smooth) ** 2 * layout.boost[layer] ** 2
                    for cluster in layout.allocated_clusters():
                        scs = layout.cluster_scs(cluster)
                        squared[cluster].append(error[np.isin(positions, scs)].mean())
        noise = {c: float(np.mean(v)) for c, v in squared.items()}
        return channel, noise

    # ------------------------------------------------------------------------
    # Whole frame
    # ------------------------------------------------------------------------
    def run(self, samples=None, window_start=None, segments=None):
        if samples is not None:
            self.transform(samples, window_start)
        frame = self.frame
        results = {}
        for first, last in frame.bursts():
            spans = segments or [(first, last)]
            ml_channel = None
            if frame.fit_mode == FIT_ML:
                ml_channel, ml_noise = self.ml_estimate(first, last)
            for segment in spans:
                if segment[0] < first or segment[1] > last:
                    continue
                for index in range(segment[0], segment[1] + 1):
                    if frame.symbols[index].kind != KIND_DATA:
                        continue
                    if ml_channel is not None:
                        result = self.equalize_ml(index, ml_channel, ml_noise)
                    else:
                        result = self.equalize_fit(segment, index, self.kept_noise)
                    results[index] = result
        return results

    def data_positions(self, index, cluster):
        row = self.row(index)
        pattern = self.frame.layout.pattern[row]
        positions = np.flatnonzero(pattern == RE_DATA)
        return positions, self.frame.layout.cluster_scs(cluster)[positions]

    def cpe_angle(self, terms):
        """Angle of the summed raw * conj(estimate) terms of an ML symbol.
        terms holds each antenna's terms in pilot order, and every term of
        every antenna is summed."""
        summed = [term for ant in terms for term in ant]
        total = complex(sum(summed))
        return float(np.angle(total)) if total != 0 else 0.0

    def fit_cpe(self, pairs, stride):
        """Angle, choice of sums and (P_L, E_L, n_L, P_H, Q_H, n_H) of a
        time-fit symbol from each antenna's (raw, fit) pairs in pilot order,
        in real arithmetic, with d = raw - fit and u = Re(d * conj(fit)).
        At the highest antenna's stride-th pair the lower antennas take part
        when P_L >= 8 * E_L and their fit power per pair is at least 1/16 of
        that of the highest antenna's pairs so far. Without them the highest
        antenna adds pairs until n_H >= 4 and P_H^2 >= 4096 * Q_H, or its
        pairs end. One antenna sums every pair."""
        if not pairs[0]:
            return 0.0, True, None
        if self.num_ant == 1:
            summed = pairs[0]
            every = True
            power = None
        else:
            lower = [pair for ant in pairs[:-1] for pair in ant]
            highest = pairs[-1]
            lower_power = float(sum(abs(fit) ** 2 for _, fit in lower))
            lower_error = float(sum(abs(raw - fit) ** 2 for raw, fit in lower))
            power_run = np.cumsum([0.0] + [abs(fit) ** 2 for _, fit in highest])
            spread_run = np.cumsum([0.0] + [np.real((raw - fit) * np.conj(fit)) ** 2 for raw, fit in highest])
            count = min(stride, len(highest))
            carry = lower_power >= 8 * lower_error
            every = carry and 16 * count * lower_power >= len(lower) * power_run[count]
            if not every:
                candidates = range(max(count, 4), len(highest) + 1)
                precise = [n for n in candidates if power_run[n] ** 2 >= 4096 * spread_run[n]]
                count = precise[0] if precise else len(highest)
            summed = lower + highest[:count] if every else highest[:count]
            power = (lower_power, lower_error, len(lower), float(power_run[count]), float(spread_run[count]), count)
        total = complex(sum(raw * np.conj(fit) for raw, fit in summed))
        angle = float(np.angle(total)) if total != 0 else 0.0
        return angle, every, power

    def equalize_fit(self, segment, index, kept_noise):
        frame = self.frame
        layout = frame.layout
        values, residuals = self.fit_streams(segment, index)

        # noise per cluster, kept by cluster index where no window has a residual
        noise = {}
        for cluster in layout.allocated_clusters():
            terms = [res * layout.boost[layer] ** 2 / (n - 2) for res, n, layer in residuals[cluster]]
            if frame.fit_mode == FIT_TIME and terms:
                noise[cluster] = float(np.mean(terms))
                kept_noise[cluster] = noise[cluster]
            elif cluster in kept_noise and frame.fit_mode == FIT_TIME:
                noise[cluster] = kept_noise[cluster]
            else:
                noise[cluster] = frame.noise_floor

        # common phase error against the symbol's own fitted lines
        cpe = 0.0
        every = True
        power = None
        if frame.fit_mode == FIT_TIME:
            pairs = [[] for _ in range(self.num_ant)]
            row = self.row(index)
            for cluster in layout.allocated_clusters():
                scs = layout.cluster_scs(cluster)
                for position in range(layout.cluster_size):
                    kind = layout.pattern[row, position]
                    if kind < RE_PILOT0:
                        continue
                    layer = kind - RE_PILOT0
                    for ant in range(self.num_ant):
                        key = (ant, layer, cluster, position)
                        if key in values:
                            raw = self.raw_pilot(index, ant, layer, scs[position])
                            pairs[ant].append((raw, values[key]))
            stride = int(np.sum(layout.pattern[row, : layout.cluster_size] >= RE_PILOT0))
            cpe, every, power = self.fit_cpe(pairs, stride)

        channel = {}
        erased = set()
        for cluster in layout.allocated_clusters():
            positions, _ = self.data_positions(index, cluster)
            matrix = np.zeros((self.num_ant, frame.num_layer, len(positions)), dtype=complex)
            for ant in range(self.num_ant):
                for layer in range(frame.num_layer):
                    fitted = self.frequency_fit(values, cluster, layer, ant, positions)
                    if fitted is None:
                        erased.add(cluster)
                    else:
                        matrix[ant, layer] = fitted
            channel[cluster] = matrix
        result = self.equalize(index, channel, noise, cpe, erased)
        result.cpe_every_antenna = every
        result.cpe_power = power
        return result

    def equalize_ml(self, index, ml_channel, ml_noise):
        frame = self.frame
        layout = frame.layout
        row = self.row(index)
        terms = [[] for _ in range(self.num_ant)]
        for cluster in layout.allocated_clusters():
            scs = layout.cluster_scs(cluster)
            for position in range(layout.cluster_size):
                kind = layout.pattern[row, position]
                if kind < RE_PILOT0 or kind - RE_PILOT0 >= frame.num_layer:
                    continue
                layer = kind - RE_PILOT0
                for ant in range(self.num_ant):
                    raw = self.raw_pilot(index, ant, layer, scs[position])
                    terms[ant].append(raw * np.conj(ml_channel[ant, layer, scs[position]]))
        cpe = self.cpe_angle(terms)
        channel = {}
        for cluster in layout.allocated_clusters():
            _, scs = self.data_positions(index, cluster)
            channel[cluster] = ml_channel[:, :, scs]
        return self.equalize(index, channel, dict(ml_noise), cpe, set())

    def equalize(self, index, channel, noise, cpe, erased):
        frame = self.frame
        layout = frame.layout
        symbol = frame.symbols[index]
        layers = frame.num_layer
        data_sc = []
        estimates = []
        symbols_out = []
        sinr_out = []
        for cluster in layout.allocated_clusters():
            _, scs = self.data_positions(index, cluster)
            sigma2 = max(noise[cluster], frame.noise_floor)
            for i, sc in enumerate(scs):
                h = channel[cluster][:, :, i]
                y = self.spectra[index][:, sc] * np.exp(-1j * cpe)
                if cluster in erased:
                    symbols_out.append(np.zeros(layers, dtype=complex))
                    sinr_out.append(np.zeros(layers))
                else:
                    gram = h.conj().T @ h + sigma2 * np.eye(layers)
                    inverse = np.linalg.inv(gram)
                    estimate = inverse @ (h.conj().T @ y)
                    error = sigma2 * np.real(np.diag(inverse))
                    symbols_out.append(estimate / (1 - error))
                    sinr_out.append(1 / error - 1)
                data_sc.append(sc)
                estimates.append(h)
        symbols_out = np.array(symbols_out).reshape(-1, layers)
        sinr_out = np.array(sinr_out).reshape(-1, layers)
        result = SymbolResult(
            index=index,
            data_sc=np.array(data_sc, dtype=np.int64),
            channel=np.array(estimates).reshape(-1, self.num_ant, layers),
            noise=noise,
            cpe=cpe,
            symbols=symbols_out,
            sinr=sinr_out,
            erased=erased,
        )
        for layer in range(layers):
            width = MOD_BITS[symbol.mod[layer]]
            result.llr[layer] = maxlog_llr(symbols_out[:, layer], sinr_out[:, layer], width)
        return result


# ----------------------------------------------------------------------------
# Figures of merit
# ----------------------------------------------------------------------------
def cpe_deviation(snr_db, boost, power):
    """Standard deviation in radians of the angle of a CPE summed over raw
    pilot estimates of summed channel power `power` (the pilot count for a
    unit channel), at snr_db per RE against a unit channel: sqrt(s2 / (2 *
    P)), where s2 = 10^(-snr_db/10) / boost^2 is the noise variance of one
    raw estimate and P = power is the fit power of the sum."""
    return float(np.sqrt(10 ** (-snr_db / 10) / boost**2 / (2 * power)))


def evm_db(received, transmitted):
    error = np.mean(np.abs(np.asarray(received) - np.asarray(transmitted)) ** 2)
    power = np.mean(np.abs(np.asarray(transmitted)) ** 2)
    return 10 * np.log10(max(error, 1e-30) / power)


def channel_mse_db(estimate, reference):
    error = np.mean(np.abs(np.asarray(estimate) - np.asarray(reference)) ** 2)
    return 10 * np.log10(max(error, 1e-30) / np.mean(np.abs(np.asarray(reference)) ** 2))
