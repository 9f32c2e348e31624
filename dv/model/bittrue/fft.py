# ============================================================================
# fft.py : bit-true block floating-point SDF FFT
# ============================================================================

import numpy as np

from .arith import round_away, round_half_away, saturate

ROTATION = (0, 2, 1, 3)
TABLE = np.arange(4096)
COSINE = round_half_away(16384 * np.cos(2 * np.pi * TABLE / 4096))
SINE = round_half_away(-16384 * np.sin(2 * np.pi * TABLE / 4096))


def leading_zeros16(value):
    value = int(value) & 0xFFFF
    return 16 - value.bit_length()


def input_shift(peak):
    return min(15, max(0, leading_zeros16(peak) - 1))


def window_peak(real, imag):
    return int(max(np.max(np.abs(real)), np.max(np.abs(imag))))


def bit_reverse(values, bits):
    out = np.zeros_like(values)
    for p in range(len(values)):
        out[p] = int(format(p, f"0{bits}b")[::-1], 2) if bits else 0
    return out


def transform(real, imag, fft_shift, peak=None):
    """Y[k] (I, Q), the frame exponent E and the clipped-bin count of one window."""
    real = np.asarray(real, dtype=np.int64)
    imag = np.asarray(imag, dtype=np.int64)
    size = len(real)
    log2 = size.bit_length() - 1
    if peak is None:
        peak = window_peak(real, imag)
    shift = input_shift(peak)
    zi = real << (shift + 1)
    zq = imag << (shift + 1)
    position = np.arange(size)

    for d in range(log2 - 1, -1, -1):
        span = 1 << d
        upper = (position >> d) & 1 == 0
        a_index = position[upper]
        b_index = a_index + span
        ai, aq = zi[a_index], zq[a_index]
        bi, bq = zi[b_index], zq[b_index]

        # -j on b in the second stage of a radix-2^2 pair
        second = d % 2 == 0 and d < log2 - 1
        if second:
            rotate = ((b_index >> (d + 1)) & 1) == 1
            bi, bq = np.where(rotate, bq, bi), np.where(rotate, -bi, bq)

        zi = zi.copy()
        zq = zq.copy()
        zi[a_index] = round_away(ai + bi, 1)
        zq[a_index] = round_away(aq + bq, 1)
        zi[b_index] = round_away(ai - bi, 1)
        zq[b_index] = round_away(aq - bq, 1)

        # twiddles after every even stage from 2 up
        if d % 2 == 0 and d >= 2:
            low = position % span
            if d == log2 - 1:
                exponent = 2 * low * ((position >> d) & 1)
            else:
                quarter = (position >> d) % 4
                exponent = low * np.take(ROTATION, quarter)
            index = (exponent << (10 - d)) % 4096
            c = COSINE[index]
            s = SINE[index]
            zi, zq = round_away(zi * c - zq * s, 14), round_away(zi * s + zq * c, 14)

    exponent = log2 - shift - 1
    bins = bit_reverse(position, log2)
    out_i = np.zeros(size, dtype=np.int64)
    out_q = np.zeros(size, dtype=np.int64)
    out_i[bins] = zi
    out_q[bins] = zq

    # output scale
    r = fft_shift - exponent
    if r >= 19:
        yi = np.zeros(size, dtype=np.int64)
        yq = np.zeros(size, dtype=np.int64)
    else:
        yi = round_away(out_i, r)
        yq = round_away(out_q, r)
    clipped = int(np.sum((yi != saturate(yi, 16)) | (yq != saturate(yq, 16))))
    return saturate(yi, 16), saturate(yq, 16), exponent, clipped, (out_i, out_q)
