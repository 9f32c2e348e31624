# ============================================================================
# ls.py : bit-true raw pilot estimate and CPE sums
# ============================================================================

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


def cpe_sums(pairs):
    """X and Y of the CPE from the summed (raw, fit) pairs, each term
    rounded to nearest."""
    x = 0
    y = 0
    for (ri, rq), (fi, fq) in pairs:
        x += (ri * fi + rq * fq + 128) >> 8
        y += (rq * fi - ri * fq + 128) >> 8
    return x, y


def cpe_reference(x, y):
    """Angle (2^16 per turn) and phasor the CORDIC approximates within 4 LSB.
    The section gives a tolerance rather than the CORDIC's exact arithmetic."""
    if x == 0 and y == 0:
        return 0, (16384, 0)
    angle = int(np.floor(np.arctan2(y, x) * 65536 / (2 * np.pi) + 0.5)) & 0xFFFF
    radians = angle * 2 * np.pi / 65536
    return angle, (int(np.round(16384 * np.cos(radians))), int(np.round(-16384 * np.sin(radians))))
