# ============================================================================
# ls.py : bit-true raw pilot estimate and CPE sums
# ============================================================================

from dataclasses import dataclass

import numpy as np

from .arith import round_away, saturate

PSK_C = (16384, 11585, 0, -11585, -16384, -11585, 0, 11585)
PSK_S = (0, 11585, 16384, 11585, 0, -11585, -16384, -11585)


def rboost_word(boost):
    """1/boost as unsigned 2.14."""
    return int(np.floor(16384 / boost + 0.5))


def raw_estimate(yi, yq, seq, rboost):
    c = PSK_C[seq & 7]
    s = PSK_S[seq & 7]
    ui = int(saturate(round_away(int(yi) * c + int(yq) * s, 14), 16))
    uq = int(saturate(round_away(int(yq) * c - int(yi) * s, 14), 16))
    ri = int(saturate(round_away(ui * rboost, 14), 16))
    rq = int(saturate(round_away(uq * rboost, 14), 16))
    return ri, rq


def summed_pairs(antennas):
    """(raw, fit) pairs that enter the CPE sums. antennas holds the pairs of
    every active antenna in ascending antenna order, each in beat order.
    Every pair of the lower antennas is summed, and only the first pair of
    the highest, unless it is the only antenna."""
    antennas = [list(pairs) for pairs in antennas]
    if len(antennas) == 1:
        return antennas[0]
    return [pair for pairs in antennas[:-1] for pair in pairs] + antennas[-1][:1]


def cpe_terms(raw, fit):
    """x, y, p and e of one beat, each rounded to nearest."""
    (ri, rq), (fi, fq) = raw, fit
    di = ri - fi
    dq = rq - fq
    x = (ri * fi + rq * fq + 128) >> 8
    y = (rq * fi - ri * fq + 128) >> 8
    p = (fi * fi + fq * fq + 128) >> 8
    e = (di * di + dq * dq + 128) >> 8
    return x, y, p, e


def cpe_sums(pairs):
    """X and Y of the CPE from the summed (raw, fit) pairs, each term
    rounded to nearest."""
    x = 0
    y = 0
    for raw, fit in pairs:
        terms = cpe_terms(raw, fit)
        x += terms[0]
        y += terms[1]
    return x, y


def power_sums(pairs):
    """Summed p and e and the count of the (raw, fit) pairs."""
    power = 0
    error = 0
    for raw, fit in pairs:
        terms = cpe_terms(raw, fit)
        power += terms[2]
        error += terms[3]
    return power, error, len(pairs)


# ----------------------------------------------------------------------------
# Early and late CPE
# ----------------------------------------------------------------------------
EARLY_ERROR_SCALE = 4096
EARLY_BIAS_SCALE = 64


@dataclass
class CpeDecision:
    x: int
    y: int
    lower_power: int
    lower_error: int
    lower_count: int
    highest_power: int
    early: bool
    early_sums: tuple = None
    late_sums: tuple = None
    power_test: bool = False


def power_test(lower_count, lower_power, lower_error):
    """First test of the early rule, in the unit's form
    floor(n_L * P_L / 4096) >= E_L and floor(P_L / 64) >= E_L."""
    noise_bound = lower_count * lower_power // EARLY_ERROR_SCALE >= lower_error
    bias_bound = lower_power // EARLY_BIAS_SCALE >= lower_error
    return noise_bound and bias_bound


def cpe_decision(antennas, previous=None):
    """CPE sums of one data symbol in FIT_MODE 0. antennas holds the (raw,
    fit) pairs of every active antenna in ascending order, an antenna
    without a pilot in the row holding none. previous is (P_L', P_H') of
    the latest earlier symbol with n_L > 0 when S and C hold, else None.
    One antenna sums every pair and reports early as False, since it has no
    decision."""
    antennas = [list(pairs) for pairs in antennas]
    highest = antennas[-1]
    highest_power = power_sums(highest)[0]
    if len(antennas) == 1:
        sums = cpe_sums(highest)
        return CpeDecision(*sums, 0, 0, 0, highest_power, False, sums, sums)
    lower = [pair for pairs in antennas[:-1] for pair in pairs]
    lower_power, lower_error, lower_count = power_sums(lower)
    passed = power_test(lower_count, lower_power, lower_error)
    early = passed
    if previous is not None:
        early = early or 2 * previous[0] >= previous[1]
    early_sums = cpe_sums(lower + highest[:1])
    late_sums = cpe_sums(lower + highest)
    chosen = early_sums if early else late_sums
    return CpeDecision(
        *chosen, lower_power, lower_error, lower_count, highest_power, early, early_sums, late_sums, passed
    )


# ----------------------------------------------------------------------------
# Previous-symbol registers
# ----------------------------------------------------------------------------
def retire(state, lower_count, lower_power, highest_power, same_burst):
    """P_L', P_H' and C after the last beat of a symbol, in the dict state
    (keys sums and chained). A symbol with n_L > 0 loads the sums and sets
    C, and any other keeps C only when it was admitted with S."""
    if lower_count > 0:
        state["sums"] = (lower_power, highest_power)
        state["chained"] = True
    else:
        state["chained"] = bool(state.get("chained")) and same_burst


def previous_sums(state, same_burst):
    """(P_L', P_H') for the second test, or None when S or C fails."""
    if same_burst and state.get("chained"):
        return state["sums"]
    return None


def cpe_reference(x, y):
    """Angle (2^16 per turn) and phasor the CORDIC approximates within 4 LSB.
    The section gives a tolerance rather than the CORDIC's exact arithmetic."""
    if x == 0 and y == 0:
        return 0, (16384, 0)
    angle = int(np.floor(np.arctan2(y, x) * 65536 / (2 * np.pi) + 0.5)) & 0xFFFF
    radians = angle * 2 * np.pi / 65536
    return angle, (int(np.round(16384 * np.cos(radians))), int(np.round(-16384 * np.sin(radians))))
