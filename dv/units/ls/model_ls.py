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
FIT_TIME, FIT_LINEAR = 0, 1
EARLY_SHIFT = 12
BOUND_SHIFT = 6


def beat_terms(fit, raw):
    """x, y, p and e of one beat that is not empty."""
    ri, rq = unpack_iq(raw)
    fi, fq = unpack_iq(fit)
    di, dq = ri - fi, rq - fq
    return ((ri * fi + rq * fq + 128) >> 8, (rq * fi - ri * fq + 128) >> 8,
            (fi * fi + fq * fq + 128) >> 8, (di * di + dq * dq + 128) >> 8)


class CpeRule:
    """Early or late CPE of the admitted data symbols of one run, in admission
    order. Beats are (ant, fit, raw) in arrival order, and an antenna whose
    only beat is empty has none."""

    def __init__(self):
        self.previous = None
        self.burst_since = False
        # P_L' and P_H' of the latest symbol with lower beats, and the chain flag C
        self.previous_sums = None
        self.chain = False

    def arrival(self, burst_start):
        """A symbol that is not admitted (preamble or marker) reached the unit."""
        if burst_start:
            self.burst_since = True

    def steady(self, mask, burst_start):
        if self.previous is None or self.burst_since or burst_start:
            return False
        prev_mask, prev_mode = self.previous
        return prev_mask == mask and prev_mode == FIT_TIME

    def symbol(self, beats, mask, fit_mode=FIT_TIME, burst_start=False):
        """Sums (X, Y), whether the CPE is late, and the outcomes of the two
        bounds of the first test, of S and of C."""
        active = [a for a in range(4) if mask >> a & 1]
        lower = [beat_terms(f, r) for a, f, r in beats if a in active[:-1]]
        high = [beat_terms(f, r) for a, f, r in beats if a == active[-1]]
        lower_power = sum(t[2] for t in lower)
        lower_error = sum(t[3] for t in lower)
        high_power = sum(t[2] for t in high)
        count = len(lower)
        steady = self.steady(mask, burst_start)
        noise_test = count * lower_power >= (lower_error << EARLY_SHIFT)
        bound_test = lower_power >= (lower_error << BOUND_SHIFT)
        first_test = noise_test and bound_test
        chain = self.chain
        strong = chain and 2 * self.previous_sums[0] >= self.previous_sums[1]
        if len(active) == 1:
            late = False
            summed = high
        elif fit_mode != FIT_TIME:
            late = False
            summed = lower + high[:1]
        else:
            late = not (first_test or (steady and strong))
            summed = lower + (high if late else high[:1])
        self.previous = (mask, fit_mode)
        self.burst_since = False
        if count:
            self.previous_sums = (lower_power, high_power)
            self.chain = True
        else:
            self.chain = chain and steady
        sums = (sum(t[0] for t in summed), sum(t[1] for t in summed))
        return sums, late, {"first_test": first_test, "noise_test": noise_test, "bound_test": bound_test,
                            "steady": steady, "chain": chain}


def cpe_sums(beats, mask, fit_mode=FIT_TIME):
    """X and Y of a symbol with no steady predecessor."""
    return CpeRule().symbol(beats, mask, fit_mode)[0]


def cpe_reference(x, y, linear):
    """Float angle (2**16 per turn) and phasor of the sums, zero when forced."""
    if linear or (x == 0 and y == 0):
        return 0.0, (16384.0, 0.0)
    theta = math.atan2(y, x)
    return theta * 65536 / (2 * math.pi), (16384 * math.cos(theta), -16384 * math.sin(theta))


def angle_error(angle_word, reference):
    diff = (angle_word - reference) % 65536
    return min(diff, 65536 - diff)
