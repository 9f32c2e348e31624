# ============================================================================
# model_ls.py : reference model of mrx_ls
# ============================================================================

import math

import numpy as np

PSK = [
    (16384, 0),
    (11585, 11585),
    (0, 16384),
    (-11585, 11585),
    (-16384, 0),
    (-11585, -11585),
    (0, -16384),
    (11585, -11585),
]


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def pack_iq(i, q):
    return ((q & 0xFFFF) << 16) | (i & 0xFFFF)


def unpack_iq(word):
    return signed(word, 16), signed(word >> 16, 16)


def round_shift(value, shift):
    magnitude = (abs(value) + (1 << (shift - 1))) >> shift
    return -magnitude if value < 0 else magnitude


def saturate(value):
    return max(-32768, min(32767, value))


# ----------------------------------------------------------------------------
# Raw estimate
# ----------------------------------------------------------------------------
def raw_estimate(word, seq, rboost):
    yi, yq = unpack_iq(word)
    c, s = PSK[seq]
    ui = saturate(round_shift(yi * c + yq * s, 14))
    uq = saturate(round_shift(yq * c - yi * s, 14))
    return pack_iq(saturate(round_shift(ui * rboost, 14)), saturate(round_shift(uq * rboost, 14)))


# ----------------------------------------------------------------------------
# History
# ----------------------------------------------------------------------------
class History:
    def __init__(self, num_ant, fft_log2_max):
        self.capacity = 4 << fft_log2_max
        self.store = [dict() for _ in range(num_ant)]
        self.slots = {}

    def write(self, ant, address, value):
        self.store[ant][address % self.capacity] = value

    def describe(self, slot, base, stride, preamble):
        self.slots[slot] = (base, stride, preamble)

    def read(self, ant, slot, cluster):
        base, stride, preamble = self.slots[slot]
        step = 4 if preamble or stride > 4 else stride
        first = base + cluster * step
        # Four consecutive pilots, so lanes past the stride hold the next clusters
        return [self.store[ant].get((first + lane) % self.capacity) for lane in range(4)]


# ----------------------------------------------------------------------------
# Common phase error
# ----------------------------------------------------------------------------
def summed_beats(beats, mask):
    """Beats of the CPE sums: every beat of the antennas below the highest of
    the mask and the first beat of the highest, or every beat of the only one."""
    active = [a for a in range(4) if mask >> a & 1]
    if len(active) == 1:
        return [beat for beat in beats if beat[0] == active[0]]
    lower = [beat for beat in beats if beat[0] in active[:-1]]
    highest = [beat for beat in beats if beat[0] == active[-1]]
    return lower + highest[:1]


def cpe_sums(beats, mask):
    """Exact X and Y of the bit-true accumulation, beats as (ant, fit, raw)
    in arrival order, an empty antenna without any."""
    x = 0
    y = 0
    for _, fit, raw in summed_beats(beats, mask):
        ri, rq = unpack_iq(raw)
        fi, fq = unpack_iq(fit)
        x += (ri * fi + rq * fq + 128) >> 8
        y += (rq * fi - ri * fq + 128) >> 8
    return x, y


def cpe_reference(x, y, linear):
    """Float angle (2**16 per turn) and phasor of the sums, zero when forced."""
    if linear or (x == 0 and y == 0):
        return 0.0, (16384.0, 0.0)
    theta = math.atan2(y, x)
    return theta * 65536 / (2 * math.pi), (16384 * math.cos(theta), -16384 * math.sin(theta))


def angle_error(angle_word, reference):
    diff = (angle_word - reference) % 65536
    return min(diff, 65536 - diff)
