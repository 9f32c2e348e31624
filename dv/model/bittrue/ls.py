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


def cpe_terms(raw, fit):
    """x, y, p, e and q of one beat. Every shift rounds to nearest, and q
    is the exact square of u = x - p."""
    (ri, rq), (fi, fq) = raw, fit
    di = ri - fi
    dq = rq - fq
    x = (ri * fi + rq * fq + 128) >> 8
    y = (rq * fi - ri * fq + 128) >> 8
    p = (fi * fi + fq * fq + 128) >> 8
    e = (di * di + dq * dq + 128) >> 8
    u = x - p
    q = u * u
    return x, y, p, e, q


def cpe_sums(pairs):
    """X and Y of the summed (raw, fit) pairs, each term rounded to nearest."""
    x = 0
    y = 0
    for raw, fit in pairs:
        terms = cpe_terms(raw, fit)
        x += terms[0]
        y += terms[1]
    return x, y


# ----------------------------------------------------------------------------
# Choice of sums
# ----------------------------------------------------------------------------
POWER_RATIO = 16
SIGNAL_RATIO = 8
PRECISION_SHIFT = 12
PRECISION_BEATS = 4


@dataclass
class CpeSums:
    x: int
    y: int
    every_antenna: bool
    lower_sums: tuple = (0, 0)
    lower_power: int = 0
    lower_error: int = 0
    lower_beats: int = 0
    highest_sums: tuple = (0, 0)
    highest_power: int = 0
    highest_spread: int = 0
    highest_beats: int = 0
    every_sums: tuple = (0, 0)
    alone_sums: tuple = (0, 0)
    alone_beats: int = 0
    empty_first: bool = False


def lower_take_part(lower_beats, lower_power, lower_error, highest_beats, highest_power):
    """P_L >= 8 * E_L and 16 * n_H * P_L >= n_L * P_H: the lower antennas
    carry signal and at least 1/16 of the fit power per beat of the
    highest antenna's first cluster."""
    carry = lower_power >= SIGNAL_RATIO * lower_error
    return carry and POWER_RATIO * highest_beats * lower_power >= lower_beats * highest_power


def highest_precise(highest_beats, highest_power, highest_spread):
    """n_H >= 4 and P_H * P_H >= 2^12 * Q_H: the highest antenna's sum alone
    is precise."""
    enough = highest_beats >= PRECISION_BEATS
    return enough and highest_power * highest_power >= (highest_spread << PRECISION_SHIFT)


def cpe_choice(antennas, stride):
    """CPE sums of one data symbol in FIT_MODE 0 or 1. antennas holds the
    (raw, fit) pairs of every active antenna in ascending order, in beat
    order, an antenna without a pilot in the row holding none. stride is
    the pilots per cluster of the row (t).

    A symbol whose first beat is empty has X = Y = 0, and one antenna sums
    every pair. Otherwise the choice is made at the highest antenna's t-th
    pair, or its last if that comes first: with both lower-antenna tests
    every antenna takes part through that pair. Without them the highest
    antenna stands alone through the first pair from there on whose running
    sums pass the precision test, or through its last pair. highest_* hold
    the running sums of the highest antenna at the forming pair, and
    every_sums and alone_sums the X and Y of both choices."""
    antennas = [list(pairs) for pairs in antennas]
    if not antennas[0]:
        return CpeSums(0, 0, True, empty_first=True)
    if len(antennas) == 1:
        return CpeSums(*cpe_sums(antennas[0]), True)
    lower = [pair for pairs in antennas[:-1] for pair in pairs]
    lower_terms = [cpe_terms(raw, fit) for raw, fit in lower]
    lower_sums = (sum(t[0] for t in lower_terms), sum(t[1] for t in lower_terms))
    lower_power = sum(t[2] for t in lower_terms)
    lower_error = sum(t[3] for t in lower_terms)

    # running sums of the highest antenna, (n_H, X_H, Y_H, P_H, Q_H)
    running = [(0, 0, 0, 0, 0)]
    for raw, fit in antennas[-1]:
        x, y, p, _, q = cpe_terms(raw, fit)
        count, sx, sy, sp, sq = running[-1]
        running.append((count + 1, sx + x, sy + y, sp + p, sq + q))
    first = running[min(stride, len(running) - 1)]
    every = lower_take_part(len(lower), lower_power, lower_error, first[0], first[3])
    alone = next((sums for sums in running[first[0] :] if highest_precise(sums[0], sums[3], sums[4])), running[-1])
    every_sums = (lower_sums[0] + first[1], lower_sums[1] + first[2])
    formed = first if every else alone
    return CpeSums(
        *(every_sums if every else alone[1:3]),
        every,
        lower_sums,
        lower_power,
        lower_error,
        len(lower),
        formed[1:3],
        formed[3],
        formed[4],
        formed[0],
        every_sums,
        alone[1:3],
        alone[0],
    )


def cpe_reference(x, y):
    """Angle (2^16 per turn) and phasor the CORDIC approximates within 4 LSB.
    The section gives a tolerance rather than the CORDIC's exact arithmetic."""
    if x == 0 and y == 0:
        return 0, (16384, 0)
    angle = int(np.floor(np.arctan2(y, x) * 65536 / (2 * np.pi) + 0.5)) & 0xFFFF
    radians = angle * 2 * np.pi / 65536
    return angle, (int(np.round(16384 * np.cos(radians))), int(np.round(-16384 * np.sin(radians))))
