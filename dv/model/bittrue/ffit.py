# ============================================================================
# ffit.py : bit-true frequency fit and weight sets
# ============================================================================

import numpy as np

from .arith import round_half_away, round_up, saturate

WEIGHT_ONE = 1 << 24


def weight_set(positions):
    """wA (value at position 0) and wB (slope) per present stream position."""
    positions = np.asarray(positions, dtype=float)
    if len(positions) == 0:
        return np.zeros(0, dtype=np.int64), np.zeros(0, dtype=np.int64)
    if len(positions) == 1:
        return np.array([WEIGHT_ONE]), np.array([0])
    design = np.stack([np.ones_like(positions), positions], axis=1)
    weights = np.linalg.inv(design.T @ design) @ design.T
    return round_half_away(weights[0] * WEIGHT_ONE), round_half_away(weights[1] * WEIGHT_ONE)


def channel(values, weight_a, weight_b, positions_out):
    """h at every output position from stream values [(I, Q)]."""
    out = []
    sums = []
    for axis in range(2):
        sa = sum(int(w) * v[axis] for w, v in zip(weight_a, values))
        sb = sum(int(w) * v[axis] for w, v in zip(weight_b, values))
        sums.append((int(saturate(round_up(sa, 16), 32)), int(saturate(round_up(sb, 16), 32))))
    for x in positions_out:
        out.append(tuple(int(saturate(round_up(a8 + x * b8, 8), 16)) for a8, b8 in sums))
    return out
