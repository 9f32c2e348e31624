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
FIT_TIME, FIT_LINEAR, FIT_ML = 0, 1, 2
POWER_SCALE = 16
SIGNAL_SCALE = 8
PRECISION_SHIFT = 12
PRECISION_COUNT = 4


def beat_terms(fit, raw):
    """x, y, p, e and q of one beat that is not empty."""
    ri, rq = unpack_iq(raw)
    fi, fq = unpack_iq(fit)
    di, dq = ri - fi, rq - fq
    x = (ri * fi + rq * fq + 128) >> 8
    p = (fi * fi + fq * fq + 128) >> 8
    u = x - p
    return (x, (rq * fi - ri * fq + 128) >> 8, p, (di * di + dq * dq + 128) >> 8, u * u)


def symbol_beats(beats_by_ant, mask):
    """The tfit beats of a symbol in the order mrx_tfit sends them, as
    (ant, fit, raw, empty). An antenna without beats sends one empty beat."""
    sequence = []
    for ant in [a for a in range(4) if mask >> a & 1]:
        beats = beats_by_ant.get(ant, [])
        if not beats:
            sequence.append((ant, 0, 0, True))
        sequence += [(ant, fit, raw, False) for fit, raw in beats]
    return sequence


def _totals(terms):
    """X, Y, P, E, Q and the count of a list of terms."""
    return tuple(sum(t[i] for t in terms) for i in range(5)) + (len(terms),)


def cpe_symbol(beats_by_ant, mask, window, fit_mode=FIT_TIME):
    """The CPE rule for one admitted data symbol. window is t, the pilots per
    cluster of its row. Returns a dict with the sums (X, Y), the position of
    the forming beat in symbol_beats order, whether every antenna takes part
    (None where the rule makes no choice), the lower sums and the highest
    antenna's sums at the first test (X, Y, P, E, Q, n), the highest
    antenna's sums at the forming beat, and whether the CPE is forced to zero."""
    sequence = symbol_beats(beats_by_ant, mask)
    active = [a for a in range(4) if mask >> a & 1]
    result = {"form": len(sequence) - 1, "every": None, "lower": None, "high": None, "formed": None,
              "zero": fit_mode == FIT_LINEAR}
    if fit_mode != FIT_TIME or sequence[0][3]:
        # FIT_MODE 1 or 2, or an empty first beat: formed at once from nothing
        result.update(form=0, sums=(0, 0))
        return result
    if len(active) == 1:
        x, y = _totals([beat_terms(f, r) for _, f, r, empty in sequence if not empty])[:2]
        result["sums"] = (x, y)
        return result
    top = active[-1]
    lower = _totals([beat_terms(f, r) for a, f, r, empty in sequence if a != top and not empty])
    positions = [i for i, beat in enumerate(sequence) if beat[0] == top]
    terms = [beat_terms(sequence[i][1], sequence[i][2]) for i in positions if not sequence[i][3]]
    # the first test is made at the t-th beat, or at the last if it comes first or t is 0
    first = min(window, len(positions)) if window else len(positions)
    high = _totals(terms[:min(window, len(terms))])
    signal = lower[2] >= SIGNAL_SCALE * lower[3]
    every = signal and POWER_SCALE * high[5] * lower[2] >= lower[5] * high[2]
    result.update(every=every, lower=lower, high=high, signal=signal)
    if every:
        result.update(form=positions[first - 1], sums=(lower[0] + high[0], lower[1] + high[1]), formed=high)
        return result
    for beat in range(first, len(positions) + 1):
        sums = _totals(terms[:beat])
        precise = sums[5] >= PRECISION_COUNT and sums[2] * sums[2] >= (sums[4] << PRECISION_SHIFT)
        if precise or beat == len(positions):
            result.update(form=positions[beat - 1], sums=(sums[0], sums[1]), formed=sums)
            return result
    raise AssertionError("no forming beat")


def cpe_sums(beats_by_ant, mask, window, fit_mode=FIT_TIME):
    """X and Y of a symbol by the rule."""
    return cpe_symbol(beats_by_ant, mask, window, fit_mode)["sums"]


def cpe_reference(x, y, linear):
    """Float angle (2**16 per turn) and phasor of the sums, zero when forced."""
    if linear or (x == 0 and y == 0):
        return 0.0, (16384.0, 0.0)
    theta = math.atan2(y, x)
    return theta * 65536 / (2 * math.pi), (16384 * math.cos(theta), -16384 * math.sin(theta))


def angle_error(angle_word, reference):
    diff = (angle_word - reference) % 65536
    return min(diff, 65536 - diff)
