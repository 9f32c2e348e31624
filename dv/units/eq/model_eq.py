# ============================================================================
# model_eq.py : bit-true and float models of the MMSE equalizer
# ============================================================================

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "recip"))
import model_recip  # noqa: E402


def sat16(value):
    return np.clip(value, -32768, 32767)


def bitlength(value):
    value = np.asarray(value, dtype=object)
    return np.array([int(v).bit_length() for v in value.ravel()], dtype=np.int64).reshape(value.shape)


def cmul(ar, ai, br, bi):
    return ar * br - ai * bi, ar * bi + ai * br


def equalize(h, y, noise, floor, phasor, ant_mask=None, rank_log2=10):
    """Bit-true equalizer of the datasheet, one row per RE.

    h: int array [n, A, L, 2] (I, Q); y: [n, A, 2]; noise, floor: [n];
    phasor: [n, 2] signed 2.14. Returns (symbol [n, L, 2], sinr [n, L], rank [n]).
    Python integers (object arrays) keep every intermediate exact.
    """
    h = np.asarray(h, dtype=np.int64).astype(object)
    y = np.asarray(y, dtype=np.int64).astype(object)
    count, ants, layers = h.shape[0], h.shape[1], h.shape[2]
    if ant_mask is not None:
        mask = np.array([[(int(m) >> a) & 1 for a in range(ants)] for m in np.atleast_1d(ant_mask)], dtype=object)
        mask = np.broadcast_to(mask, (count, ants))
        h = h * mask[:, :, None, None]
        y = y * mask[:, :, None]
    noise = np.asarray(noise, dtype=np.int64).astype(object)
    floor = np.broadcast_to(np.asarray(floor, dtype=np.int64), (count,)).astype(object)
    s2 = np.maximum(noise, floor)

    hr, hi = h[..., 0], h[..., 1]
    p = (hr * hr + hi * hi).sum(axis=1)
    zr = (hr * y[:, :, None, 0] + hi * y[:, :, None, 1]).sum(axis=1)
    zi = (hr * y[:, :, None, 1] - hi * y[:, :, None, 0]).sum(axis=1)

    # Normalization shift
    if layers == 2:
        t = np.maximum(p[:, 0], p[:, 1]) + s2
    else:
        t = p[:, 0] + s2
    shift = np.maximum(bitlength(t) - 15, 0).astype(object)
    pn = p >> shift[:, None]
    s2n = s2 >> shift
    noise_shift = np.maximum(bitlength(s2) - 15, 0).astype(object)
    s2m = s2 >> noise_shift
    noise_diff = shift - noise_shift
    zrn = sat16(zr >> (shift[:, None] + 2))
    zin = sat16(zi >> (shift[:, None] + 2))

    # CPE rotation
    wr = np.asarray(phasor, dtype=np.int64)[:, 0].astype(object)[:, None]
    wi = np.asarray(phasor, dtype=np.int64)[:, 1].astype(object)[:, None]
    rr, ri = cmul(zrn, zin, wr, wi)
    z2r = sat16(rr >> 14)
    z2i = sat16(ri >> 14)

    if layers == 2:
        cr = (hr[:, :, 0] * hr[:, :, 1] + hi[:, :, 0] * hi[:, :, 1]).sum(axis=1) >> shift
        ci = (hr[:, :, 0] * hi[:, :, 1] - hi[:, :, 0] * hr[:, :, 1]).sum(axis=1) >> shift
        det = np.zeros(count, dtype=object)
        for a in range(ants):
            for b in range(a + 1, ants):
                m1r, m1i = cmul(hr[:, a, 0], hi[:, a, 0], hr[:, b, 1], hi[:, b, 1])
                m2r, m2i = cmul(hr[:, a, 1], hi[:, a, 1], hr[:, b, 0], hi[:, b, 0])
                mr = (m1r - m2r) >> shift
                mi = (m1i - m2i) >> shift
                det = det + mr * mr + mi * mi
        # An absent layer (p = 0) leaves the other layer to the one-layer terms
        absent0 = p[:, 0] == 0
        absent1 = p[:, 1] == 0
        g0 = np.where(absent0, 1, pn[:, 0] + s2n)
        g1 = np.where(absent1, 1, pn[:, 1] + s2n)
        k0 = np.where(absent1, 1, s2n)
        k1 = np.where(absent0, 1, s2n)
        ksq = np.where(absent0 | absent1, 1, s2n)
        u = np.stack([det + k0 * pn[:, 0], det + k1 * pn[:, 1]], axis=1)
        v = np.stack([s2m * g1, s2m * g0], axis=1)
        big_d = det + k0 * pn[:, 0] + k1 * pn[:, 1] + s2n * ksq
        a_r, a_i = cmul(cr, ci, z2r[:, 1], z2i[:, 1])
        b_r, b_i = cmul(cr, -ci, z2r[:, 0], z2i[:, 0])
        nr = np.stack([g1 * z2r[:, 0] - a_r, g0 * z2r[:, 1] - b_r], axis=1)
        ni = np.stack([g1 * z2i[:, 0] - a_i, g0 * z2i[:, 1] - b_i], axis=1)
    else:
        u = pn.copy()
        v = s2m[:, None].copy()
        big_d = pn[:, 0] + s2n
        nr = z2r.copy()
        ni = z2i.copy()

    rank = big_d == 0
    if layers == 2:
        # Near-singular: D below g(0) g(1) 2^-RANK_LOG2 with both layers present
        near = (big_d < (g0 * g1) >> rank_log2) & ~absent0 & ~absent1
        rank = rank | near
    u_i = np.array(u, dtype=np.int64)
    v_i = np.array(v, dtype=np.int64)
    ru, eu, fu, _ = model_recip.recip(u_i)
    rv, ev, _, _ = model_recip.recip(v_i)
    lzu = (47 - eu).astype(object)
    lzv = (47 - ev).astype(object)

    # Unbiased symbols
    nnr = sat16((nr * (2 ** lzu)) >> 17)
    nni = sat16((ni * (2 ** lzu)) >> 17)
    xr = sat16((nnr * ru.astype(object)) >> 16)
    xi = sat16((nni * ru.astype(object)) >> 16)
    zero_u = (u_i == 0) | rank[:, None]
    xr = np.where(zero_u, 0, xr)
    xi = np.where(zero_u, 0, xi)

    # SINR word
    product = fu.astype(object) * rv.astype(object)
    k = lzv - lzu + noise_diff[:, None]
    b = bitlength(product) - 1
    e0 = b + k - 30
    sinr = np.zeros(u_i.shape, dtype=np.int64)
    for index in np.ndindex(u_i.shape):
        if rank[index[0]] or u_i[index] == 0:
            word = 0
        elif v_i[index] == 0 or e0[index] > 15:
            word = (15 << 12) | 4095
        elif e0[index] >= 0:
            word = (int(e0[index]) << 12) | (int(product[index]) >> int(b[index] - 11))
        else:
            amount = int(19 - k[index])
            word = 0 if amount >= 32 else int(product[index]) >> amount
        sinr[index] = word
    symbol = np.stack([xr, xi], axis=-1).astype(np.int64)
    return symbol, sinr, np.asarray(rank, dtype=bool)


def sinr_value(word):
    word = np.asarray(word, dtype=np.int64)
    return (word & 0xFFF) * 2.0 ** ((word >> 12) - 12)


def equalize_float(h, y, noise, floor, phasor, ant_mask=None):
    """Float unbiased MMSE with the same noise power and phasor."""
    h = np.asarray(h, dtype=np.float64)
    y = np.asarray(y, dtype=np.float64)
    hc = h[..., 0] + 1j * h[..., 1]
    yc = y[..., 0] + 1j * y[..., 1]
    count, ants, layers = hc.shape
    if ant_mask is not None:
        mask = np.array([[(int(m) >> a) & 1 for a in range(ants)] for m in np.atleast_1d(ant_mask)])
        mask = np.broadcast_to(mask, (count, ants))
        hc = hc * mask[:, :, None]
        yc = yc * mask
    s2 = np.maximum(np.asarray(noise, dtype=np.float64), np.asarray(floor, dtype=np.float64))
    s2 = np.broadcast_to(s2, (count,))
    w = (np.asarray(phasor, dtype=np.float64)[:, 0] + 1j * np.asarray(phasor, dtype=np.float64)[:, 1]) / 16384.0
    x = np.zeros((count, layers), dtype=complex)
    sinr = np.zeros((count, layers))
    for n in range(count):
        if s2[n] == 0 and np.linalg.matrix_rank(hc[n]) < layers:
            x[n] = np.nan
            sinr[n] = np.nan
            continue
        hm = hc[n]
        gram = hm.conj().T @ hm + s2[n] * np.eye(layers)
        ginv = np.linalg.pinv(gram)
        mmse = ginv @ (hm.conj().T @ (yc[n] * w[n]))
        bias = np.real(np.diag(ginv @ (hm.conj().T @ hm)))
        x[n] = mmse / bias
        sinr[n] = 1.0 / (s2[n] * np.real(np.diag(ginv))) - 1.0
    return x, sinr
