# ============================================================================
# model_fft.py : bit-true NumPy model of the FFT unit
# ============================================================================

import numpy as np

DATA_W = 18
TWIDDLE_FRAC = 14
TWIDDLE_LOG2 = 12
OUT_MAX = 32767
OUT_MIN = -32768


# ----------------------------------------------------------------------------
# Integer helpers
# ----------------------------------------------------------------------------
def round_shift(value, shift):
    """Arithmetic right shift with rounding to nearest, ties away from zero."""
    value = np.asarray(value, dtype=np.int64)
    if shift <= 0:
        return value << (-shift)
    half = np.int64(1) << (shift - 1)
    return (value + half - (value < 0)) >> shift


def bit_reverse(index, bits):
    index = np.asarray(index, dtype=np.int64)
    result = np.zeros_like(index)
    for bit in range(bits):
        result |= ((index >> bit) & 1) << (bits - 1 - bit)
    return result


def leading_zeros16(value):
    value = int(value) & 0xFFFF
    count = 16
    while value:
        value >>= 1
        count -= 1
    return count


def input_shift(peak):
    return max(0, min(15, leading_zeros16(peak) - 1))


def twiddle(index):
    """Quantized exp(-j 2 pi index / 4096) as (real, imag) integers of 2^14."""
    angle = 2.0 * np.pi * np.asarray(index, dtype=np.float64) / (1 << TWIDDLE_LOG2)
    scale = float(1 << TWIDDLE_FRAC)
    real = np.cos(angle) * scale
    imag = -np.sin(angle) * scale
    real = np.sign(real) * np.floor(np.abs(real) + 0.5)
    imag = np.sign(imag) * np.floor(np.abs(imag) + 0.5)
    return real.astype(np.int64), imag.astype(np.int64)


# ----------------------------------------------------------------------------
# Transform
# ----------------------------------------------------------------------------
def twiddle_exponent(position, stage, log2_size):
    """Exponent of W_M, M = 2^(stage+2), after even stage `stage`."""
    low = position & ((1 << stage) - 1)
    if stage == log2_size - 1:
        upper = (position >> stage) & 1
        return 2 * low * upper
    quarter = (position >> stage) & 3
    factor = ((quarter & 1) << 1) | (quarter >> 1)
    return low * factor


def transform(samples, log2_size, peak, fft_shift):
    """Bit-true transform of one frame.

    samples: complex array or (I, Q) integer arrays of length 2^log2_size.
    Returns dict with out_i, out_q (natural bin order), clip (per bin),
    exponent, shift, internal_i, internal_q (18-bit, natural bin order).
    """
    size = 1 << log2_size
    if isinstance(samples, tuple):
        real = np.asarray(samples[0], dtype=np.int64)
        imag = np.asarray(samples[1], dtype=np.int64)
    else:
        real = np.asarray(np.real(samples), dtype=np.int64)
        imag = np.asarray(np.imag(samples), dtype=np.int64)
    assert real.size == size

    shift_in = input_shift(peak)
    zr = real << (shift_in + 1)
    zi = imag << (shift_in + 1)
    position = np.arange(size, dtype=np.int64)

    for stage in range(log2_size - 1, -1, -1):
        span = 1 << stage
        upper = ((position >> stage) & 1) == 0
        lower = ~upper

        # trivial -j on the lower operand of the second stage of a pair
        if stage % 2 == 0 and stage != log2_size - 1:
            rotate = lower & (((position >> (stage + 1)) & 1) == 1)
            zr_new = np.where(rotate, zi, zr)
            zi_new = np.where(rotate, -zr, zi)
            zr, zi = zr_new, zi_new

        a_index = position[upper]
        b_index = a_index + span
        ar, ai = zr[a_index], zi[a_index]
        br, bi = zr[b_index], zi[b_index]
        zr = zr.copy()
        zi = zi.copy()
        zr[a_index] = round_shift(ar + br, 1)
        zi[a_index] = round_shift(ai + bi, 1)
        zr[b_index] = round_shift(ar - br, 1)
        zi[b_index] = round_shift(ai - bi, 1)

        # twiddle multiply after every even stage from 2 up
        if stage % 2 == 0 and stage >= 2:
            exponent = twiddle_exponent(position, stage, log2_size)
            index = exponent << (TWIDDLE_LOG2 - stage - 2)
            wr, wi = twiddle(index)
            pr = zr * wr - zi * wi
            pi = zr * wi + zi * wr
            zr = round_shift(pr, TWIDDLE_FRAC)
            zi = round_shift(pi, TWIDDLE_FRAC)

        limit = 1 << (DATA_W - 1)
        assert np.all(np.abs(zr) < limit) and np.all(np.abs(zi) < limit)

    # bit-reversed stream order to natural bins
    bins = bit_reverse(position, log2_size)
    internal_r = np.empty_like(zr)
    internal_i = np.empty_like(zi)
    internal_r[bins] = zr
    internal_i[bins] = zi

    exponent = log2_size - shift_in - 1
    out_shift = fft_shift - exponent
    yr = round_shift(internal_r, min(out_shift, 30))
    yi = round_shift(internal_i, min(out_shift, 30))
    clip = (yr > OUT_MAX) | (yr < OUT_MIN) | (yi > OUT_MAX) | (yi < OUT_MIN)
    yr = np.clip(yr, OUT_MIN, OUT_MAX)
    yi = np.clip(yi, OUT_MIN, OUT_MAX)
    return {
        "out_i": yr,
        "out_q": yi,
        "clip": clip,
        "exponent": exponent,
        "shift": out_shift,
        "internal_i": internal_r,
        "internal_q": internal_i,
    }


def peak_of(real, imag):
    return int(max(np.max(np.abs(real)), np.max(np.abs(imag))))
