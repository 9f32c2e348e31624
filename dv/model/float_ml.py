# ============================================================================
# float_ml.py : floating-point ML smoothing of preamble estimates
# ============================================================================

import numpy as np

# ----------------------------------------------------------------------------
# Filter
# ----------------------------------------------------------------------------
# The filter is the square-root raised cosine of "Interpolation-Based Maximum
# Likelihood Channel Estimation Using OFDM Pilot Symbols", Section 4 (eq. 13),
# sampled at k/Q and scaled by 1/sqrt(Q). Its shifts by multiples of Q are
# orthonormal only while it is untruncated, and cut to 4Q + 1 taps it leaves
# an error of -18 dB on a flat channel at roll-off 0.25, so the taps are
# corrected as the datasheet gives.


LONGEST_HALF = 32


def branch_moments(q, half):
    """Moments held by the branch correction: five once every branch has at
    least five taps, three otherwise."""
    return 5 if 2 * half + 1 >= 5 * q else 3


def firmware_half(q):
    """K that firmware loads for Q. Past Q = 13 the longest K leaves some
    branch with four taps, which cannot hold five moments."""
    longest = min(3 * q, LONGEST_HALF)
    return longest if branch_moments(q, longest) == 5 else 2 * q


def srrc(k, q, rolloff):
    """W(k) of the reference document for integer or real k."""
    x = np.asarray(k, dtype=float) / q
    beta = float(rolloff)
    out = np.zeros_like(x)
    for i, t in np.ndenumerate(x):
        if t == 0:
            out[i] = 1 - beta + 4 * beta / np.pi
        elif beta > 0 and np.isclose(abs(t), 1 / (4 * beta)):
            out[i] = beta / np.sqrt(2) * (
                (1 + 2 / np.pi) * np.sin(np.pi / (4 * beta)) + (1 - 2 / np.pi) * np.cos(np.pi / (4 * beta))
            )
        else:
            numerator = np.sin(np.pi * (1 - beta) * t) + 4 * beta * t * np.cos(np.pi * (1 + beta) * t)
            out[i] = numerator / (np.pi * t * (1 - (4 * beta * t) ** 2))
    return out / np.sqrt(q)


def filter_taps(q, rolloff, half=None):
    """Taps w(-K) to w(K) of the datasheet's ML_TAPS design, with the
    firmware's K unless given. The sampled filter is corrected, branch by
    branch of the subcarriers d = r mod Q, by the smallest change in least
    squares that gives the branch a sum of 1/sqrt(Q) and zero moments of
    orders 1 to P - 1. A channel at the centre of the span then comes back
    exactly, and one within the served span with a small error."""
    half = firmware_half(q) if half is None else half
    count = branch_moments(q, half)
    offsets = np.arange(-half, half + 1)
    sampled = srrc(offsets, q, rolloff)
    taps = sampled.copy()
    for branch in range(q):
        members = np.flatnonzero(offsets % q == branch)
        moments = np.vander(offsets[members].astype(float), count, increasing=True).T
        target = np.zeros(count)
        target[0] = 1 / np.sqrt(q)
        excess = moments @ sampled[members] - target
        taps[members] = sampled[members] - moments.T @ np.linalg.solve(moments @ moments.T, excess)
    return taps


# ----------------------------------------------------------------------------
# Smoothing
# ----------------------------------------------------------------------------
def coefficient_range(positions, q, half):
    """Indices n of every coefficient whose filter reaches a position."""
    positions = np.asarray(positions)
    first = int(np.floor((positions.min() - half) / q))
    last = int(np.ceil((positions.max() + half) / q))
    return range(first, last + 1)


def projection_matrix(positions, q, taps, origin=0):
    """W[n, i] = W(k_i - origin - Q n) for the coefficients reached by the
    positions k_i. Positions missing from the list (gaps between allocated
    clusters) contribute no terms."""
    half = (len(taps) - 1) // 2
    relative = np.asarray(positions) - origin
    rows = []
    for n in coefficient_range(relative, q, half):
        offset = relative - q * n
        inside = np.abs(offset) <= half
        row = np.zeros(len(relative))
        row[inside] = taps[offset[inside] + half]
        if inside.any():
            rows.append(row)
    return np.array(rows)


def ramp(positions, shift, fft_size):
    """exp(j 2 pi k shift / N), the ramp that moves the delay span by -shift."""
    return np.exp(2j * np.pi * np.asarray(positions) * shift / fft_size)


def smooth(raw, positions, q, taps, shift=0.0, fft_size=1, origin=0):
    """ML estimate at the positions from raw estimates of M preambles.

    raw is (M, K) or (K,). The preambles are averaged, the ramp is applied,
    the result is projected on the reduced set c(n) (eq. 7 and 22), expanded
    back (eq. 8) and the ramp is removed."""
    raw = np.atleast_2d(np.asarray(raw, dtype=complex))
    mean = raw.mean(axis=0)
    phasor = ramp(positions, shift, fft_size)
    matrix = projection_matrix(positions, q, taps, origin)
    coefficients = matrix @ (mean * phasor)
    return (matrix.T @ coefficients) / phasor


def coefficients(raw, positions, q, taps, shift=0.0, fft_size=1, origin=0):
    raw = np.atleast_2d(np.asarray(raw, dtype=complex))
    phasor = ramp(positions, shift, fft_size)
    return projection_matrix(positions, q, taps, origin) @ (raw.mean(axis=0) * phasor)


# ----------------------------------------------------------------------------
# Noise prediction
# ----------------------------------------------------------------------------
def filter_energy(k, q, taps, origin=0):
    """Sum over n of W(k - origin - Qn)^2 (the reference document's eq. 19)
    for subcarriers whose every filter term is inside the band. It is
    computed from the taps alone, with no use of the smoothing above."""
    half = (len(taps) - 1) // 2
    out = []
    for position in np.atleast_1d(k):
        total = 0.0
        for offset in range(-half, half + 1):
            if (position - origin - offset) % q == 0:
                total += float(taps[offset + half]) ** 2
        out.append(total)
    return np.array(out)


def smoothing_gain(k, q, taps, origin=0):
    """Sum over j of g(k, j)^2 with g(k, j) = sum over n of w(k - Qn) w(j - Qn),
    the noise gain of projection and re-expansion for a full band. It equals
    filter_energy for exactly orthogonal taps, and also holds for the
    corrected taps, which are not."""
    half = (len(taps) - 1) // 2
    out = []
    for position in np.atleast_1d(k):
        relative = position - origin
        gains = {}
        for n in range(int(np.floor((relative - half) / q)), int(np.ceil((relative + half) / q)) + 1):
            d = relative - q * n
            if abs(d) > half:
                continue
            for e in range(-half, half + 1):
                j = q * n + e
                gains[j] = gains.get(j, 0.0) + float(taps[d + half]) * float(taps[e + half])
        out.append(sum(value**2 for value in gains.values()))
    return np.array(out)


def predicted_variance(raw_variance, k, q, taps, averaged=1, origin=0):
    """Expected |error|^2 of the smoothed estimate at centre subcarriers k
    for raw estimates of variance raw_variance, averaged over M preambles."""
    return raw_variance * float(np.mean(smoothing_gain(k, q, taps, origin))) / averaged


def centre_positions(positions, q, taps):
    """Positions at least 2K + 1 subcarriers from every gap or band edge, so
    every coefficient that reaches them saw a full band."""
    positions = np.asarray(sorted(positions))
    reach = len(taps)
    allocated = set(int(p) for p in positions)
    keep = []
    for position in positions:
        if all(position + d in allocated for d in range(-reach, reach + 1)):
            keep.append(int(position))
    return np.array(keep, dtype=np.int64)
