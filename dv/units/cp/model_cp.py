# ============================================================================
# model_cp.py : framing, descriptor and window reference model
# ============================================================================

import zlib
from dataclasses import dataclass, field

import numpy as np

# ----------------------------------------------------------------------------
# Descriptor fields (interface datasheet, section 4)
# ----------------------------------------------------------------------------
DESC = {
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
    "ANT_MASK": (68, 65),
    "REPORT": (71, 69),
    "STEP_ACC": (75, 72),
    "DROP": (76, 76),
    "FRAME_LAST": (174, 174),
    "RSVD": (175, 175),
}

KIND_SKIP, KIND_DATA, KIND_PREAMBLE = 0, 1, 2


def get_field(desc, name):
    hi, lo = DESC[name]
    return (desc >> lo) & ((1 << (hi - lo + 1)) - 1)


def set_field(desc, name, value):
    hi, lo = DESC[name]
    mask = ((1 << (hi - lo + 1)) - 1) << lo
    return (desc & ~mask) | ((value << lo) & mask)


def sched_entry(kind, pre_layer=0, burst_start=0, burst_end=0, user=0, mod0=0, mod1=0, report=0):
    return (
        kind
        | pre_layer << 2
        | burst_start << 3
        | burst_end << 4
        | user << 5
        | mod0 << 9
        | mod1 << 11
        | report << 13
    )


def sample(ant, index):
    """Test sample of an antenna at a global index (16-bit I/Q packed)."""
    return zlib.crc32(bytes([ant]) + (index & 0xFFFFFFFF).to_bytes(4, "little"))


def magnitude(word):
    iq = np.array([word & 0xFFFF, (word >> 16) & 0xFFFF], dtype=np.uint16).view(np.int16)
    return int(np.max(np.abs(iq.astype(np.int32))))


# ----------------------------------------------------------------------------
# Frames and symbols
# ----------------------------------------------------------------------------
@dataclass
class Frame:
    tmpl: int
    log2n: int
    guard: int
    offset: int
    sched: list
    cont: bool = False
    steps: dict = field(default_factory=dict)  # symbol -> step at its end
    masks: dict = field(default_factory=dict)  # symbol -> pm_ant_active

    @property
    def n(self):
        return 1 << self.log2n

    @property
    def g(self):
        return self.n >> (2 + self.guard)

    @property
    def num_symbols(self):
        return len(self.sched)

    def template(self):
        t = set_field(self.tmpl, "FFT_LOG2", self.log2n)
        t = set_field(t, "GUARD", self.guard)
        return set_field(t, "WIN_OFFSET", self.offset)


@dataclass
class Symbol:
    frame: int
    index: int
    start: int
    window: int
    n: int
    g: int
    step: int
    pm: int
    entry: int
    desc: int = 0


def timeline(frames, start, default_pm):
    """Symbols of a chain of frames joined by continue, from the first start index.

    Symbol j occupies [s_j, s_j+G+N), s_(j+1) = s_j+G+N+step_j, and its window
    is [s_j+G-off, s_j+G-off+N). A continued frame starts on the sample after
    the previous one.
    """
    symbols = []
    s = start
    pm = default_pm
    for fi, f in enumerate(frames):
        for j in range(f.num_symbols):
            pm = f.masks.get(j, pm)
            step = f.steps.get(j, 0)
            symbols.append(
                Symbol(fi, j, s, s + f.g - f.offset, f.n, f.g, step, pm, f.sched[j])
            )
            s += f.g + f.n + step
        if not f.cont:
            break
    return symbols, s


class DescModel:
    """Descriptor fields that mrx_cp fills at each symbol start."""

    def __init__(self):
        self.burst_sym = 0
        self.step_acc = 0
        self.prev_mask = 0
        self.step_seen = False
        self.burst_open = False

    def capture(self, frames, sym, step_prev, running):
        f = frames[sym.frame]
        e = sym.entry
        kind = e & 3
        burst_start = (e >> 3) & 1
        mask = sym.pm & running
        if step_prev:
            self.step_seen = True
        if burst_start:
            self.burst_sym = 0
            self.step_acc = 0
        else:
            self.burst_sym = (self.burst_sym + 1) & 0xFF
            self.step_acc = max(-8, min(7, self.step_acc + step_prev))
        d = f.template()
        d = set_field(d, "SYMBOL", sym.index)
        d = set_field(d, "KIND", kind)
        d = set_field(d, "PRE_LAYER", (e >> 2) & 1)
        d = set_field(d, "BURST_START", burst_start)
        d = set_field(d, "BURST_END", (e >> 4) & 1)
        d = set_field(d, "USER", (e >> 5) & 15)
        d = set_field(d, "MOD0", (e >> 9) & 3)
        d = set_field(d, "MOD1", (e >> 11) & 3)
        d = set_field(d, "REPORT", (e >> 13) & 7)
        d = set_field(d, "BURST_SYM", self.burst_sym)
        seg = burst_start or self.step_seen or mask != self.prev_mask
        d = set_field(d, "SEG_START", int(seg))
        d = set_field(d, "STEP_ACC", self.step_acc & 15)
        d = set_field(d, "ANT_MASK", mask)
        d = set_field(d, "DROP", 0)
        d = set_field(d, "FRAME_LAST", int(sym.index == f.num_symbols - 1))
        d = set_field(d, "RSVD", 0)
        if kind != KIND_SKIP:
            self.prev_mask = mask
            self.step_seen = False
        return d

    def burst_close(self, d):
        """Descriptor of the marker that a skip symbol sends when the symbol
        before it left its burst open (interface datasheet, section 10.3.3),
        or None. The marker leaves with DROP set and no windows."""
        if get_field(d, "KIND") != KIND_SKIP:
            self.burst_open = not (get_field(d, "BURST_END") or get_field(d, "FRAME_LAST"))
            return None
        if not self.burst_open:
            return None
        self.burst_open = False
        d = set_field(d, "BURST_START", 0)
        d = set_field(d, "BURST_END", 1)
        d = set_field(d, "ANT_MASK", 0)
        return set_field(d, "REPORT", 0)


def expected_items(frames, symbols, running, model=None, fresh=True):
    """Expected FFT link items, in order: (desc, [(ant, samples, peak), ...])."""
    model = model or DescModel()
    items = []
    step_prev = 0
    for k, sym in enumerate(symbols):
        if k > 0:
            step_prev = symbols[k - 1].step
        if fresh and k == 0:
            step_prev = 0
        d = model.capture(frames, sym, step_prev, running)
        sym.desc = d
        close = model.burst_close(d)
        if close is not None:
            items.append((close, []))
        if get_field(d, "KIND") == KIND_SKIP:
            continue
        windows = []
        mask = get_field(d, "ANT_MASK")
        for ant in range(4):
            if mask >> ant & 1:
                data = [sample(ant, sym.window + q) for q in range(sym.n)]
                windows.append((ant, data, max(magnitude(x) for x in data)))
        items.append((d, windows))
    return items, model
