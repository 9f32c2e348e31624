# ============================================================================
# tx.py : transmitter for the Malambo-RX air interface
# ============================================================================

from dataclasses import dataclass, field

import numpy as np

from .frame import KIND_PREAMBLE, KIND_SKIP, MOD_BITS, RE_DATA, RE_PILOT0

FULL_SCALE = 32767


# ----------------------------------------------------------------------------
# Gray square QAM
# ----------------------------------------------------------------------------
def axis_level(bits):
    """Level of one axis from its bits (s, a1, ..., a(m-1))."""
    bits = np.asarray(bits, dtype=np.int64)
    m = bits.shape[-1]
    sign = 1 - 2 * bits[..., 0]
    amplitude = np.ones(bits.shape[:-1], dtype=np.int64)
    for k in range(2, m + 1):
        # A_k(a1, ...) = 2^(k-1) - (1 - 2 a1) A_(k-1)(a2, ...), innermost first
        a = bits[..., m - k + 1]
        amplitude = (1 << (k - 1)) - (1 - 2 * a) * amplitude
    return sign * amplitude


def qam_scale(bits_per_re):
    m = bits_per_re // 2
    return 1.0 / np.sqrt(2.0 * (4**m - 1) / 3.0)


def qam_map(bits, bits_per_re):
    """Map rows of bits_per_re bits to unit-power Gray QAM points."""
    bits = np.asarray(bits, dtype=np.int64).reshape(-1, bits_per_re)
    level_i = axis_level(bits[:, 0::2])
    level_q = axis_level(bits[:, 1::2])
    return (level_i + 1j * level_q) * qam_scale(bits_per_re)


def qam_points(bits_per_re):
    """Every point of the constellation with the bits that select it."""
    count = 1 << bits_per_re
    labels = (np.arange(count)[:, None] >> np.arange(bits_per_re)[None, :]) & 1
    return qam_map(labels, bits_per_re), labels


# ----------------------------------------------------------------------------
# Frame signal
# ----------------------------------------------------------------------------
@dataclass
class FrameSignal:
    samples: np.ndarray
    symbol_start: np.ndarray
    sync_start: int
    grids: list
    bits: dict = field(default_factory=dict)
    data_sc: dict = field(default_factory=dict)


def sync_sequence(length=256, seed=7):
    """Random 4-bit I/Q values, as loaded into SYNC_SEQ."""
    rng = np.random.default_rng(seed)
    return rng.integers(-8, 8, size=length) + 1j * rng.integers(-8, 8, size=length)


def bin_of(sc, fft_size):
    return (np.asarray(sc) + fft_size // 2) % fft_size


def symbol_grid(frame, index, rng, fill_unallocated=False):
    """Frequency grid (layers x subcarriers) of one symbol, with its data bits."""
    layout = frame.layout
    size = frame.fft_size
    symbol = frame.symbols[index]
    grid = np.zeros((frame.num_layer, size), dtype=complex)
    bits = {}
    data_sc = []
    if symbol.kind == KIND_SKIP:
        return grid, bits, np.array([], dtype=np.int64)

    row = frame.burst_symbol_index()[index] % layout.period

    # allocated clusters
    for cluster in layout.allocated_clusters():
        scs = layout.cluster_scs(cluster)
        if symbol.kind == KIND_PREAMBLE:
            layer = symbol.pre_layer
            for sc in scs:
                grid[layer, sc] = layout.pilot_value(row, layer, sc)
            continue
        for position, sc in enumerate(scs):
            kind = layout.pattern[row, position]
            if kind == RE_DATA:
                data_sc.append(sc)
            elif kind >= RE_PILOT0 and kind - RE_PILOT0 < frame.num_layer:
                layer = kind - RE_PILOT0
                grid[layer, sc] = layout.pilot_value(row, layer, sc)

    # data on every layer
    data_sc = np.array(data_sc, dtype=np.int64)
    for layer in range(frame.num_layer):
        width = MOD_BITS[symbol.mod[layer]]
        layer_bits = rng.integers(0, 2, size=(len(data_sc), width))
        grid[layer, data_sc] = qam_map(layer_bits, width)
        bits[layer] = layer_bits

    # other users in unallocated clusters
    if fill_unallocated:
        for cluster in range(layout.num_clusters):
            if layout.allocated[cluster]:
                continue
            scs = layout.cluster_scs(cluster)
            for layer in range(frame.num_layer):
                grid[layer, scs] = qam_map(rng.integers(0, 2, size=(len(scs), 2)), 2)
    return grid, bits, data_sc


def modulate(frame, seed=1, sync=None, fill_unallocated=False, sync_length=None):
    """Time samples (layers x samples) of one frame at unit power per RE.

    Symbol 0 must be a skip symbol. Its useful part starts with the sync
    sequence, scaled to the power of a fully loaded symbol, and is filled with
    random QPSK after it, so the prefix correlation still finds it."""
    rng = np.random.default_rng(seed)
    size = frame.fft_size
    guard = frame.guard_size
    count = len(frame.symbols)
    samples = np.zeros((frame.num_layer, count * (size + guard)), dtype=complex)
    symbol_start = np.arange(count) * (size + guard)
    grids = []
    all_bits = {}
    all_sc = {}

    if sync is None:
        sync = sync_sequence(min(256, size))
    if sync_length is None:
        sync_length = len(sync)
    if frame.symbols[0].kind != KIND_SKIP:
        raise ValueError("symbol 0 carries the sync sequence and must be a skip symbol")

    for index in range(count):
        grid, bits, data_sc = symbol_grid(frame, index, rng, fill_unallocated)
        grids.append(grid)
        if bits:
            all_bits[index] = bits
            all_sc[index] = data_sc
        useful = np.fft.ifft(np.fft.fftshift(grid, axes=1), axis=1) * np.sqrt(size)
        if index == 0:
            filler = qam_map(rng.integers(0, 2, size=(size, 2)), 2)
            useful = np.zeros_like(useful)
            useful[0] = filler
            scale = 1.0 / np.sqrt(np.mean(np.abs(sync[:sync_length]) ** 2))
            useful[0, :sync_length] = sync[:sync_length] * scale
        start = symbol_start[index]
        samples[:, start : start + guard] = useful[:, size - guard :]
        samples[:, start + guard : start + guard + size] = useful
    return FrameSignal(
        samples=samples,
        symbol_start=symbol_start,
        sync_start=int(guard),
        grids=grids,
        bits=all_bits,
        data_sc=all_sc,
    )


# ----------------------------------------------------------------------------
# Output format
# ----------------------------------------------------------------------------
def quantize(samples, backoff_db, gain=None):
    """16-bit I/Q at the given back-off of rms from full scale.

    Returns the integer samples and the gain applied, so channel references
    can be scaled to match."""
    samples = np.asarray(samples)
    if gain is None:
        rms = np.sqrt(np.mean(np.abs(samples) ** 2))
        gain = FULL_SCALE * 10 ** (-backoff_db / 20) / rms
    scaled = samples * gain
    real = np.clip(np.round(scaled.real), -32768, 32767).astype(np.int64)
    imag = np.clip(np.round(scaled.imag), -32768, 32767).astype(np.int64)
    return real + 1j * imag, gain


def pack_iq(sample):
    """One 32-bit beat: I in bits 15:0, Q in bits 31:16."""
    real = int(np.real(sample)) & 0xFFFF
    imag = int(np.imag(sample)) & 0xFFFF
    return real | (imag << 16)
