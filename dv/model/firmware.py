# ============================================================================
# firmware.py : frame configuration through APB registers and tables
# ============================================================================

import math
import os
import re
from dataclasses import dataclass
from pathlib import Path

import numpy as np

from .bittrue import ffit, ls, ml, tfit
from .bittrue.chain import noise_scale_word, stream_list
from .frame import FIT_LINEAR, FIT_ML

REPO = Path(__file__).resolve().parents[2]
HEADER = REPO / "sw" / "mrx_regs.h"

# A run against another tree's RTL (MRX_RTL) takes that tree's register header
if os.environ.get("MRX_RTL") and (Path(os.environ["MRX_RTL"]).parent / "sw" / "mrx_regs.h").exists():
    HEADER = Path(os.environ["MRX_RTL"]).parent / "sw" / "mrx_regs.h"


# ----------------------------------------------------------------------------
# Register map from the software header
# ----------------------------------------------------------------------------
class RegisterMap:
    def __init__(self, path=HEADER):
        self.values = {}
        pattern = re.compile(r"#define\s+MRX_(\w+)\s+(0x[0-9A-Fa-f]+|\d+)u\b")
        for line in Path(path).read_text().splitlines():
            match = pattern.match(line.strip())
            if match:
                self.values[match.group(1)] = int(match.group(2), 0)
        if "COMMIT" not in self.values or "FRAME_FFT" not in self.values:
            raise ValueError(f"{path} does not hold the register map")

    def __getitem__(self, name):
        return self.values[name]

    def field(self, register, name, value):
        shift = self.values[f"{register}_{name}_SHIFT"]
        mask = self.values[f"{register}_{name}_MASK"]
        return (int(value) << shift) & mask

    def get(self, register, name, word):
        shift = self.values[f"{register}_{name}_SHIFT"]
        mask = self.values[f"{register}_{name}_MASK"]
        return (word & mask) >> shift

    @staticmethod
    def table(bank, table_id, index):
        return 0x800000 + 0x400000 * bank + 0x10000 * table_id + 4 * index

    @staticmethod
    def event_count(index):
        return 0x100 + 4 * index

    @staticmethod
    def gate_count(index):
        return 0x180 + 4 * index

    @staticmethod
    def unit_cfg(unit, index):
        return 0x1000 + 0x100 * unit + 4 * index

    @staticmethod
    def unit_sts(unit, index):
        return 0x1000 + 0x100 * unit + 0x80 + 4 * index


TBL = {
    "SCHED": 0x00,
    "SYNC_SEQ": 0x04,
    "CLUSTER": 0x10,
    "PATTERN": 0x11,
    "PILOT_SEQ": 0x12,
    "TFIT_WEIGHT": 0x1C,
    "TFIT_SHAPE": 0x1D,
    "TFIT_SCALE": 0x1E,
    "TFIT_RECIP": 0x1F,
    "FFIT_WEIGHT": 0x24,
    "FFIT_MASK": 0x25,
    "ML_TAPS": 0x26,
}


def signed_word(value, width):
    return int(value) & ((1 << width) - 1)


# ----------------------------------------------------------------------------
# FFT output scale
# ----------------------------------------------------------------------------
FULL_SCALE = 32768
AGC_BACKOFF_DB = 12
BIN_RMS_TARGET = 8192


def fft_shift_rule(fft_log2, occupied, backoff_db=AGC_BACKOFF_DB):
    """Smallest FFT_SHIFT that keeps the rms of the occupied output bins at
    or below BIN_RMS_TARGET, for an input held backoff_db below full scale.
    The input power lands in the occupied subcarriers only, so the bin rms is
    N * level / sqrt(occupied) before the shift."""
    level = FULL_SCALE * 10 ** (-backoff_db / 20)
    ratio = (1 << fft_log2) * level / (BIN_RMS_TARGET * math.sqrt(max(1, occupied)))
    return min(15, max(0, math.ceil(math.log2(ratio))))


def occupied_subcarriers(layout):
    return int(np.count_nonzero(layout.allocated)) * layout.cluster_size


def frame_fft_shift(frame, backoff_db=AGC_BACKOFF_DB):
    """FFT_SHIFT of a frame by the rule, unless the frame carries its own."""
    if "fft_shift" in frame.extra:
        return frame.extra["fft_shift"]
    return fft_shift_rule(frame.fft_log2, occupied_subcarriers(frame.layout), backoff_db)


# ----------------------------------------------------------------------------
# Table contents
# ----------------------------------------------------------------------------
def schedule_words(frame, regs):
    words = {}
    for index, symbol in enumerate(frame.symbols):
        word = regs.field("SCHED", "KIND", symbol.kind)
        word |= regs.field("SCHED", "PRE_LAYER", symbol.pre_layer)
        word |= regs.field("SCHED", "BURST_START", symbol.burst_start)
        word |= regs.field("SCHED", "BURST_END", symbol.burst_end)
        word |= regs.field("SCHED", "USER", symbol.user)
        word |= regs.field("SCHED", "MOD0", symbol.mod[0])
        word |= regs.field("SCHED", "MOD1", symbol.mod[1] if len(symbol.mod) > 1 else 0)
        word |= regs.field("SCHED", "REPORT", symbol.report)
        words[index] = word
    return words


def cluster_words(layout):
    return {c: int(bool(layout.allocated[c])) for c in range(layout.num_clusters)}


def pattern_words(layout):
    """One entry per row and position (index 32r + i). Rows at or above P
    repeat row r mod P so the layout check and the stream list see the same
    streams. Positions at or above S take the layout's unvisited types, or
    data without them."""
    size = layout.cluster_size
    words = {}
    for row in range(4):
        source = layout.pattern[row % layout.period]
        for position in range(32):
            if position < size:
                kind = int(source[position]) & 3
            elif layout.unvisited is not None:
                kind = int(layout.unvisited[row, position - size]) & 3
            else:
                kind = 0
            words[32 * row + position] = kind
    return words


def pilot_seq_words(layout, fft_size, num_layer):
    """Rows 0 to P - 1 only, because a symbol's row is BURST_SYM mod P and
    the rows above are never read (datasheet section 10.5.4)."""
    words = {}
    for row in range(layout.period):
        source = row
        for layer in range(num_layer):
            for w in range(fft_size // 8):
                word = 0
                for j in range(8):
                    word |= (int(layout.pilot_seq[source, layer, 8 * w + j]) & 7) << (3 * j)
                words[1024 * row + 512 * layer + w] = word
    return words


def tfit_tables(frame):
    """TFIT_WEIGHT, TFIT_SHAPE, TFIT_SCALE and TFIT_RECIP of one frame."""
    layout = frame.layout
    period = layout.period
    streams = stream_list(layout)
    recip = tfit.recip_table()

    # classes: every (layer, rot) that a stream can show
    classes = sorted(
        {(layer, tfit.rot_mask(layout, layer, position, row)) for position, layer in streams for row in range(period)}
    )
    pairs = [(la, lb) for la in range(frame.lookahead + 1) for lb in range(frame.lookback + 1)]
    if len(classes) * len(pairs) > 256:
        raise ValueError("more than 256 shapes")

    weights = {}
    shape_table = {}
    scale = {}
    for class_index, (layer, rot) in enumerate(classes):
        shape_table[128 + layer * 16 + rot] = class_index
    for pair_index, (la, lb) in enumerate(pairs):
        base = pair_index * len(classes)
        shape_table[la * 16 + lb] = base
        for class_index, (layer, rot) in enumerate(classes):
            shape = base + class_index
            if frame.fit_mode == FIT_LINEAR:
                slope = np.zeros(14, dtype=np.int64)
                intercept = tfit.linear_weights(la, lb, rot, period, recip)
                count = 0
            else:
                slope, intercept, count = tfit.shape_weights(la, lb, rot, period)
            for i in range(14):
                weights[shape * 32 + 2 * i] = signed_word(slope[i], 24)
                weights[shape * 32 + 2 * i + 1] = signed_word(intercept[i], 24)
            scale[shape] = noise_scale_word(layout.boost[layer], count)
    return {
        "TFIT_WEIGHT": weights,
        "TFIT_SHAPE": shape_table,
        "TFIT_SCALE": scale,
        "TFIT_RECIP": dict(recip),
    }


def present_masks(frame):
    """Present-stream masks per layer over every row and clipped window."""
    layout = frame.layout
    streams = stream_list(layout)
    masks = {0: {0}, 1: {0}}
    for row in range(layout.period):
        for la in range(frame.lookahead + 1):
            for lb in range(frame.lookback + 1):
                for layer in range(2):
                    mask = 0
                    for number, (position, stream_layer) in enumerate(streams):
                        if stream_layer != layer:
                            continue
                        rot = tfit.rot_mask(layout, layer, position, row)
                        if tfit.shape_terms(la, lb, rot, layout.period):
                            mask |= 1 << number
                    masks[layer].add(mask)
    return masks


def ffit_tables(frame):
    """FFIT_WEIGHT and FFIT_MASK: one set per reachable (layer, mask). A used
    layer keeps mask 0 invalid, so a cluster without streams is erased."""
    streams = stream_list(frame.layout)
    weights = {}
    mask_table = {}
    number = 0
    for layer, masks in present_masks(frame).items():
        for mask in sorted(masks):
            if mask == 0 and layer < frame.num_layer:
                continue
            members = [n for n in range(len(streams)) if mask >> n & 1]
            weight_a, weight_b = ffit.weight_set([streams[n][0] for n in members])
            for slot in range(8):
                weights[number * 16 + 2 * slot] = 0
                weights[number * 16 + 2 * slot + 1] = 0
            for n, wa, wb in zip(members, weight_a, weight_b):
                weights[number * 16 + 2 * n] = signed_word(wa, 32)
                weights[number * 16 + 2 * n + 1] = signed_word(wb, 32)
            mask_table[layer * 256 + mask] = 0x40 | number
            number += 1
    if number > 64:
        raise ValueError("more than 64 frequency weight sets")
    return {"FFIT_WEIGHT": weights, "FFIT_MASK": mask_table}


def sync_seq_words(sequence):
    """SYNC_SEQ entries: I in bits 3:0 and Q in bits 7:4, two's complement."""
    words = {}
    for index, value in enumerate(sequence):
        words[index] = (int(np.real(value)) & 0xF) | ((int(np.imag(value)) & 0xF) << 4)
    return words


# ----------------------------------------------------------------------------
# Acquisition
# ----------------------------------------------------------------------------
UNIT_FE = 0
UNIT_SYNC = 1


@dataclass
class SyncSetup:
    """Control words of the sync section's acquisition."""

    cp_window: int
    xc_start: int
    xc_window: int
    cp_shift: int = 8
    cp_metric_shift: int = 2
    xc_shift: int = 11
    ant_mask: int = 0xF
    cp_thresh: int = 0x8000
    xc_thresh: int = 1000
    frame_timeout: int = 1 << 20
    cp_symbols: int = 0

    def control(self, framing):
        return (
            int(framing)
            | (self.cp_shift & 0xF) << 4
            | (self.cp_metric_shift & 0xF) << 8
            | (self.xc_shift & 0xF) << 12
            | (self.ant_mask & 0xF) << 16
        )

    def words(self):
        return {
            1: (self.cp_window & 0xFFFFFF) | (self.cp_symbols & 0xF) << 24,
            2: self.cp_thresh & 0xFFFF,
            3: self.xc_start & 0xFFFFFF,
            4: self.xc_window & 0xFFFFFF,
            5: self.xc_thresh & 0xFFFF,
            6: self.frame_timeout & 0xFFFFFF,
        }


# ----------------------------------------------------------------------------
# Frame set
# ----------------------------------------------------------------------------
class FrameSetup:
    """Registers and table words that configure one frame in one bank."""

    def __init__(
        self, frame, bank, regs, fft_shift=None, llr_shift=4, noise_floor=1, frame_offset=0, sync=None, follow=False
    ):
        self.follow = follow
        self.frame = frame
        self.bank = bank
        self.regs = regs
        self.fft_shift = frame_fft_shift(frame) if fft_shift is None else fft_shift
        self.llr_shift = llr_shift
        self.noise_floor = noise_floor
        self.frame_offset = frame_offset
        self.sync = sync

    def tables(self):
        frame = self.frame
        layout = frame.layout
        tables = {
            "SCHED": schedule_words(frame, self.regs),
            "CLUSTER": cluster_words(layout),
            "PATTERN": pattern_words(layout),
            "PILOT_SEQ": pilot_seq_words(layout, frame.fft_size, frame.num_layer),
        }
        tables.update(tfit_tables(frame))
        tables.update(ffit_tables(frame))

        # ML smoothing filter
        if frame.fit_mode == FIT_ML:
            antennas = frame.extra.get("ml_antennas", 2 * frame.num_layer)
            tables["ML_TAPS"] = ml.table_words(frame, antennas, frame.num_layer)
        if self.sync is not None:
            tables["SYNC_SEQ"] = sync_seq_words(self.sync)
        return tables

    def registers(self):
        regs = self.regs
        frame = self.frame
        layout = frame.layout
        words = {}
        words[regs["FRAME_FFT"]] = (
            regs.field("FRAME_FFT", "FFT_LOG2", frame.fft_log2)
            | regs.field("FRAME_FFT", "GUARD", frame.guard)
            | regs.field("FRAME_FFT", "WIN_OFFSET", frame.win_offset)
        )
        words[regs["FRAME_CTRL"]] = (
            regs.field("FRAME_CTRL", "BANK", self.bank)
            | regs.field("FRAME_CTRL", "CONTINUE", int(self.follow))
            | regs.field("FRAME_CTRL", "NUM_SYMBOLS", len(frame.symbols))
        )
        words[regs["FRAME_CLUSTER"]] = (
            regs.field("FRAME_CLUSTER", "CLUSTER_SIZE", layout.cluster_size)
            | regs.field("FRAME_CLUSTER", "FIRST_SC", layout.first_sc)
            | regs.field("FRAME_CLUSTER", "NUM_CLUSTERS", layout.num_clusters)
        )
        words[regs["FRAME_FIT"]] = (
            regs.field("FRAME_FIT", "FIT_MODE", frame.fit_mode)
            | regs.field("FRAME_FIT", "LB", frame.lookback)
            | regs.field("FRAME_FIT", "LA", frame.lookahead)
            | regs.field("FRAME_FIT", "PERIOD", layout.period - 1)
            | regs.field("FRAME_FIT", "ML_M", frame.ml_m - 1)
        )
        words[regs["FRAME_SCALE"]] = regs.field("FRAME_SCALE", "FFT_SHIFT", self.fft_shift) | regs.field(
            "FRAME_SCALE", "LLR_SHIFT", self.llr_shift
        )
        words[regs["FRAME_RBOOST"]] = regs.field("FRAME_RBOOST", "RBOOST0", ls.rboost_word(layout.boost[0])) | regs.field(
            "FRAME_RBOOST", "RBOOST1", ls.rboost_word(layout.boost[1])
        )
        words[regs["FRAME_NOISE"]] = regs.field("FRAME_NOISE", "NOISE_FLOOR", self.noise_floor)
        sync_length = 0 if self.sync is None else len(self.sync)
        words[regs["FRAME_SYNC"]] = regs.field("FRAME_SYNC", "FRAME_OFFSET", self.frame_offset & 0xFFFF) | regs.field(
            "FRAME_SYNC", "SEQ_LEN", sync_length
        )
        return words

    def writes(self):
        """Every (address, word) in the order firmware issues them: tables,
        then the shadow registers. The commit follows separately."""
        out = []
        for name, words in self.tables().items():
            for index in sorted(words):
                out.append((self.regs.table(self.bank, TBL[name], index), words[index]))
        out += sorted(self.registers().items())
        return out


# ----------------------------------------------------------------------------
# APB driver
# ----------------------------------------------------------------------------
class Firmware:
    """Programs the block through an APB master only."""

    def __init__(self, apb, regs=None):
        self.apb = apb
        self.regs = regs or RegisterMap()

    async def write(self, address, word, error_expected=False):
        await self.apb.write(int(address), int(word) & 0xFFFFFFFF, error_expected=error_expected)

    async def read(self, address, error_expected=False):
        value = await self.apb.read(int(address), error_expected=error_expected)
        return int.from_bytes(value, "little") if isinstance(value, (bytes, bytearray)) else int(value)

    async def load(self, setup):
        for address, word in setup.writes():
            await self.write(address, word)

    async def commit(self):
        await self.write(self.regs["COMMIT"], 1)

    async def configure_sync(self, setup):
        """Search words first, then FRAMING_EN, which starts the search."""
        for index, word in sorted(setup.words().items()):
            await self.write(self.regs.unit_cfg(UNIT_SYNC, index), word)
        await self.write(self.regs.unit_cfg(UNIT_SYNC, 0), setup.control(True))

    async def unit_status(self, unit, index):
        return await self.read(self.regs.unit_sts(unit, index))

    async def enable_framing(self, continue_on_loss=False):
        word = self.regs.field("CONTROL", "FRAME_EN", 1) | self.regs.field("CONTROL", "LOST_CONTINUE", continue_on_loss)
        await self.write(self.regs["CONTROL"], word)

    async def event_status(self):
        return await self.read(self.regs["EVENT_STATUS"])

    async def event_count(self, index):
        return await self.read(self.regs.event_count(index))

    async def gate_count(self, index):
        return await self.read(self.regs.gate_count(index))
