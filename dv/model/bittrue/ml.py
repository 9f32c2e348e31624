# ============================================================================
# ml.py : bit-true ML smoothing of preamble estimates
# ============================================================================

import numpy as np

from ..frame import KIND_DATA, KIND_PREAMBLE, MOD_BITS, RE_DATA, RE_PILOT0
from .. import float_ml
from .map import ramp_phasor

TAP_ONE = 32768
RECIP_M = (32768, 16384, 10923, 8192, 6554, 5461, 4681, 4096)


# ----------------------------------------------------------------------------
# ML_TAPS contents
# ----------------------------------------------------------------------------
def rolloff_word(frame):
    return int(frame.extra.get("ml_rolloff_word", int(round(frame.ml_rolloff * 256))))


def half_length(frame):
    return int(frame.extra.get("ml_half_length", float_ml.firmware_half(frame.ml_q)))


def tap_words(q, rolloff, k):
    """W[t] for t = 0 to 2K of the datasheet's design, signed with 15
    fraction bits, rounded half away."""
    values = TAP_ONE * float_ml.filter_taps(q, rolloff / 256, k)
    return [int(np.sign(value) * np.floor(abs(value) + 0.5)) for value in values]


def frame_taps(frame):
    return tap_words(frame.ml_q, rolloff_word(frame), half_length(frame))


def tap_values(frame):
    """The loaded taps as real values."""
    return np.array(frame_taps(frame), dtype=float) / TAP_ONE


def ramp_word(frame):
    """RAMP for a move of ml_shift samples (the datasheet's L_s/2 - L_p)."""
    return int(round(65536 * frame.ml_shift / frame.fft_size)) % 65536


def ramp_shift(frame):
    """The move in samples that RAMP stands for, for the float model."""
    return ramp_word(frame) * frame.fft_size / 65536


def grid_origin(frame):
    return 0


def noise_scale(frame, num_ant, num_layer):
    """NOISE_SCALE and NOISE_SHIFT for M b^2 / (n J (1 - 1/Q)), with the
    mantissa as large as 16 bits allow."""
    allocated = int(np.sum(frame.layout.allocated)) * frame.layout.cluster_size
    boost = frame.layout.boost[0]
    value = frame.ml_m * boost**2 / (allocated * num_ant * num_layer * (1 - 1 / frame.ml_q))
    shift = 0
    while shift < 63 and value * (1 << (shift + 1)) < 65535.5:
        shift += 1
    return int(np.floor(value * (1 << shift) + 0.5)), shift


def table_words(frame, num_ant, num_layer):
    """ML_TAPS entries of one frame."""
    q = frame.extra.get("ml_q_word", frame.ml_q)
    k = half_length(frame)
    scale, shift = noise_scale(frame, num_ant, num_layer)
    words = {
        0: (q & 0x1F) | (k & 0x3F) << 8 | (rolloff_word(frame) & 0x1FF) << 16,
        1: ramp_word(frame),
        2: (scale & 0xFFFF) | (shift & 0x3F) << 16,
    }
    if 2 <= q <= 16:
        for t, tap in enumerate(frame_taps(frame)):
            words[16 + t] = tap & 0xFFFF
    return words


def half_refused(q, k):
    """K outside the sets that R8 accepts for a Q of 2 to 16."""
    return k < 2 * q or (k > 2 * q and 2 * k + 1 < 5 * q) or k > 3 * q or k > float_ml.LONGEST_HALF


def taps_refused(q, k, rolloff):
    """Rule R8 of the frame-start check."""
    if q == 0:
        return False
    return q == 1 or q > 16 or half_refused(q, k) or rolloff > 256 or 256 * q <= 256 + rolloff


# ----------------------------------------------------------------------------
# Arithmetic
# ----------------------------------------------------------------------------
def rnd(value, shift):
    """floor((z + 2^(s-1)) / 2^s), ties toward plus infinity."""
    return (value + (1 << (shift - 1))) >> shift


def rnd_away(value, shift):
    """Divide by 2^s, rounding to nearest with ties away from zero."""
    half = 1 << (shift - 1)
    return np.where(value >= 0, (value + half) >> shift, -((-value + half) >> shift))


def sat(value, width):
    return np.clip(value, -(1 << (width - 1)), (1 << (width - 1)) - 1)


def ramp_table(size, ramp):
    """Phasor (C, S) of every subcarrier from 0 to N - 1."""
    c = np.zeros(size, dtype=np.int64)
    s = np.zeros(size, dtype=np.int64)
    for sc in range(size):
        u = ((sc * ramp) % 65536) // 16
        c[sc], s[sc] = ramp_phasor(u)
    return c, s


def ramped(ri, rq, c, s):
    xi = sat(rnd_away(ri * c - rq * s, 14), 16)
    xq = sat(rnd_away(ri * s + rq * c, 14), 16)
    return xi, xq


def derotate(ei, eq, c, s):
    hi = sat(rnd_away(ei * c + eq * s, 14), 16)
    hq = sat(rnd_away(eq * c - ei * s, 14), 16)
    return hi, hq


def smoothing_pass(sum_i, sum_q, allocated, taps, q, ml_m, c, s):
    """One pass over a sub-bank: h (I, Q) for every subcarrier and the
    residual sum over the allocated ones."""
    size = len(sum_i)
    k = (len(taps) - 1) // 2
    taps = np.asarray(taps, dtype=np.int64)
    recip = RECIP_M[ml_m - 1]
    vi = np.where(allocated, sat(rnd(sum_i * recip, 15), 16), 0)
    vq = np.where(allocated, sat(rnd(sum_q * recip, 15), 16), 0)

    # projection
    first = -((k) // q)
    last = (size - 1 + k) // q
    padded_i = np.concatenate([np.zeros(2 * k, dtype=np.int64), vi, np.zeros(2 * k, dtype=np.int64)])
    padded_q = np.concatenate([np.zeros(2 * k, dtype=np.int64), vq, np.zeros(2 * k, dtype=np.int64)])
    coeff = {}
    for n in range(first, last + 1):
        start = q * n - k + 2 * k
        window_i = padded_i[start : start + 2 * k + 1]
        window_q = padded_q[start : start + 2 * k + 1]
        ci = sat(rnd(int(np.sum(rnd(taps * window_i, 7))), 8), 18)
        cq = sat(rnd(int(np.sum(rnd(taps * window_q, 7))), 8), 18)
        coeff[n] = (int(ci), int(cq))

    # re-expansion
    ei = np.zeros(size, dtype=np.int64)
    eq = np.zeros(size, dtype=np.int64)
    for sc in range(size):
        total_i = 0
        total_q = 0
        for n in range(max(first, -((k - sc) // q)), min(last, (sc + k) // q) + 1):
            d = sc - q * n
            total_i += rnd(int(taps[d + k]) * coeff[n][0], 7)
            total_q += rnd(int(taps[d + k]) * coeff[n][1], 7)
        ei[sc] = sat(rnd(total_i, 8), 16)
        eq[sc] = sat(rnd(total_q, 8), 16)

    di = sat(vi - ei, 16)
    dq = sat(vq - eq, 16)
    residual = int(np.sum((di * di + dq * dq)[allocated]))
    hi, hq = derotate(ei, eq, c, s)
    return hi, hq, residual


def noise_word(residual, scale, shift):
    e = max(0, residual.bit_length() - 16)
    m = residual >> e
    return min((m * scale * (1 << e)) >> shift, (1 << 32) - 1)


# ----------------------------------------------------------------------------
# Bursts
# ----------------------------------------------------------------------------
def allocated_mask(frame):
    layout = frame.layout
    mask = np.zeros(frame.fft_size, dtype=bool)
    for cluster in layout.allocated_clusters():
        mask[layout.cluster_scs(cluster)] = True
    return mask


class MlBurst:
    """Bank contents, noise and erasure of one ML burst."""

    def __init__(self, channel, noise, erased):
        self.channel = channel
        self.noise = noise
        self.erased = erased


def smooth_burst(chain, first, last, build_layers, antennas, dropped=()):
    """ML estimate of one burst from the raw estimates in chain.history.
    The burst is erased when some layer has fewer than M preambles before
    its first data symbol or a preamble was dropped."""
    frame = chain.frame
    size = frame.fft_size
    ml_m = frame.ml_m
    preambles = {layer: [] for layer in range(build_layers)}
    erased = False
    for index in range(first, last + 1):
        symbol = frame.symbols[index]
        if symbol.kind == KIND_DATA:
            break
        if symbol.kind != KIND_PREAMBLE:
            continue
        if index in dropped:
            erased = True
            continue
        if len(preambles[symbol.pre_layer]) < ml_m:
            preambles[symbol.pre_layer].append(index)
    if any(len(p) < ml_m for p in preambles.values()):
        erased = True
    if erased:
        return MlBurst(None, 0, True)

    mask = allocated_mask(frame)
    c, s = ramp_table(size, ramp_word(frame))
    taps = frame_taps(frame)
    channel = np.zeros((len(antennas), build_layers, size), dtype=complex)
    residual = 0
    for layer in range(build_layers):
        for number, ant in enumerate(antennas):
            sum_i = np.zeros(size, dtype=np.int64)
            sum_q = np.zeros(size, dtype=np.int64)
            for index in preambles[layer]:
                raw = chain.history[(index, ant)]
                scs = np.array(sorted(raw), dtype=np.int64)
                ri = np.array([raw[sc][0] for sc in scs], dtype=np.int64)
                rq = np.array([raw[sc][1] for sc in scs], dtype=np.int64)
                xi, xq = ramped(ri, rq, c[scs], s[scs])
                sum_i[scs] += xi
                sum_q[scs] += xq
            hi, hq, pass_residual = smoothing_pass(sum_i, sum_q, mask, taps, frame.ml_q, ml_m, c, s)
            residual += pass_residual
            channel[number, layer] = hi + 1j * hq
    scale, shift = noise_scale(frame, len(antennas), build_layers)
    return MlBurst(channel, noise_word(residual, scale, shift), False)


def cpe_sums(chain, index, burst, antennas):
    """X and Y of a data symbol from every pilot of every active antenna
    against the bank, each term rounded to nearest."""
    frame = chain.frame
    layout = frame.layout
    if burst.erased:
        return 0, 0
    row = frame.burst_symbol_index()[index] % layout.period
    x = 0
    y = 0
    for number, ant in enumerate(antennas):
        raw = chain.history[(index, ant)]
        for cluster in layout.allocated_clusters():
            for position, sc in enumerate(layout.cluster_scs(cluster)):
                kind = layout.pattern[row, position]
                if kind < RE_PILOT0 or kind - RE_PILOT0 >= frame.num_layer:
                    continue
                h = burst.channel[number, kind - RE_PILOT0, sc]
                ri, rq = raw[sc]
                hi, hq = int(h.real), int(h.imag)
                x += (ri * hi + rq * hq + 128) >> 8
                y += (rq * hi - ri * hq + 128) >> 8
    return x, y


def run_frame(chain, dropped=(), build_layers=None, antennas=None):
    """Results of every data symbol of an ML frame, as BitTrueChain.run
    gives them for the fit modes. Data symbols in dropped are left out, and
    bursts whose number is in chain.no_bank are erased."""
    from .chain import ChainSymbol

    frame = chain.frame
    layout = frame.layout
    build_layers = build_layers or frame.num_layer
    antennas = list(antennas or range(chain.num_ant))
    results = {}
    no_bank = getattr(chain, "no_bank", ())
    for number, (first, last) in enumerate(frame.bursts()):
        if number in no_bank:
            burst = MlBurst(None, 0, True)
        else:
            burst = smooth_burst(chain, first, last, build_layers, antennas, dropped)
        for index in range(first, last + 1):
            if frame.symbols[index].kind != KIND_DATA or index in dropped:
                continue
            row = frame.burst_symbol_index()[index] % layout.period
            positions = [p for p in range(layout.cluster_size) if layout.pattern[row, p] == RE_DATA]
            clusters = layout.allocated_clusters()
            matrix = np.zeros((len(clusters) * len(positions), chain.num_ant, frame.num_layer), dtype=complex)
            if not burst.erased:
                for ordinal, cluster in enumerate(clusters):
                    scs = layout.cluster_scs(cluster)[positions]
                    rows = slice(ordinal * len(positions), (ordinal + 1) * len(positions))
                    for number, ant in enumerate(antennas):
                        matrix[rows, ant, :] = burst.channel[number][: frame.num_layer][:, scs].T
            data = {ant: chain.data[(index, ant)] for ant in range(chain.num_ant)}
            result = ChainSymbol(
                index=index,
                data_sc=[sc for sc, _, _ in data[0]],
                channel=matrix,
                noise={ordinal: burst.noise for ordinal in range(len(clusters))},
                cpe_sums=cpe_sums(chain, index, burst, antennas),
                data=data,
            )
            result.erased = burst.erased
            results[index] = result
            if not burst.erased:
                chain.equalize(result)
                continue

            # erased symbols send zero LLRs in their usual packets
            result.packets = []
            for ordinal, cluster in enumerate(clusters):
                for layer in range(frame.num_layer):
                    width = MOD_BITS[frame.symbols[index].mod[layer]]
                    eos = ordinal == len(clusters) - 1 and layer == frame.num_layer - 1
                    result.packets.append((cluster, layer, eos, [0] * (len(positions) * width)))
    return results
