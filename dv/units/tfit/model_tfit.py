# ============================================================================
# model_tfit.py : time fit reference model and firmware tables
# ============================================================================

import numpy as np

# ----------------------------------------------------------------------------
# Descriptor
# ----------------------------------------------------------------------------
DESC_FIELDS = {
    "FRAME": (7, 0),
    "SYMBOL": (15, 8),
    "BANK": (16, 16),
    "FFT_LOG2": (20, 17),
    "GUARD": (22, 21),
    "WIN_OFFSET": (33, 23),
    "KIND": (35, 34),
    "PRE_LAYER": (36, 36),
    "BURST_START": (37, 37),
    "BURST_END": (38, 38),
    "BURST_SYM": (46, 39),
    "SEG_START": (47, 47),
    "USER": (51, 48),
    "MOD0": (53, 52),
    "MOD1": (55, 54),
    "FIT_MODE": (57, 56),
    "LB": (61, 58),
    "LA": (64, 62),
    "ANT_MASK": (68, 65),
    "REPORT": (71, 69),
    "STEP_ACC": (75, 72),
    "DROP": (76, 76),
    "CLUSTER_SIZE": (82, 77),
    "FIRST_SC": (94, 83),
    "NUM_CLUSTERS": (104, 95),
    "PERIOD": (106, 105),
    "RBOOST0": (122, 107),
    "RBOOST1": (138, 123),
    "FFT_SHIFT": (142, 139),
    "NOISE_FLOOR": (166, 143),
    "LLR_SHIFT": (170, 167),
    "ML_M": (173, 171),
    "FRAME_LAST": (174, 174),
}

KIND_SKIP, KIND_DATA, KIND_PREAMBLE = 0, 1, 2
FIT_TIME, FIT_LINEAR, FIT_ML = 0, 1, 2
RE_DATA, RE_NULL, RE_PILOT0, RE_PILOT1 = 0, 1, 2, 3

TBL_CLUSTER = 0x10
TBL_PATTERN = 0x11
TBL_TFIT_WEIGHT = 0x1C
TBL_TFIT_SHAPE = 0x1D
TBL_TFIT_SCALE = 0x1E
TBL_TFIT_RECIP = 0x1F


SNR_MAX = (1 << 32) - 1


def pack_desc(**fields):
    value = 0
    for name, field in fields.items():
        high, low = DESC_FIELDS[name]
        width = high - low + 1
        value |= (int(field) & ((1 << width) - 1)) << low
    return value


def desc_field(desc, name):
    high, low = DESC_FIELDS[name]
    return (desc >> low) & ((1 << (high - low + 1)) - 1)


# ----------------------------------------------------------------------------
# Fixed-point helpers
# ----------------------------------------------------------------------------
def shift_round(value, shift):
    """Right shift with ties toward plus infinity."""
    return (int(value) + (1 << (shift - 1))) >> shift


def sat(value, width):
    low = -(1 << (width - 1))
    high = (1 << (width - 1)) - 1
    return max(low, min(high, int(value)))


def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def pack_iq(i_part, q_part):
    return ((int(q_part) & 0xFFFF) << 16) | (int(i_part) & 0xFFFF)


def unpack_iq(word):
    return to_signed(word & 0xFFFF, 16), to_signed((word >> 16) & 0xFFFF, 16)


# ----------------------------------------------------------------------------
# Streams of a pattern
# ----------------------------------------------------------------------------
def derive_streams(pattern, size=32):
    """pattern[row][position] holds the RE type. Returns the stream list of
    the positions below the cluster size.

    streams: list of (position, layer), rows: list of 4-bit row masks,
    row_stream[row]: stream index of each pilot of the row, in position order.
    """
    streams, rows = [], []
    for position in range(size):
        for layer, kind in ((0, RE_PILOT0), (1, RE_PILOT1)):
            mask = 0
            for row in range(4):
                if pattern[row][position] == kind:
                    mask |= 1 << row
            if mask:
                streams.append((position, layer))
                rows.append(mask)
    row_stream = []
    for row in range(4):
        entries = []
        for position in range(size):
            kind = pattern[row][position]
            if kind in (RE_PILOT0, RE_PILOT1):
                entries.append(streams.index((position, kind - RE_PILOT0)))
        row_stream.append(entries)
    return streams, rows, row_stream


def rot_mask(row_mask, row_m, period):
    rot = 0
    for offset in range(4):
        if row_mask >> ((row_m + offset) % period) & 1:
            rot |= 1 << offset
    return rot


def pilot_times(rot, period, lb, la):
    return [t for t in range(-lb, la + 1) if rot >> (t % period) & 1]


# ----------------------------------------------------------------------------
# Firmware tables
# ----------------------------------------------------------------------------
def quantize_weight(value):
    return int(np.round(value * (1 << 18)))


def line_weights(times):
    """Rows of (A^T A)^-1 A^T for a line a*t + b, as (slope, intercept)."""
    if len(times) == 0:
        return [], []
    if len(times) == 1:
        return [0.0], [1.0]
    a_matrix = np.array([[t, 1.0] for t in times])
    pseudo = np.linalg.pinv(a_matrix)
    return list(pseudo[0]), list(pseudo[1])


def make_time_tables(pattern, period, lb_max, la_max, size=32):
    """Shape, weight, scale and reciprocal tables for one bank.

    Returns dict table_id -> {index: word} and the shape key map.
    """
    streams, rows, _ = derive_streams(pattern, size)
    classes = []
    for row_m in range(period):
        for stream, (position, layer) in enumerate(streams):
            key = (layer, rot_mask(rows[stream], row_m, period))
            if key not in classes:
                classes.append(key)
    class_count = len(classes)
    pairs = [(lb, la) for la in range(la_max + 1) for lb in range(lb_max + 1)]
    assert len(pairs) * class_count <= 256, "too many shapes for one bank"
    shape_table, weight_table, scale_table = {}, {}, {}
    for class_index, (layer, rot) in enumerate(classes):
        shape_table[128 + layer * 16 + rot] = class_index
    for pair_index, (lb, la) in enumerate(pairs):
        base = pair_index * class_count
        shape_table[la * 16 + lb] = base
        for class_index, (layer, rot) in enumerate(classes):
            shape = base + class_index
            times = pilot_times(rot, period, lb, la)
            slope, intercept = line_weights(times)
            for term in range(lb + la + 1):
                t = term - lb
                wa = wb = 0
                if t in times:
                    wa = quantize_weight(slope[times.index(t)])
                    wb = quantize_weight(intercept[times.index(t)])
                weight_table[shape * 32 + 2 * term] = wa & 0xFFFFFF
                weight_table[shape * 32 + 2 * term + 1] = wb & 0xFFFFFF
            count = len(times)
            scale_table[shape] = int(np.round((1 << 14) / (count - 2))) if count >= 3 else 0
    recip_table = {}
    for spacing in range(1, 15):
        recip_table[spacing] = int(np.round((1 << 18) / spacing))
    for count in range(1, 33):
        recip_table[32 + count - 1] = int(np.round((1 << 18) / count))
    return {
        TBL_TFIT_SHAPE: shape_table,
        TBL_TFIT_WEIGHT: weight_table,
        TBL_TFIT_SCALE: scale_table,
        TBL_TFIT_RECIP: recip_table,
    }


def pattern_table(pattern):
    return {row * 32 + position: pattern[row][position] for row in range(4) for position in range(32)}


# ----------------------------------------------------------------------------
# Segments and windows
# ----------------------------------------------------------------------------
def is_windowed(symbol):
    return (
        symbol["KIND"] == KIND_DATA
        and not symbol.get("DROP", 0)
        and symbol.get("FIT_MODE", 0) != FIT_ML
    )


def is_fitted(symbol):
    return symbol["KIND"] == KIND_DATA and not symbol.get("DROP", 0)


def segments(symbols):
    """Index of the segment of every windowed symbol, None elsewhere."""
    seg, current, previous_open = [], -1, False
    for index, symbol in enumerate(symbols):
        if not is_windowed(symbol):
            seg.append(None)
            previous_open = False
            continue
        if symbol.get("SEG_START", 0) or not previous_open:
            current += 1
        seg.append(current)
        previous_open = not (symbol.get("BURST_END", 0) or symbol.get("FRAME_LAST", 0))
    return seg


def window(symbols, index):
    """Clipped (lb, la) of symbol index."""
    seg = segments(symbols)
    if not is_windowed(symbols[index]):
        return 0, 0
    lb = 0
    while lb < symbols[index]["LB"] and index - lb - 1 >= 0 and seg[index - lb - 1] == seg[index]:
        lb += 1
    la = 0
    while la < symbols[index]["LA"] and index + la + 1 < len(symbols) and seg[index + la + 1] == seg[index]:
        la += 1
    return lb, la


def pattern_row(symbol):
    return symbol["BURST_SYM"] % (symbol["PERIOD"] + 1)


# ----------------------------------------------------------------------------
# Bit-true fit of one stream
# ----------------------------------------------------------------------------
def fit_stream(terms, lb):
    """terms: list of (term index, pilot complex int, wa, wb) with signed weights.

    The residual sums use pilots relative to the first pilot of the window.
    """
    a_i = a_q = b_i = b_q = 0
    sq = tp_i = tp_q = p_i = p_q = 0
    sum_wa = sum_wb = 0
    ref_i = ref_q = 0
    for number, (term, pilot, wa, wb) in enumerate(terms):
        pi, pq = int(pilot.real), int(pilot.imag)
        if number == 0:
            ref_i, ref_q = pi, pq
        ci, cq = pi - ref_i, pq - ref_q
        t = term - lb
        a_i += wa * pi
        a_q += wa * pq
        b_i += wb * pi
        b_q += wb * pq
        sum_wa += wa
        sum_wb += wb
        sq += ci * ci + cq * cq
        tp_i += t * ci
        tp_q += t * cq
        p_i += ci
        p_q += cq
    value = complex(sat(shift_round(b_i, 18), 16), sat(shift_round(b_q, 18), 16))
    a6 = (sat(shift_round(a_i - ref_i * sum_wa, 12), 24), sat(shift_round(a_q - ref_q * sum_wa, 12), 24))
    b6 = (sat(shift_round(b_i - ref_i * sum_wb, 12), 24), sat(shift_round(b_q - ref_q * sum_wb, 12), 24))
    cross = a6[0] * tp_i + a6[1] * tp_q + b6[0] * p_i + b6[1] * p_q
    residual = max(0, min(sq * 64 - cross, (1 << 42) - 1))
    return value, residual


def scaled_residual(residual, scale):
    return min(shift_round(residual * scale, 14), (1 << 46) - 1)


def noise_estimate(total, count, recip):
    return min(shift_round(total * recip, 24), (1 << 32) - 1)


# ----------------------------------------------------------------------------
# Least-squares reference
# ----------------------------------------------------------------------------
def lstsq_line(times, values):
    """Intercept at t = 0 and residual sum of squares, numpy.linalg.lstsq."""
    times = np.asarray(times, dtype=float)
    values = np.asarray(values, dtype=complex)
    if len(times) == 0:
        return 0j, 0.0
    if len(times) == 1:
        return complex(values[0]), 0.0
    a_matrix = np.column_stack([times, np.ones_like(times)])
    solution, _, _, _ = np.linalg.lstsq(a_matrix, values, rcond=None)
    fitted = a_matrix @ solution
    rss = float(np.sum(np.abs(values - fitted) ** 2))
    return complex(solution[1]), rss


def linear_value(times, values):
    """np.interp at t = 0, holding the end values."""
    if len(times) == 0:
        return 0j
    order = np.argsort(times)
    times = np.asarray(times, dtype=float)[order]
    values = np.asarray(values, dtype=complex)[order]
    before = [k for k in range(len(times)) if times[k] <= 0]
    after = [k for k in range(len(times)) if times[k] > 0]
    if before and after:
        kept = [before[-1], after[0]]
    else:
        kept = [before[-1]] if before else [after[0]]
    real = np.interp(0.0, times[kept], values[kept].real)
    imag = np.interp(0.0, times[kept], values[kept].imag)
    return complex(real, imag)


# ----------------------------------------------------------------------------
# Whole-symbol model
# ----------------------------------------------------------------------------
class TimeFitModel:
    """Bit-true and least-squares expectations for a symbol sequence.

    symbols: list of dicts of descriptor fields in arrival order.
    pilots[(symbol index, antenna)]: array [ordinal][row pilot k] of complex ints.
    """

    def __init__(self, pattern, tables, num_ant, clusters, size=32):
        self.pattern = pattern
        self.tables = tables
        self.num_ant = num_ant
        self.clusters = clusters
        self.streams, self.rows, self.row_stream = derive_streams(pattern, size)

    def weight(self, shape, term, select):
        word = self.tables[TBL_TFIT_WEIGHT].get(shape * 32 + 2 * term + select, 0)
        return to_signed(word, 24)

    def shape_of(self, stream, row_m, period, lb, la):
        layer = self.streams[stream][1]
        rot = rot_mask(self.rows[stream], row_m, period)
        base = self.tables[TBL_TFIT_SHAPE].get(la * 16 + lb, 0)
        klass = self.tables[TBL_TFIT_SHAPE].get(128 + layer * 16 + rot, 0)
        return (base + klass) & 0xFF

    def window_terms(self, symbols, pilots, index, ant, stream, lb, la):
        """Window pilots of one stream: list of (term, pilot, ordinal-indexed array)."""
        terms = []
        for term in range(lb + la + 1):
            source = index - lb + term
            row = pattern_row(symbols[source])
            if stream in self.row_stream[row]:
                lane = self.row_stream[row].index(stream)
                terms.append((term, pilots[(source, ant)][:, lane]))
        return terms

    def expect(self, symbols, pilots, previous_noise=None, cluster_of=None):
        """Per fitted symbol: values, present mask, noise, ls beats, both models.

        previous_noise maps a cluster index to its last estimate and is updated,
        so it carries the estimates across calls as the unit does across frames."""
        results = {}
        last_noise = {} if previous_noise is None else previous_noise
        cluster_of = list(range(self.clusters)) if cluster_of is None else cluster_of
        for index, symbol in enumerate(symbols):
            if not is_fitted(symbol):
                continue
            mode = symbol.get("FIT_MODE", 0)
            lb, la = window(symbols, index)
            period = symbol["PERIOD"] + 1
            row_m = pattern_row(symbol)
            ants = [a for a in range(self.num_ant) if symbol["ANT_MASK"] >> a & 1]
            floor = symbol.get("NOISE_FLOOR", 0)
            n_streams = len(self.streams)
            values = {}
            lstsq_values = {}
            present = 0
            totals = [0] * self.clusters
            counts = [0] * self.clusters
            float_noise = [[] for _ in range(self.clusters)]
            beats = {}
            snr = []
            for ant in ants:
                beats[ant] = []
                signal = 0
                resid = 0
                resid_streams = 0
                partial = [0] * self.clusters
                for stream in range(n_streams):
                    if mode == FIT_ML:
                        terms = []
                    else:
                        terms = self.window_terms(symbols, pilots, index, ant, stream, lb, la)
                    if terms:
                        present |= 1 << stream
                    times = [term - lb for term, _ in terms]
                    shape = self.shape_of(stream, row_m, period, lb, la)
                    scale = self.tables[TBL_TFIT_SCALE].get(shape, 0)
                    for ordinal in range(self.clusters):
                        samples = [column[ordinal] for _, column in terms]
                        if mode == FIT_TIME:
                            weighted = [
                                (term, column[ordinal], self.weight(shape, term, 0), self.weight(shape, term, 1))
                                for term, column in terms
                            ]
                            value, residual = fit_stream(weighted, lb)
                            if not terms:
                                value = 0j
                            reference, rss = lstsq_line(times, samples)
                            if len(terms) >= 3:
                                partial[ordinal] = min(
                                    partial[ordinal] + scaled_residual(residual, scale), (1 << 43) - 1
                                )
                                resid += min(residual >> 6, SNR_MAX)
                                resid_streams += 1
                                counts[ordinal] += 1
                                float_noise[ordinal].append(rss / (len(terms) - 2))
                        elif mode == FIT_LINEAR:
                            value = self.linear_bittrue(terms, ordinal, lb, symbol)
                            reference = linear_value(times, samples) if terms else 0j
                        else:
                            value = 0j
                            reference = 0j
                        values[(ant, ordinal, stream)] = value
                        lstsq_values[(ant, ordinal, stream)] = reference
                        signal += int(value.real) ** 2 + int(value.imag) ** 2
                for ordinal in range(self.clusters):
                    totals[ordinal] = min(totals[ordinal] + partial[ordinal], (1 << 43) - 1)
                # Antenna SNR report, only with a residual
                if mode == FIT_TIME and resid_streams:
                    snr.append((ant, min(signal, SNR_MAX), min(resid, SNR_MAX)))
                if mode == FIT_TIME and self.row_stream[row_m]:
                    for ordinal in range(self.clusters):
                        for lane, stream in enumerate(self.row_stream[row_m]):
                            raw = pilots[(index, ant)][ordinal, lane]
                            beats[ant].append((values[(ant, ordinal, stream)], complex(raw)))
            noise = []
            reference_noise = []
            for ordinal in range(self.clusters):
                cluster = cluster_of[ordinal]
                if mode != FIT_TIME:
                    estimate = floor
                elif counts[ordinal]:
                    recip = self.tables[TBL_TFIT_RECIP].get(32 + counts[ordinal] - 1, 0)
                    estimate = noise_estimate(totals[ordinal], counts[ordinal], recip)
                    last_noise[cluster] = estimate
                else:
                    estimate = last_noise.get(cluster, floor)
                noise.append(estimate)
                reference_noise.append(float(np.mean(float_noise[ordinal])) if float_noise[ordinal] else None)
            results[index] = {
                "values": values,
                "lstsq": lstsq_values,
                "present": present if mode != FIT_ML else 0,
                "noise": noise,
                "noise_lstsq": reference_noise,
                "beats": beats,
                "mode": mode,
                "lb": lb,
                "la": la,
                "row": row_m,
                "snr": snr,
            }
        return results

    def linear_bittrue(self, terms, ordinal, lb, symbol):
        before = [(term, column) for term, column in terms if term <= lb]
        after = [(term, column) for term, column in terms if term > lb]
        if not terms:
            return 0j
        weights = []
        if before and after:
            i1, c1 = before[-1]
            i2, c2 = after[0]
            recip = self.tables[TBL_TFIT_RECIP].get(i2 - i1, 0)
            factor = ((lb - i1) * recip) & 0xFFFFF
            weights = [((1 << 18) - factor, c1[ordinal]), (factor, c2[ordinal])]
        elif before:
            weights = [(1 << 18, before[-1][1][ordinal])]
        else:
            weights = [(1 << 18, after[0][1][ordinal])]
        b_i = sum(w * int(p.real) for w, p in weights)
        b_q = sum(w * int(p.imag) for w, p in weights)
        return complex(sat(shift_round(b_i, 18), 16), sat(shift_round(b_q, 18), 16))
