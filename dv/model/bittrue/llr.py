# ============================================================================
# llr.py : bit-true max-log demapper and LLR packets
# ============================================================================

import numpy as np

from ..tx import axis_level

SCALE = {0: (5793, 32768), 1: (12953, 6554), 2: (26545, 1560), 3: (53405, 386)}


def level_bits(m):
    """(level, bits) of every level of one axis."""
    table = []
    for value in range(1 << m):
        bits = [(value >> (m - 1 - i)) & 1 for i in range(m)]
        table.append((int(axis_level(np.array(bits))), bits))
    return table


LEVELS = {m: level_bits(m) for m in range(1, 5)}


def axis_deltas(value, mod):
    """Delta of every axis bit (s, a1, ...) of one axis value X (12 fraction bits)."""
    m = mod + 1
    kc, _ = SCALE[mod]
    grid = (int(value) * kc) >> 14
    metrics = [(level * level * 1024 - 2 * level * grid, bits) for level, bits in LEVELS[m]]
    deltas = []
    for bit in range(m):
        ones = min(metric for metric, bits in metrics if bits[bit] == 1)
        zeros = min(metric for metric, bits in metrics if bits[bit] == 0)
        deltas.append(ones - zeros)
    return deltas


def demap(symbol, word, mod, llr_shift, erased=False):
    """LLRs b0..b(q-1) of one RE and layer, and whether any saturated."""
    q = 2 * (mod + 1)
    if erased:
        return [0] * q, False
    exponent = word >> 12
    fraction = word & 0xFFF
    _, rk = SCALE[mod]
    scale = (fraction * rk) >> 12
    deltas_i = axis_deltas(symbol[0], mod)
    deltas_q = axis_deltas(symbol[1], mod)
    llrs = [0] * q
    saturated = False
    for j in range(mod + 1):
        for axis, deltas in ((0, deltas_i), (1, deltas_q)):
            value = (scale * deltas[j]) >> (30 - exponent - llr_shift)
            if value > 127 or value < -127:
                saturated = True
            llrs[2 * j + axis] = max(-127, min(127, value))
    return llrs, saturated


def pack(llrs):
    """64-bit beats with TKEEP and TLAST of one packet."""
    beats = []
    for start in range(0, len(llrs), 8):
        chunk = llrs[start : start + 8]
        data = 0
        for i, value in enumerate(chunk):
            data |= (value & 0xFF) << (8 * i)
        keep = (1 << len(chunk)) - 1
        beats.append((data, keep, start + 8 >= len(llrs)))
    return beats


def tuser(frame_count, symbol, cluster, layer, user, eos, erase):
    return (
        (frame_count & 0xFF)
        | (symbol & 0xFF) << 8
        | (cluster & 0x1FF) << 16
        | (layer & 1) << 25
        | (user & 0xF) << 26
        | int(eos) << 30
        | int(erase) << 31
    )
