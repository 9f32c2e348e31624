# ============================================================================
# model_ml.py : ML smoothing reference models, from the datasheet text
# ============================================================================

import math

import numpy as np

TBL_ML_TAPS = 0x26
TAP_FRACTION = 15
RECIP_M = {1: 32768, 2: 16384, 3: 10923, 4: 8192, 5: 6554, 6: 5461, 7: 4681, 8: 4096}


def sat(value, width):
    low = -(1 << (width - 1))
    high = (1 << (width - 1)) - 1
    return max(low, min(high, int(value)))


def rnd(value, shift):
    """floor((z + 2^(s-1)) / 2^s), ties toward plus infinity."""
    return (int(value) + (1 << (shift - 1))) >> shift


def rnd_away(value, shift):
    """Divide by 2^s, ties away from zero."""
    value = int(value)
    half = 1 << (shift - 1)
    if value >= 0:
        return (value + half) >> shift
    return -((-value + half) >> shift)


# ----------------------------------------------------------------------------
# Filter taps and the firmware words of ML_TAPS
# ----------------------------------------------------------------------------
def srrc(d, q, beta):
    """Sampled square-root raised cosine of the second reference document, unit energy."""
    x = d / q
    if d == 0:
        return (1.0 - beta + 4.0 * beta / math.pi) / math.sqrt(q)
    if beta > 0 and abs(abs(4.0 * beta * x) - 1.0) < 1e-9:
        value = (beta / math.sqrt(2.0)) * ((1 + 2 / math.pi) * math.sin(math.pi / (4 * beta))
                                           + (1 - 2 / math.pi) * math.cos(math.pi / (4 * beta)))
        return value / math.sqrt(q)
    numerator = math.sin(math.pi * (1 - beta) * x) + 4.0 * beta * x * math.cos(math.pi * (1 + beta) * x)
    return numerator / (math.sqrt(q) * math.pi * x * (1.0 - (4.0 * beta * x) ** 2))


def design_taps(q, half, rolloff):
    """The sampled filter, corrected per branch d = r mod Q by the least-squares
    change that sets the branch sum to 1/sqrt(Q) and its moments of orders 1
    to P - 1 to zero, with P = 3 for K = 2Q and 5 for the longer sets
    (datasheet 10.8.6.1)."""
    beta = rolloff / 256.0
    offsets = np.arange(-half, half + 1)
    sampled = np.array([srrc(int(d), q, beta) for d in offsets])
    taps = sampled.copy()
    count = 5 if 2 * half + 1 >= 5 * q else 3
    for branch in range(q):
        members = offsets % q == branch
        powers = np.array([offsets[members].astype(float) ** p for p in range(count)])
        target = np.zeros(count)
        target[0] = 1.0 / math.sqrt(q)
        correction = powers.T @ np.linalg.solve(powers @ powers.T, powers @ sampled[members] - target)
        taps[members] = sampled[members] - correction
    return taps


def make_taps(q, half, rolloff):
    return [int(np.clip(round(32768 * value), -32768, 32767)) for value in design_taps(q, half, rolloff)]


def taps_table(q, half, rolloff, taps, ramp=0, noise_scale=0, noise_shift=0):
    entries = {0: (q & 0x1F) | (half & 0x3F) << 8 | (rolloff & 0x1FF) << 16,
               1: ramp & 0xFFFF,
               2: (noise_scale & 0xFFFF) | (noise_shift & 0x3F) << 16}
    for t, w in enumerate(taps):
        entries[16 + t] = w & 0xFFFF
    return entries


def rule_r8(q, half, rolloff):
    """True when the ML_TAPS set passes the frame-start check."""
    if q == 0:
        return True
    if q == 1 or q > 16:
        return False
    long_set = 2 * half + 1 >= 5 * q and half <= 3 * q and half <= 32
    return (half == 2 * q or long_set) and rolloff <= 256 and 256 * q > 256 + rolloff


def ramp_word(span, precursor, n):
    return int(round(65536 * (span / 2.0 - precursor) / n)) % 65536


# ----------------------------------------------------------------------------
# Phase ramp
# ----------------------------------------------------------------------------
QUARTER = [int(math.floor(16384 * math.sin(2 * math.pi * v / 4096) + 0.5)) for v in range(1025)]


def phasor(u):
    quadrant, v = divmod(u % 4096, 1024)
    if quadrant == 0:
        return QUARTER[1024 - v], QUARTER[v]
    if quadrant == 1:
        return -QUARTER[v], QUARTER[1024 - v]
    if quadrant == 2:
        return -QUARTER[1024 - v], -QUARTER[v]
    return QUARTER[v], -QUARTER[1024 - v]


def ramp_index(sc, ramp):
    return ((sc * ramp) % 65536) // 16


def ramp_forward(r, sc, ramp):
    c, s = phasor(ramp_index(sc, ramp))
    ri, rq = int(r.real), int(r.imag)
    return complex(sat(rnd_away(ri * c - rq * s, 14), 16), sat(rnd_away(ri * s + rq * c, 14), 16))


def ramp_back(e, sc, ramp):
    c, s = phasor(ramp_index(sc, ramp))
    ei, eq = int(e.real), int(e.imag)
    return complex(sat(rnd_away(ei * c + eq * s, 14), 16), sat(rnd_away(eq * c - ei * s, 14), 16))


# ----------------------------------------------------------------------------
# Bit-true pass of one sub-bank
# ----------------------------------------------------------------------------
def allocated_subcarriers(n, first_sc, size, allocation):
    mask = np.zeros(n, dtype=bool)
    for c, flag in enumerate(allocation):
        if flag:
            mask[first_sc + c * size:first_sc + (c + 1) * size] = True
    return mask


def bit_true_pass(sums, alloc, q, half, taps, m, ramp):
    """sums: complex integer A(sc) for sc in [0, N). Returns (h, residual)."""
    n = len(sums)
    v = []
    for sc in range(n):
        if alloc[sc]:
            a = sums[sc]
            v.append(complex(sat(rnd(int(a.real) * RECIP_M[m], 15), 16), sat(rnd(int(a.imag) * RECIP_M[m], 15), 16)))
        else:
            v.append(0j)
    grid = {}
    n_low = -((half) // q) - 1
    n_high = (n - 1 + half) // q + 1
    for g in range(n_low, n_high + 1):
        if not -half <= q * g <= n - 1 + half:
            continue
        total_i = total_q = 0
        for t in range(2 * half + 1):
            sc = q * g - half + t
            if 0 <= sc < n:
                total_i += rnd(taps[t] * int(v[sc].real), 7)
                total_q += rnd(taps[t] * int(v[sc].imag), 7)
        grid[g] = complex(sat(rnd(total_i, 8), 18), sat(rnd(total_q, 8), 18))
    h = []
    residual = 0
    for sc in range(n):
        total_i = total_q = 0
        for g, c in grid.items():
            d = sc - q * g
            if abs(d) <= half:
                total_i += rnd(taps[d + half] * int(c.real), 7)
                total_q += rnd(taps[d + half] * int(c.imag), 7)
        e = complex(sat(rnd(total_i, 8), 16), sat(rnd(total_q, 8), 16))
        if alloc[sc]:
            di = sat(int(v[sc].real) - int(e.real), 16)
            dq = sat(int(v[sc].imag) - int(e.imag), 16)
            residual += di * di + dq * dq
        h.append(ramp_back(e, sc, ramp))
    return h, residual


def noise_estimate(residual, scale, shift):
    exponent = max(0, residual.bit_length() - 16)
    mantissa = residual >> exponent
    value = (mantissa * scale) << exponent >> shift if exponent >= shift else (mantissa * scale) >> (shift - exponent)
    return min(value, (1 << 32) - 1)


def summed_pilots(pilots, active):
    """pilots: (ant, ...) tuples in the order the unit uses them. Every pilot
    of every active antenna is summed."""
    return [p for p in pilots if p[0] in active]


def cpe_sums(pilots):
    """pilots: (raw, h) pairs of the summed pilots, each term rounded."""
    x = y = 0
    for r, h in pilots:
        ri, rq, hi, hq = int(r.real), int(r.imag), int(h.real), int(h.imag)
        x += (ri * hi + rq * hq + 128) >> 8
        y += (rq * hi - ri * hq + 128) >> 8
    return x, y


# ----------------------------------------------------------------------------
# Floating-point smoothing and the filter-energy prediction
# ----------------------------------------------------------------------------
def float_smooth(average, alloc, q, half, taps, ramp_turns):
    """average: mean raw estimate per subcarrier, ramp in turns per subcarrier."""
    n = len(average)
    w = np.array(taps, dtype=float) / 32768.0
    sc = np.arange(n)
    x = np.where(alloc, average, 0) * np.exp(2j * np.pi * ramp_turns * sc)
    out = np.zeros(n, dtype=complex)
    for g in range(-(half // q) - 1, (n - 1 + half) // q + 2):
        idx = np.arange(q * g - half, q * g + half + 1)
        ok = (idx >= 0) & (idx < n)
        c = np.sum(w[ok] * x[idx[ok]])
        out[idx[ok]] += w[ok] * c
    return out * np.exp(-2j * np.pi * ramp_turns * sc)


def smoothing_matrix(n, q, half, taps):
    w = np.array(taps, dtype=float) / 32768.0
    g_matrix = np.zeros((n, n))
    for g in range(-(half // q) - 1, (n - 1 + half) // q + 2):
        row = np.zeros(n)
        for t in range(2 * half + 1):
            sc = q * g - half + t
            if 0 <= sc < n:
                row[sc] = w[t]
        g_matrix += np.outer(row, row)
    return g_matrix


def predicted_variance(n, q, half, taps, raw_variance, m):
    """Filter-energy prediction per subcarrier: s^2/M * sum_k g(sc, k)^2."""
    g_matrix = smoothing_matrix(n, q, half, taps)
    return raw_variance / m * np.sum(g_matrix ** 2, axis=1)
