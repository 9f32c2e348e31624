# ============================================================================
# tfit.py : bit-true time fit, weights and noise estimate
# ============================================================================

import numpy as np

from .arith import round_half_away, round_up, saturate

WEIGHT_ONE = 1 << 18


# ----------------------------------------------------------------------------
# Shapes and weights
# ----------------------------------------------------------------------------
def rot_mask(layout, layer, position, row):
    kind = 2 + layer
    mask = 0
    for k in range(4):
        if layout.pattern[(row + k) % layout.period, position] == kind:
            mask |= 1 << k
    return mask


def shape_terms(la, lb, rot, period):
    """Term indices and times of the pilots of a window shape."""
    terms = []
    for i in range(lb + la + 1):
        t = i - lb
        if rot >> (t % period) & 1:
            terms.append((i, t))
    return terms


def shape_weights(la, lb, rot, period):
    """Quantized slope and intercept weights (14 terms each) of one shape."""
    slope = np.zeros(14, dtype=np.int64)
    intercept = np.zeros(14, dtype=np.int64)
    terms = shape_terms(la, lb, rot, period)
    if len(terms) == 1:
        intercept[terms[0][0]] = WEIGHT_ONE
    elif len(terms) >= 2:
        times = np.array([t for _, t in terms], dtype=float)
        design = np.stack([times, np.ones_like(times)], axis=1)
        weights = np.linalg.inv(design.T @ design) @ design.T
        for column, (i, _) in enumerate(terms):
            slope[i] = round_half_away(weights[0, column] * WEIGHT_ONE)
            intercept[i] = round_half_away(weights[1, column] * WEIGHT_ONE)
    return slope, intercept, len(terms)


# ----------------------------------------------------------------------------
# Fit arithmetic
# ----------------------------------------------------------------------------
def fit_stream(pilots, slope, intercept, lb):
    """pilots: {term i: (I, Q)}. Returns the value v and the unscaled residual R.
    The residual sums use the pilots relative to the first window pilot."""
    first = pilots[min(pilots)]
    sum_a = [0, 0]
    sum_b = [0, 0]
    sum_wa = 0
    sum_wb = 0
    sp = [0, 0]
    stp = [0, 0]
    sq = 0
    for i, (pi, pq) in pilots.items():
        t = i - lb
        sum_wa += int(slope[i])
        sum_wb += int(intercept[i])
        for axis, p in enumerate((pi, pq)):
            q = p - first[axis]
            sum_a[axis] += int(slope[i]) * p
            sum_b[axis] += int(intercept[i]) * p
            sp[axis] += q
            stp[axis] += t * q
            sq += q * q
    value = tuple(int(saturate(round_up(b, 18), 16)) for b in sum_b)
    a6 = [int(saturate(round_up(sum_a[axis] - first[axis] * sum_wa, 12), 24)) for axis in range(2)]
    b6 = [int(saturate(round_up(sum_b[axis] - first[axis] * sum_wb, 12), 24)) for axis in range(2)]
    x = a6[0] * stp[0] + a6[1] * stp[1] + b6[0] * sp[0] + b6[1] * sp[1]
    residual = max(0, min(sq * 64 - x, (1 << 42) - 1))
    return value, residual


def scaled_residual(residual, scale):
    return min(int(round_up(residual * scale, 14)), (1 << 46) - 1)


def noise_estimate(scaled, recip):
    """Cluster noise from the scaled residuals of its n >= 3 streams, the
    sum clamped after every addition."""
    if not scaled:
        return None
    total = 0
    for value in scaled:
        total = min(total + value, (1 << 43) - 1)
    return min(int(round_up(total * recip[32 + len(scaled) - 1], 24)), (1 << 32) - 1)


def recip_table():
    table = {}
    for d in range(1, 15):
        table[d] = int(round_half_away(WEIGHT_ONE / d))
    for k in range(1, 33):
        table[32 + k - 1] = int(round_half_away(WEIGHT_ONE / k))
    return table


def linear_weights(la, lb, rot, period, recip):
    """FIT_MODE 1 intercept weights: nearest pilots at or before and after m."""
    intercept = np.zeros(14, dtype=np.int64)
    terms = [i for i, _ in shape_terms(la, lb, rot, period)]
    before = [i for i in terms if i <= lb]
    after = [i for i in terms if i > lb]
    if before and after:
        i1, i2 = before[-1], after[0]
        f = (lb - i1) * recip[i2 - i1]
        intercept[i1] = WEIGHT_ONE - f
        intercept[i2] = f
    elif before:
        intercept[before[-1]] = WEIGHT_ONE
    elif after:
        intercept[after[0]] = WEIGHT_ONE
    return intercept
