# ============================================================================
# model_recip.py : bit-true model of the seeded Newton reciprocal
# ============================================================================

import numpy as np

INDEX_W = 6
NORM_W = 16
REL_ERROR_BOUND = 2.0**-13


def seed_table():
    """Seed of interval i is round(2^25 / midpoint), midpoint of 16-bit mantissas."""
    index = np.arange(1 << INDEX_W, dtype=np.int64)
    midpoint = (1 << 15) + (index << 9) + (1 << 8)
    return np.floor((2.0**25) / midpoint + 0.5).astype(np.int64)


SEED = seed_table()


def leading_zeros(value, width=32):
    value = np.asarray(value, dtype=np.int64)
    bits = np.zeros_like(value)
    remaining = value.copy()
    for _ in range(width):
        nonzero = remaining > 0
        bits += nonzero
        remaining = remaining >> 1
    return width - bits


def recip(value, floor=1, width=32):
    """Return (mantissa, shift, norm, low); 1/value ~ mantissa * 2^-shift."""
    value = np.asarray(value, dtype=np.int64)
    floor = np.broadcast_to(np.asarray(floor, dtype=np.int64), value.shape)
    lz = leading_zeros(value, width)
    shifted = (value << lz) & ((1 << width) - 1)
    norm = shifted >> (width - NORM_W)
    seed = SEED[(norm >> (NORM_W - 1 - INDEX_W)) & ((1 << INDEX_W) - 1)]
    product = (norm * seed) >> 9
    delta = (1 << 16) - product
    newton = (seed << 16) + seed * delta
    mantissa = np.minimum(newton >> 10, 0xFFFF)
    shift = width + NORM_W - 1 - lz
    low = (value == 0) | (value < floor)
    return mantissa, shift, norm, low
