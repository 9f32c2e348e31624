# ============================================================================
# arith.py : integer rounding and saturation helpers
# ============================================================================

import numpy as np


def round_away(value, shift):
    """Divide by 2^shift, rounding to nearest with ties away from zero."""
    value = np.asarray(value, dtype=object) if _is_big(value) else np.asarray(value, dtype=np.int64)
    if shift <= 0:
        return value * (1 << -shift)
    half = 1 << (shift - 1)
    negative = (value < 0).astype(value.dtype) if value.dtype != object else np.vectorize(lambda v: int(v < 0))(value)
    return (value + half - negative) >> shift


def round_up(value, shift):
    """Add 2^(shift-1) and shift arithmetically (ties toward plus infinity)."""
    value = np.asarray(value, dtype=object) if _is_big(value) else np.asarray(value, dtype=np.int64)
    if shift <= 0:
        return value * (1 << -shift)
    return (value + (1 << (shift - 1))) >> shift


def saturate(value, width):
    low = -(1 << (width - 1))
    high = (1 << (width - 1)) - 1
    return np.clip(value, low, high)


def round_half_away(value):
    """Round a float to nearest, ties away from zero."""
    value = np.asarray(value, dtype=float)
    return (np.sign(value) * np.floor(np.abs(value) + 0.5)).astype(np.int64)


def _is_big(value):
    array = np.asarray(value)
    return array.dtype == object


def complex_int(real, imag):
    return np.asarray(real, dtype=np.int64) + 1j * np.asarray(imag, dtype=np.int64)


def split(values):
    values = np.asarray(values)
    return np.round(values.real).astype(np.int64), np.round(values.imag).astype(np.int64)
