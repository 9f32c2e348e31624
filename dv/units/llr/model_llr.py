# ============================================================================
# model_llr.py : max-log demapper and packet model
# ============================================================================

import math

SAT_LIMIT = 127


def axis_levels(bits_per_axis):
    """Map of level -> axis bits (s, a1, ..., a(m-1)) by the recursion of 1.1."""

    def magnitude(bits):
        if not bits:
            return 1
        return 2 ** len(bits) - (1 - 2 * bits[0]) * magnitude(bits[1:])

    table = {}
    for code in range(2**bits_per_axis):
        bits = [(code >> (bits_per_axis - 1 - k)) & 1 for k in range(bits_per_axis)]
        level = (1 - 2 * bits[0]) * magnitude(bits[1:])
        table[level] = bits
    return table


LEVELS = {m: axis_levels(m) for m in range(1, 5)}
KC = {m: math.floor(4096 * math.sqrt(2 * (4**m - 1) / 3) + 0.5) for m in range(1, 5)}
RK = {m: math.floor(65536 / (2 * (4**m - 1) / 3) + 0.5) for m in range(1, 5)}


def axis_deltas(value, bits_per_axis):
    """Delta of every axis bit for one axis value X (12 fraction bits)."""
    grid = (value * KC[bits_per_axis]) >> 14
    metric = {level: level * level * 1024 - 2 * level * grid for level in LEVELS[bits_per_axis]}
    deltas = []
    for bit in range(bits_per_axis):
        ones = min(c for level, c in metric.items() if LEVELS[bits_per_axis][level][bit] == 1)
        zeros = min(c for level, c in metric.items() if LEVELS[bits_per_axis][level][bit] == 0)
        deltas.append(ones - zeros)
    return deltas


def demap(symbol_i, symbol_q, sinr_word, modulation, llr_shift, erase=False):
    """Return (LLRs b0 first, saturated flag) for one RE and layer."""
    bits_per_axis = modulation + 1
    if erase:
        return [0] * (2 * bits_per_axis), False
    exponent = (sinr_word >> 12) & 0xF
    fraction = sinr_word & 0xFFF
    scale = (fraction * RK[bits_per_axis]) >> 12
    amount = 30 - exponent - llr_shift
    per_axis = [axis_deltas(symbol_i, bits_per_axis), axis_deltas(symbol_q, bits_per_axis)]
    llrs = []
    saturated = False
    for bit in range(bits_per_axis):
        for axis in range(2):
            value = (scale * per_axis[axis][bit]) >> amount
            if value > SAT_LIMIT or value < -SAT_LIMIT:
                saturated = True
            llrs.append(max(-SAT_LIMIT, min(SAT_LIMIT, value)))
    return llrs, saturated


def tuser(frame, symbol, cluster, layer, user, eos, erase):
    return (frame | (symbol << 8) | (cluster << 16) | (layer << 25) | (user << 26)
            | (int(eos) << 30) | (int(erase) << 31))


def packet_beats(llrs, user_word):
    """AXI beats (tdata, tkeep, tlast, tuser) of one packet of LLR bytes."""
    beats = []
    for start in range(0, len(llrs), 8):
        chunk = llrs[start:start + 8]
        data = 0
        for lane, value in enumerate(chunk):
            data |= (value & 0xFF) << (8 * lane)
        keep = (1 << len(chunk)) - 1
        beats.append((data, keep, int(start + 8 >= len(llrs)), user_word))
    return beats
