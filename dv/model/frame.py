# ============================================================================
# frame.py : frame configuration shared by the system models
# ============================================================================

from dataclasses import dataclass, field

import numpy as np

# ----------------------------------------------------------------------------
# Encodings
# ----------------------------------------------------------------------------
KIND_SKIP = 0
KIND_DATA = 1
KIND_PREAMBLE = 2

RE_DATA = 0
RE_NULL = 1
RE_PILOT0 = 2
RE_PILOT1 = 3

FIT_TIME = 0
FIT_LINEAR = 1
FIT_ML = 2

MOD_BITS = {0: 2, 1: 4, 2: 6, 3: 8}


def guard_length(fft_size, guard):
    return fft_size >> (2 + guard)


# ----------------------------------------------------------------------------
# Layout and schedule
# ----------------------------------------------------------------------------
@dataclass
class Layout:
    cluster_size: int
    first_sc: int
    num_clusters: int
    allocated: np.ndarray
    period: int
    pattern: np.ndarray
    pilot_seq: np.ndarray
    boost: tuple = (1.0, 1.0)

    # PATTERN types of positions S to 31 in rows 0 to 3, which no unit visits
    unvisited: np.ndarray = None

    def cluster_scs(self, cluster):
        start = self.first_sc + cluster * self.cluster_size
        return np.arange(start, start + self.cluster_size)

    def allocated_clusters(self):
        return [c for c in range(self.num_clusters) if self.allocated[c]]

    def pilot_positions(self, layer):
        """Pattern positions that carry a pilot of layer in any row."""
        kind = RE_PILOT0 + layer
        return sorted({int(p) for row in self.pattern for p in np.flatnonzero(row == kind)})

    def pilot_rows(self, layer, position):
        kind = RE_PILOT0 + layer
        return [r for r in range(self.period) if self.pattern[r, position] == kind]

    def pilot_value(self, row, layer, sc):
        phase = int(self.pilot_seq[row, layer, sc]) & 7
        return self.boost[layer] * np.exp(1j * np.pi * phase / 4)


@dataclass
class Symbol:
    kind: int = KIND_DATA
    pre_layer: int = 0
    burst_start: bool = False
    burst_end: bool = False
    user: int = 0
    mod: tuple = (0, 0)
    report: int = 0


@dataclass
class Frame:
    fft_log2: int
    guard: int
    layout: Layout
    symbols: list
    num_layer: int = 1
    win_offset: int = 0
    fit_mode: int = FIT_TIME
    lookback: int = 4
    lookahead: int = 2
    ml_m: int = 1
    ml_q: int = 4
    ml_rolloff: float = 0.5
    ml_shift: float = 0.0
    noise_floor: float = 1e-6
    extra: dict = field(default_factory=dict)

    @property
    def fft_size(self):
        return 1 << self.fft_log2

    @property
    def guard_size(self):
        return guard_length(self.fft_size, self.guard)

    @property
    def symbol_length(self):
        return self.fft_size + self.guard_size

    def bursts(self):
        """(first, last) symbol index of every burst, in order. A burst that
        is still open at the frame end ends at its last data or preamble
        symbol, so skip symbols after it lengthen no window."""
        spans = []
        start = None
        last = None
        for index, symbol in enumerate(self.symbols):
            if symbol.kind == KIND_SKIP:
                continue
            if symbol.burst_start or start is None:
                start = index
            last = index
            if symbol.burst_end:
                spans.append((start, index))
                start = None
        if start is not None:
            spans.append((start, last))
        return spans

    def burst_symbol_index(self):
        """BURST_SYM of every symbol (-1 for a skip symbol)."""
        index = [-1] * len(self.symbols)
        for first, last in self.bursts():
            for position, symbol in enumerate(range(first, last + 1)):
                index[symbol] = position
        return index


# ----------------------------------------------------------------------------
# Stock layouts
# ----------------------------------------------------------------------------
def worked_layout(fft_size, num_clusters, first_sc=None, allocated=None, seed=1):
    """Cluster layout of the first reference document: 14 subcarriers, pilots
    at positions 4 and 8 on even rows and 0 and 12 on odd rows, boost 4/3."""
    size = 14
    if first_sc is None:
        first_sc = (fft_size - num_clusters * size) // 2
    pattern = np.full((2, size), RE_DATA, dtype=np.int64)
    pattern[0, [4, 8]] = RE_PILOT0
    pattern[1, [0, 12]] = RE_PILOT0
    rng = np.random.default_rng(seed)
    pilot_seq = rng.integers(0, 8, size=(4, 2, fft_size))
    if allocated is None:
        allocated = np.ones(num_clusters, dtype=bool)
    return Layout(
        cluster_size=size,
        first_sc=first_sc,
        num_clusters=num_clusters,
        allocated=np.asarray(allocated, dtype=bool),
        period=2,
        pattern=pattern,
        pilot_seq=pilot_seq,
        boost=(4.0 / 3.0, 4.0 / 3.0),
    )


def two_layer_layout(fft_size, num_clusters, cluster_size=16, first_sc=None, allocated=None, seed=2):
    """Pilots of both layers on every row: layer 0 at 1 and 9, layer 1 at 5
    and 13 on even rows, shifted by two on odd rows."""
    size = cluster_size
    if first_sc is None:
        first_sc = (fft_size - num_clusters * size) // 2
    pattern = np.full((2, size), RE_DATA, dtype=np.int64)
    pattern[0, [1, 9]] = RE_PILOT0
    pattern[0, [5, 13]] = RE_PILOT1
    pattern[1, [3, 11]] = RE_PILOT0
    pattern[1, [7, 15]] = RE_PILOT1
    rng = np.random.default_rng(seed)
    pilot_seq = rng.integers(0, 8, size=(4, 2, fft_size))
    if allocated is None:
        allocated = np.ones(num_clusters, dtype=bool)
    return Layout(
        cluster_size=size,
        first_sc=first_sc,
        num_clusters=num_clusters,
        allocated=np.asarray(allocated, dtype=bool),
        period=2,
        pattern=pattern,
        pilot_seq=pilot_seq,
        boost=(np.sqrt(2.0), np.sqrt(2.0)),
    )


def comb_layout(fft_size, num_clusters, num_layer, first_sc=None, allocated=None, seed=3):
    """Pilots in every row (P = 1) of 16-subcarrier clusters: layer 0 at
    positions 2 and 10 and layer 1 at 6 and 14, or layer 0 at all four in a
    one-layer layout. Every stream has a pilot in every symbol, so a window
    of three symbols already carries a residual."""
    size = 16
    if first_sc is None:
        first_sc = (fft_size - num_clusters * size) // 2
    pattern = np.full((1, size), RE_DATA, dtype=np.int64)
    pattern[0, [2, 10]] = RE_PILOT0
    pattern[0, [6, 14]] = RE_PILOT1 if num_layer == 2 else RE_PILOT0
    rng = np.random.default_rng(seed)
    pilot_seq = rng.integers(0, 8, size=(4, 2, fft_size))
    if allocated is None:
        allocated = np.ones(num_clusters, dtype=bool)
    return Layout(
        cluster_size=size,
        first_sc=first_sc,
        num_clusters=num_clusters,
        allocated=np.asarray(allocated, dtype=bool),
        period=1,
        pattern=pattern,
        pilot_seq=pilot_seq,
        boost=(4.0 / 3.0, 4.0 / 3.0),
    )


def narrow_layout(fft_size, num_layer, seed=4):
    """8-subcarrier clusters over the whole band, every cluster allocated,
    with the largest pilot load the capacity rules allow (two pilots per row
    and four streams): layer 0 at positions 1 and 3 and layer 1 at 5 and 7
    on alternate rows, or layer 0 at all four in a one-layer layout."""
    size = 8
    pattern = np.full((2, size), RE_DATA, dtype=np.int64)
    other = RE_PILOT1 if num_layer == 2 else RE_PILOT0
    pattern[0, 1] = RE_PILOT0
    pattern[0, 5] = other
    pattern[1, 3] = RE_PILOT0
    pattern[1, 7] = other
    rng = np.random.default_rng(seed)
    pilot_seq = rng.integers(0, 8, size=(4, 2, fft_size))
    return Layout(
        cluster_size=size,
        first_sc=0,
        num_clusters=fft_size // size,
        allocated=np.ones(fft_size // size, dtype=bool),
        period=2,
        pattern=pattern,
        pilot_seq=pilot_seq,
        boost=(np.sqrt(2.0), np.sqrt(2.0)),
    )


def data_burst(length, mod=(1, 1), user=0):
    symbols = [Symbol(kind=KIND_DATA, mod=mod, user=user) for _ in range(length)]
    symbols[0].burst_start = True
    symbols[-1].burst_end = True
    return symbols


def ml_burst(num_layer, ml_m, data_length, mod=(1, 1), user=0):
    symbols = []
    for layer in range(num_layer):
        for _ in range(ml_m):
            symbols.append(Symbol(kind=KIND_PREAMBLE, pre_layer=layer, user=user))
    symbols += [Symbol(kind=KIND_DATA, mod=mod, user=user) for _ in range(data_length)]
    symbols[0].burst_start = True
    symbols[-1].burst_end = True
    return symbols


def skip_symbols(count):
    return [Symbol(kind=KIND_SKIP) for _ in range(count)]


def single_pilot_frame(fft_log2, length, seed, clusters=6, pilot_position=8):
    """Clusters of 16 with one layer-0 pilot in every symbol (P = 1), one
    QPSK layer, FIT_MODE 0, LB 2 and LA 1, between two skip symbols."""
    size = 1 << fft_log2
    pattern = np.full((1, 16), RE_DATA, dtype=np.int64)
    pattern[0, pilot_position] = RE_PILOT0
    layout = Layout(
        cluster_size=16,
        first_sc=(size - 16 * clusters) // 2,
        num_clusters=clusters,
        allocated=np.ones(clusters, dtype=bool),
        period=1,
        pattern=pattern,
        pilot_seq=np.random.default_rng(seed).integers(0, 8, size=(4, 2, size)),
        boost=(4.0 / 3.0, 4.0 / 3.0),
    )
    return Frame(
        fft_log2=fft_log2,
        guard=1,
        layout=layout,
        symbols=skip_symbols(1) + data_burst(length, mod=(0, 0)) + skip_symbols(1),
        num_layer=1,
        lookback=2,
        lookahead=1,
    )
