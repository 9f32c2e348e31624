# ============================================================================
# model_ffit.py : frequency fit reference model and firmware tables
# ============================================================================

import numpy as np

TBL_FFIT_WEIGHT = 0x24
TBL_FFIT_MASK = 0x25
WEIGHT_FRACTION = 24


def shift_round(value, shift):
    return (int(value) + (1 << (shift - 1))) >> shift


def sat(value, width):
    low = -(1 << (width - 1))
    high = (1 << (width - 1)) - 1
    return max(low, min(high, int(value)))


def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def layer_mask(present, layer1, layer):
    return present & (layer1 if layer else ~layer1) & 0xFF


def line_weights(positions):
    """Intercept and slope rows of the least-squares line through the positions."""
    if len(positions) == 0:
        return [], []
    if len(positions) == 1:
        return [1.0], [0.0]
    a_matrix = np.array([[1.0, x] for x in positions])
    pseudo = np.linalg.pinv(a_matrix)
    return list(pseudo[0]), list(pseudo[1])


def make_freq_tables(stream_positions, masks_by_layer, missing=()):
    """FFIT_WEIGHT and FFIT_MASK for the masks used by each layer.

    masks_by_layer: {layer: set of masks}. Masks listed in missing get no set.
    """
    weight_table, mask_table = {}, {}
    set_index = 0
    for layer, masks in masks_by_layer.items():
        for mask in sorted(masks):
            if (layer, mask) in missing:
                continue
            streams = [s for s in range(8) if mask >> s & 1]
            intercept, slope = line_weights([stream_positions[s] for s in streams])
            for s in range(8):
                wa = wb = 0
                if s in streams:
                    wa = int(np.round(intercept[streams.index(s)] * (1 << WEIGHT_FRACTION)))
                    wb = int(np.round(slope[streams.index(s)] * (1 << WEIGHT_FRACTION)))
                weight_table[set_index * 16 + 2 * s] = wa & 0xFFFFFFFF
                weight_table[set_index * 16 + 2 * s + 1] = wb & 0xFFFFFFFF
            mask_table[layer * 256 + mask] = 0x40 | set_index
            set_index += 1
    assert set_index <= 64
    return {TBL_FFIT_WEIGHT: weight_table, TBL_FFIT_MASK: mask_table}


class FreqFitModel:
    def __init__(self, tables, num_layer):
        self.tables = tables
        self.num_layer = num_layer

    def weight_set(self, layer, mask):
        entry = self.tables[TBL_FFIT_MASK].get(layer * 256 + mask, 0)
        if not entry & 0x40:
            return None
        number = entry & 0x3F
        weights = []
        for s in range(8):
            wa = to_signed(self.tables[TBL_FFIT_WEIGHT].get(number * 16 + 2 * s, 0), 32)
            wb = to_signed(self.tables[TBL_FFIT_WEIGHT].get(number * 16 + 2 * s + 1, 0), 32)
            weights.append((wa, wb))
        return weights

    def coefficients(self, weights, values, n_streams):
        """values[s]: complex int stream value. Returns (A8, B8) complex ints."""
        sums = [0, 0, 0, 0]
        for s in range(n_streams):
            wa, wb = weights[s]
            v = values[s]
            sums[0] += wa * int(v.real)
            sums[1] += wa * int(v.imag)
            sums[2] += wb * int(v.real)
            sums[3] += wb * int(v.imag)
        a8 = complex(sat(shift_round(sums[0], 16), 32), sat(shift_round(sums[1], 16), 32))
        b8 = complex(sat(shift_round(sums[2], 16), 32), sat(shift_round(sums[3], 16), 32))
        return a8, b8

    @staticmethod
    def evaluate(a8, b8, x):
        real = sat(shift_round(int(a8.real) + x * int(b8.real), 8), 16)
        imag = sat(shift_round(int(a8.imag) + x * int(b8.imag), 8), 16)
        return complex(real, imag)

    def erased(self, present, layer1):
        return any(self.weight_set(l, layer_mask(present, layer1, l)) is None for l in range(self.num_layer))


def lstsq_channel(positions, values, x):
    """Least-squares line through (positions, values) evaluated at x."""
    if len(positions) == 0:
        return 0j
    if len(positions) == 1:
        return complex(values[0])
    a_matrix = np.column_stack([np.ones(len(positions)), np.asarray(positions, dtype=float)])
    solution, _, _, _ = np.linalg.lstsq(a_matrix, np.asarray(values, dtype=complex), rcond=None)
    return complex(solution[0] + solution[1] * x)
