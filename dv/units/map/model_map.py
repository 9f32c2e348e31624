# ============================================================================
# model_map.py : bit-true reference model of mrx_map
# ============================================================================

import numpy as np

# ----------------------------------------------------------------------------
# Descriptor
# ----------------------------------------------------------------------------
FIELDS = {
    "FRAME": (0, 8),
    "SYMBOL": (8, 8),
    "BANK": (16, 1),
    "FFT_LOG2": (17, 4),
    "GUARD": (21, 2),
    "WIN_OFFSET": (23, 11),
    "KIND": (34, 2),
    "PRE_LAYER": (36, 1),
    "BURST_START": (37, 1),
    "BURST_END": (38, 1),
    "BURST_SYM": (39, 8),
    "SEG_START": (47, 1),
    "USER": (48, 4),
    "MOD0": (52, 2),
    "MOD1": (54, 2),
    "FIT_MODE": (56, 2),
    "LB": (58, 4),
    "LA": (62, 3),
    "ANT_MASK": (65, 4),
    "REPORT": (69, 3),
    "STEP_ACC": (72, 4),
    "DROP": (76, 1),
    "CLUSTER_SIZE": (77, 6),
    "FIRST_SC": (83, 12),
    "NUM_CLUSTERS": (95, 10),
    "PERIOD": (105, 2),
    "RBOOST0": (107, 16),
    "RBOOST1": (123, 16),
    "FFT_SHIFT": (139, 4),
    "NOISE_FLOOR": (143, 24),
    "LLR_SHIFT": (167, 4),
    "ML_M": (171, 3),
    "FRAME_LAST": (174, 1),
}

KIND_SKIP = 0
KIND_DATA = 1
KIND_PREAMBLE = 2

RE_DATA = 0
RE_NULL = 1
RE_PILOT0 = 2
RE_PILOT1 = 3



def pack_desc(**fields):
    value = 0
    for name, field_value in fields.items():
        lsb, width = FIELDS[name]
        value |= (int(field_value) & ((1 << width) - 1)) << lsb
    return value


def desc_field(desc, name):
    lsb, width = FIELDS[name]
    return (desc >> lsb) & ((1 << width) - 1)


def with_drop(desc):
    return desc | (1 << FIELDS["DROP"][0])


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def pack_iq(i, q):
    return ((q & 0xFFFF) << 16) | (i & 0xFFFF)


def unpack_iq(word):
    return signed(word, 16), signed(word >> 16, 16)


# ----------------------------------------------------------------------------
# Arithmetic
# ----------------------------------------------------------------------------
def pattern_row(burst_sym, period_field):
    return burst_sym % (period_field + 1)


def row_pilots(pattern_row_types, size):
    return sum(1 for p in range(size) if pattern_row_types[p] >= RE_PILOT0)


# ----------------------------------------------------------------------------
# Tables
# ----------------------------------------------------------------------------
class Tables:
    """Both banks of CLUSTER, PATTERN and PILOT_SEQ as firmware sees them."""

    def __init__(self, fft_log2_max):
        nmax = 1 << fft_log2_max
        self.nmax = nmax
        self.cluster = np.zeros((2, 512), dtype=np.int64)
        self.pattern = np.zeros((2, 4, 32), dtype=np.int64)
        self.pilot_seq = np.zeros((2, 4, 2, nmax), dtype=np.int64)

    def cluster_words(self, bank):
        return [(c, int(self.cluster[bank, c])) for c in range(512)]

    def pattern_words(self, bank):
        return [(32 * row + position, int(self.pattern[bank, row, position])) for row in range(4) for position in range(32)]

    def pilot_seq_words(self, bank, num_layer):
        words = []
        for row in range(4):
            for layer in range(num_layer):
                for w in range(self.nmax // 8):
                    word = 0
                    for j in range(8):
                        word |= int(self.pilot_seq[bank, row, layer, 8 * w + j]) << (3 * j)
                    words.append((1024 * row + 512 * layer + w, word))
        return words


def layout_ok(pattern_bank, size, num_layer):
    """Rules R3, R4 and R7 over all four rows."""
    row_limit = min(4, size // 4)
    stream_limit = min(8, size // 2)
    streams = set()
    for row in range(4):
        count = 0
        for p in range(min(size, 32)):
            kind = int(pattern_bank[row, p])
            if kind >= RE_PILOT0:
                count += 1
                streams.add((p, kind - RE_PILOT0))
                if kind == RE_PILOT1 and num_layer == 1:
                    return False
        if count > row_limit:
            return False
    return len(streams) <= stream_limit


# ----------------------------------------------------------------------------
# Mapper
# ----------------------------------------------------------------------------
class MapModel:
    def __init__(self, num_ant, num_layer, fft_log2_max, slot_limit=None):
        self.num_ant = num_ant
        self.num_layer = num_layer
        self.nmax = 1 << fft_log2_max
        # Slot numbers are FFT_LOG2_MAX - 3 bits wide (datasheet 10.5.7)
        self.num_slots = 1 << (fft_log2_max - 3)
        self.slot_limit = self.num_slots if slot_limit is None else slot_limit
        self.rebuf_capacity = 8 * self.nmax
        self.rebuf_modulus = 16 * self.nmax
        self.hist_capacity = 4 * self.nmax
        self.reset()

    def reset(self):
        self.rebuf_wr = 0
        self.slots_used = 0
        self.next_slot = 0
        self.oldest_slot = 0
        self.slot_count = [0] * self.num_slots
        self.hist_used = 0
        self.hist_head = 0
        self.admitted = None
        self.dropped = None
        self.symbol = None
        self.rebuf = [dict() for _ in range(self.num_ant)]
        self.drops = 0

    def free(self):
        if self.slots_used:
            self.hist_used -= self.slot_count[self.oldest_slot]
            self.oldest_slot = (self.oldest_slot + 1) % self.num_slots
            self.slots_used -= 1

    def frame(self, desc, ant, marker, bins, tables, rd_ptr):
        """Beats to mrx_ls for one frame, and whether MAP_DROP pulsed."""
        if marker:
            return [("MARKER", ant, with_drop(desc))], False
        kind = desc_field(desc, "KIND")
        if kind not in (KIND_DATA, KIND_PREAMBLE):
            return [], False
        preamble = kind == KIND_PREAMBLE
        mask = desc_field(desc, "ANT_MASK")
        lowest = min(a for a in range(4) if mask >> a & 1) if mask else 3
        first = ant == lowest
        ident = (desc_field(desc, "FRAME"), desc_field(desc, "SYMBOL"))
        log2n = desc_field(desc, "FFT_LOG2")
        n = 1 << log2n
        size = desc_field(desc, "CLUSTER_SIZE")
        bank = desc_field(desc, "BANK")
        row = pattern_row(desc_field(desc, "BURST_SYM"), desc_field(desc, "PERIOD"))
        row_types = tables.pattern[bank, row]
        stride = size if preamble else row_pilots(row_types, size)
        bound = n if preamble else n // 4

        if first:
            used = (self.rebuf_wr - rd_ptr) % self.rebuf_modulus
            rebuf_ok = preamble or used + n <= self.rebuf_capacity
            hist_ok = self.slots_used < self.slot_limit and self.hist_used + bound <= self.hist_capacity
            if not (rebuf_ok and hist_ok):
                self.dropped = ident
                self.admitted = None
                self.drops += 1
                return [("MARKER", ant, with_drop(desc))], True
            self.symbol = {
                "rebuf_base": self.rebuf_wr,
                "hist_base": self.hist_head,
                "slot": self.next_slot,
                "bound": bound,
            }
            self.slot_count[self.next_slot] = bound
            self.hist_used += bound
            self.slots_used += 1
            self.next_slot = (self.next_slot + 1) % self.num_slots
            self.admitted = ident
            self.dropped = None
        elif self.admitted != ident:
            return [], False

        sym = self.symbol
        beats = [("START", ant, desc, int(first), sym["slot"], sym["hist_base"], stride)]
        first_sc = desc_field(desc, "FIRST_SC")
        num_clusters = desc_field(desc, "NUM_CLUSTERS")
        data_count = 0
        pilot_count = 0
        for cluster in range(min(num_clusters, 512)):
            if not tables.cluster[bank, cluster] & 1:
                continue
            for position in range(size):
                sc = first_sc + cluster * size + position
                k = (sc + n // 2) % n
                # REs leave unrotated whatever STEP_ACC holds (datasheet 10.5.5)
                value = int(bins[k])
                kind_re = RE_PILOT0 + desc_field(desc, "PRE_LAYER") if preamble else int(row_types[position])
                if kind_re == RE_DATA:
                    address = (sym["rebuf_base"] + data_count) % self.rebuf_capacity
                    self.rebuf[ant][address] = value
                    data_count += 1
                elif kind_re >= RE_PILOT0:
                    layer = kind_re - RE_PILOT0
                    seq = int(tables.pilot_seq[bank, row, layer, sc])
                    beats.append(("PILOT", ant, layer, seq, value))
                    pilot_count += 1
        beats.append(("END", ant, desc))
        if first:
            self.slot_count[sym["slot"]] = pilot_count
            self.hist_used += pilot_count - sym["bound"]
            self.hist_head = (self.hist_head + pilot_count) % self.hist_capacity
            if not preamble:
                self.rebuf_wr = (self.rebuf_wr + data_count) % self.rebuf_modulus
        return beats, False
