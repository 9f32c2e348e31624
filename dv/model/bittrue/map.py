# ============================================================================
# map.py : bit-true mapping and the quarter-wave phasor
# ============================================================================

import numpy as np

from ..frame import KIND_PREAMBLE, RE_DATA, RE_NULL, RE_PILOT0
from .arith import round_half_away

QUARTER = round_half_away(16384 * np.sin(2 * np.pi * np.arange(1025) / 4096))


def ramp_phasor(u):
    q, v = divmod(int(u) % 4096, 1024)
    if q == 0:
        return QUARTER[1024 - v], QUARTER[v]
    if q == 1:
        return -QUARTER[v], QUARTER[1024 - v]
    if q == 2:
        return -QUARTER[1024 - v], -QUARTER[v]
    return QUARTER[v], -QUARTER[1024 - v]


def map_frame(frame, symbol_index, spectrum_i, spectrum_q):
    """Pilots [(cluster ordinal, sc, layer, seq, I, Q)] and data REs [(sc, I, Q)]
    of one antenna frame in visiting order. spectrum_* are indexed by bin."""
    layout = frame.layout
    size = frame.fft_size
    symbol = frame.symbols[symbol_index]
    row = frame.burst_symbol_index()[symbol_index] % layout.period
    pilots = []
    data = []
    for ordinal, cluster in enumerate(layout.allocated_clusters()):
        for position, sc in enumerate(layout.cluster_scs(cluster)):
            k = (sc + size // 2) % size
            yi, yq = int(spectrum_i[k]), int(spectrum_q[k])
            if symbol.kind == KIND_PREAMBLE:
                layer = symbol.pre_layer
                pilots.append((ordinal, sc, layer, int(layout.pilot_seq[row, layer, sc]), yi, yq))
                continue
            kind = layout.pattern[row, position]
            if kind == RE_DATA:
                data.append((sc, yi, yq))
            elif kind != RE_NULL and kind >= RE_PILOT0:
                layer = kind - RE_PILOT0
                pilots.append((ordinal, sc, layer, int(layout.pilot_seq[row, layer, sc]), yi, yq))
    return pilots, data
