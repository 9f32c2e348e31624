# ============================================================================
# eq.py : bit-true unbiased MMSE equalizer and reciprocal
# ============================================================================

import numpy as np

SEED = [int(np.floor(2**25 / (32768 + 512 * i + 256) + 0.5)) for i in range(64)]
IN_W = 32


def sat16(value):
    return max(-32768, min(32767, int(value)))


def reciprocal(operand):
    """Mantissa r, shift e and normalized operand f with 1/d ~ r * 2^-e."""
    operand = int(operand)
    lz = IN_W - operand.bit_length()
    f = ((operand << lz) % (1 << IN_W)) >> (IN_W - 16)
    seed = SEED[(f >> 9) % 64]
    delta = (1 << 16) - ((f * seed) >> 9)
    r = min(((seed << 16) + seed * delta) >> 10, 65535)
    e = IN_W + 15 - lz
    return r, e, f, lz


def cmul(a, b):
    return (a[0] * b[0] - a[1] * b[1], a[0] * b[1] + a[1] * b[0])


def cconj(a):
    return (a[0], -a[1])


def cadd(a, b):
    return (a[0] + b[0], a[1] + b[1])


def shift_right(a, s):
    return (a[0] >> s, a[1] >> s)


def sinr_word(u, v, rank_deficient, ds=0):
    """SINR word of 2^ds * u / v (datasheet section 10.9.3, step 8)."""
    if rank_deficient or u == 0:
        return 0
    if v == 0:
        return (15 << 12) | 4095
    _, _, f_u, lz_u = reciprocal(u)
    r_v, _, _, lz_v = reciprocal(v)
    product = f_u * r_v
    k = lz_v - lz_u + ds
    b = product.bit_length() - 1
    e0 = b + k - 30
    if e0 > 15:
        return (15 << 12) | 4095
    if e0 >= 0:
        return (e0 << 12) | ((product >> (b - 11)) & 0xFFF)
    if 19 - k >= 32:
        return 0
    return (product >> (19 - k)) & 0xFFF


def sinr_value(word):
    return (word & 0xFFF) * 2.0 ** ((word >> 12) - 12)


RANK_LOG2 = 10


def equalize(h, y, noise, noise_floor, phasor, rank_log2=RANK_LOG2):
    """One RE. h[a][l] and y[a] are (I, Q) integers, phasor is (I, Q) in 2.14.

    Returns the symbols X[l] (I, Q, 12 fraction bits), the SINR words and
    the rank-deficient flag."""
    antennas = len(y)
    layers = len(h[0])
    s2 = max(int(noise), int(noise_floor))

    # exact Gram, correlation and minors
    p = [sum(h[a][l][0] ** 2 + h[a][l][1] ** 2 for a in range(antennas)) for l in range(layers)]
    z = []
    for l in range(layers):
        total = (0, 0)
        for a in range(antennas):
            total = cadd(total, cmul(cconj(h[a][l]), y[a]))
        z.append(total)
    c = (0, 0)
    minors = []
    if layers == 2:
        for a in range(antennas):
            c = cadd(c, cmul(cconj(h[a][0]), h[a][1]))
        for a in range(antennas):
            for b in range(a + 1, antennas):
                first = cmul(h[a][0], h[b][1])
                second = cmul(h[a][1], h[b][0])
                minors.append((first[0] - second[0], first[1] - second[1]))

    # one normalization per RE
    t = (max(p) if layers == 2 else p[0]) + s2
    s = max(0, t.bit_length() - 15)
    p_n = [value >> s for value in p]
    s2_n = s2 >> s
    c_n = shift_right(c, s)
    m_n = [shift_right(m, s) for m in minors]
    z_n = [(sat16(v[0] >> (s + 2)), sat16(v[1] >> (s + 2))) for v in z]

    # noise mantissa of the SINR (step 3)
    sn = max(0, s2.bit_length() - 15)
    s2_m = s2 >> sn
    ds = s - sn

    # common phase error
    z_r = []
    for v in z_n:
        product = cmul(v, phasor)
        z_r.append((sat16(product[0] >> 14), sat16(product[1] >> 14)))

    # bias, noise terms and numerators (step 5). A layer whose channel is
    # zero on every antenna is absent, and the other takes one-layer terms.
    absent = [p[l] == 0 for l in range(layers)] if layers == 2 else [False]
    if layers == 2 and absent[0] != absent[1]:
        present = absent.index(False)
        u = [0, 0]
        v = [0, 0]
        u[present] = p_n[present]
        v[present] = s2_m
        det = p_n[present] + s2_n
        numerators = [(0, 0), (0, 0)]
        numerators[present] = z_r[present]
    elif layers == 2:
        big_p = sum(m[0] ** 2 + m[1] ** 2 for m in m_n)
        g = [p_n[0] + s2_n, p_n[1] + s2_n]
        u = [big_p + s2_n * p_n[0], big_p + s2_n * p_n[1]]
        v = [s2_m * g[1], s2_m * g[0]]
        det = big_p + s2_n * p_n[0] + s2_n * p_n[1] + s2_n * s2_n
        first = cmul((g[1], 0), z_r[0])
        second = cmul(c_n, z_r[1])
        n0 = (first[0] - second[0], first[1] - second[1])
        first = cmul((g[0], 0), z_r[1])
        second = cmul(cconj(c_n), z_r[0])
        n1 = (first[0] - second[0], first[1] - second[1])
        numerators = [n0, n1]
    else:
        u = [p_n[0]]
        v = [s2_m]
        det = p_n[0] + s2_n
        numerators = [z_r[0]]

    # Step 6: a determinant that is a small fraction of g(0) g(1) is taken as
    # rank-deficient too, since an estimated rank-one channel keeps D a few LSB
    # above zero.
    rank_deficient = det == 0
    if layers == 2 and not any(absent):
        rank_deficient = rank_deficient or det < ((g[0] * g[1]) & 0xFFFFFFFF) >> rank_log2
    symbols = []
    words = []
    for l in range(layers):
        if rank_deficient or u[l] == 0:
            symbols.append((0, 0))
        else:
            r_u, _, _, lz_u = reciprocal(u[l])
            norm = [sat16((component << lz_u) >> 17) for component in numerators[l]]
            symbols.append(tuple(sat16((component * r_u) >> 16) for component in norm))
        words.append(sinr_word(u[l], v[l], rank_deficient, ds))
    return symbols, words, rank_deficient
