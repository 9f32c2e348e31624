# ============================================================================
# test_fft.py : unit tests of mrx_fft
# ============================================================================

import os
import random
import re
import xml.etree.ElementTree as ElementTree
from collections import deque
from pathlib import Path

import cocotb
import numpy as np
import pytest
from cocotb.triggers import FallingEdge, RisingEdge

import mrx_bench
import model_fft

SEED = int(os.environ.get("MRX_SEED", "1"))
HERE = Path(__file__).resolve().parent

# ----------------------------------------------------------------------------
# Descriptor fields and limits
# ----------------------------------------------------------------------------
DESC_W = 176
DESC_FRAME = (0, 8)
DESC_SYMBOL = (8, 8)
DESC_FFT_LOG2 = (17, 4)
DESC_FFT_SHIFT = (139, 4)
EVENT_CLIP = 13
LOG2_MIN = 7
SQNR_BOUND_DB = 54.0
TINY_ERROR_BOUND = 1.5
TWIDDLE_LATENCY = 4
RELEASE_MARGIN = 4
SLOTS = 3
MAP_READ_LATENCY = 3


def set_field(value, field, content):
    low, width = field
    mask = ((1 << width) - 1) << low
    return (value & ~mask) | ((content & ((1 << width) - 1)) << low)


def get_field(value, field):
    low, width = field
    return (value >> low) & ((1 << width) - 1)


def stage_latency(stage):
    extra = TWIDDLE_LATENCY if stage % 2 == 0 and stage >= 2 else 0
    return (1 << stage) + 1 + extra


def bypass_wait(large_log2, small_log2):
    """Cycles the datasheet requires between a large frame's eof and a smaller sof."""
    return sum(stage_latency(stage) for stage in range(small_log2, large_log2))


def output_latency(log2_size):
    """Cycles from the eof beat to fft_map_valid, datasheet formula."""
    return (1 << log2_size) + log2_size + TWIDDLE_LATENCY * ((log2_size - 1) // 2) + 5


def first_write(log2_size):
    """Cycles from the accepted sof beat to the first output write, datasheet formula."""
    return (1 << log2_size) + log2_size + TWIDDLE_LATENCY * ((log2_size - 1) // 2) + 4


def pack(real, imag):
    return [((int(q) & 0xFFFF) << 16) | (int(i) & 0xFFFF) for i, q in zip(real, imag)]


def unpack(words):
    words = np.asarray(words, dtype=np.int64)
    real = words & 0xFFFF
    imag = (words >> 16) & 0xFFFF
    real = np.where(real >= 0x8000, real - 0x10000, real)
    imag = np.where(imag >= 0x8000, imag - 0x10000, imag)
    return real, imag


# ----------------------------------------------------------------------------
# Stimulus
# ----------------------------------------------------------------------------
def random_frame(rng, log2_size):
    size = 1 << log2_size
    return rng.integers(-32768, 32768, size), rng.integers(-32768, 32768, size)


def tone_frame(rng, log2_size, amplitude=29000.0):
    size = 1 << log2_size
    index = np.arange(size)
    bin_index = int(rng.integers(size))
    phase = float(rng.random()) * 2 * np.pi
    signal = np.round(amplitude * np.exp(1j * (2 * np.pi * bin_index * index / size + phase)))
    return signal.real.astype(np.int64), signal.imag.astype(np.int64)


def tiny_frame(rng, log2_size):
    size = 1 << log2_size
    return rng.integers(-3, 4, size), rng.integers(-3, 4, size)


def least_clean_shift(real, imag, log2_size):
    peak = model_fft.peak_of(real, imag)
    for shift in range(16):
        if not model_fft.transform((real, imag), log2_size, peak, shift)["clip"].any():
            return shift
    return 15


class Item:
    """One window or marker with its expected result."""

    def __init__(self, kind, desc, ant, log2_size=0, real=None, imag=None, gap=0, label=""):
        self.kind = kind
        self.desc = desc
        self.ant = ant
        self.log2_size = log2_size
        self.gap = gap
        self.label = label
        self.real = real
        self.imag = imag
        self.accept_cycle = None
        self.offer_cycle = None
        self.done_cycle = None
        self.eof_cycle = None
        self.valid_cycle = None
        self.slot = None
        if kind == "frame":
            self.peak = model_fft.peak_of(real, imag)
            self.words = pack(real, imag)
            self.expected = model_fft.transform(
                (real, imag), log2_size, self.peak, get_field(desc, DESC_FFT_SHIFT)
            )
        else:
            self.peak = 0
            self.words = [0]
            self.expected = None


# ----------------------------------------------------------------------------
# Bench
# ----------------------------------------------------------------------------
IDLE = {
    "cp_fft_valid": 0, "cp_fft_sof": 0, "cp_fft_eof": 0, "cp_fft_marker": 0, "cp_fft_ant": 0,
    "cp_fft_desc": 0, "cp_fft_peak": 0, "cp_fft_data": 0, "map_fft_ready": 0, "map_fft_done": 0,
    "map_fft_left": 0, "map_fft_rd_en": 0, "map_fft_rd_slot": 0, "map_fft_rd_addr": 0,
    "scan_enable": 0,
}


class Admission:
    """The admission rule of the datasheet, kept from the bench's own view of the link."""

    def __init__(self, log2_max):
        self.log2_max = log2_max
        self.reset()

    def reset(self):
        self.claim_slot = 0
        self.release_order = deque()
        self.claimed = [False] * SLOTS
        self.map_owned = [False] * SLOTS
        self.marker_queued = False
        self.in_frame = False
        self.clear_at = {}
        self.expected_ready = 0
        self.early = 0
        self.waits = 0

    def admissible(self, cycle, item, left):
        if self.in_frame:
            return False
        if item.kind == "marker":
            return not self.marker_queued
        log2_size = item.log2_size
        if not LOG2_MIN <= log2_size <= self.log2_max or cycle < self.clear_at.get(log2_size, 0):
            return False
        slot = self.claim_slot
        if self.claimed[slot]:
            return False
        if not self.map_owned[slot]:
            return True
        return self.admissible_soon(item, left)

    def admissible_soon(self, item, left):
        # only the slot that mrx_map reads now, the oldest it holds
        reading = self.release_order and self.release_order[0] == self.claim_slot
        return reading and left != 0 and left + RELEASE_MARGIN <= first_write(item.log2_size)

    def slot_state(self, item, left):
        slot = self.claim_slot
        if self.claimed[slot] or (self.map_owned[slot] and not self.admissible_soon(item, left)):
            return "wait"
        return "early" if self.map_owned[slot] else "free"

    def accept(self, item):
        if item.kind == "marker":
            self.marker_queued = True
            return None
        slot = self.claim_slot
        if self.map_owned[slot]:
            self.early += 1
        self.claimed[slot] = True
        self.claim_slot = (slot + 1) % SLOTS
        self.in_frame = True
        return slot

    def end_of_window(self, cycle, item):
        self.in_frame = False
        for small in range(LOG2_MIN, item.log2_size):
            earliest = cycle + bypass_wait(item.log2_size, small) + 1
            self.clear_at[small] = max(self.clear_at.get(small, 0), earliest)

    def take(self, item, slot):
        if item.kind == "marker":
            self.marker_queued = False
        else:
            self.claimed[slot] = False
            self.map_owned[slot] = True
            self.release_order.append(slot)

    def release(self, slot):
        assert self.release_order.popleft() == slot
        self.map_owned[slot] = False


class Bench:
    """Drives the window link and plays mrx_map on the output link, one loop per cycle.

    The map side takes up to two frames. It reads the older one either without
    gaps, reporting its remaining reads on map_fft_left, or with random gaps and
    map_fft_left at zero.
    """

    def __init__(self, dut, seed, map_delay=(0, 4), read_gap=0.0, done_delay=(0, 3), gapless=0.5,
                 take_pause=0.0):
        self.dut = dut
        self.check_data = True
        self.rng = random.Random(seed)
        self.log2_max = int(dut.FFT_LOG2_MAX.value)
        self.map_delay = map_delay
        self.read_gap = read_gap
        self.done_delay = done_delay
        self.gapless = gapless
        self.take_pause = take_pause
        self.pending = deque()
        self.queue = deque()
        self.held = deque()
        self.finished = []
        self.cycle = 0
        self.clip_events = 0
        self.errors = []
        self.ready_seen_in_reset = False
        self.hold_until = 0
        self.started = False
        self.rule = Admission(self.log2_max)
        self.accepts = []
        self.returning = deque()
        self.taken = []

    def add(self, item):
        self.pending.append(item)

    def frame_desc(self, log2_size, fft_shift, tag):
        desc = self.rng.getrandbits(DESC_W)
        desc = set_field(desc, DESC_FFT_LOG2, log2_size)
        desc = set_field(desc, DESC_FFT_SHIFT, fft_shift)
        desc = set_field(desc, DESC_FRAME, tag & 0xFF)
        desc = set_field(desc, DESC_SYMBOL, (tag >> 8) & 0xFF)
        return desc

    async def start(self, watchdog_cycles):
        await mrx_bench.start(self.dut, watchdog_cycles, idle=IDLE)
        assert int(self.dut.fft_cp_ready.value) == 0, "ready high in reset"
        self.started = True

    def idle_inputs(self):
        for name, value in IDLE.items():
            getattr(self.dut, name).value = value

    def new_hold(self, item):
        """Plan how the map side reads a frame it has taken."""
        item.gapless = self.rng.random() < self.gapless
        item.delay = self.rng.randint(*self.map_delay)
        item.read_order = list(range(1 << item.log2_size))
        if self.rng.random() < 0.5:
            self.rng.shuffle(item.read_order)
        item.read_next = 0
        item.read_data = {}
        item.done_wait = None

    async def run(self, reset_cycles=None):
        """Run until every item has been returned by the map side.

        reset_cycles maps a cycle number to a reset length; the bench then
        drops what was in flight, as the design does.
        """
        dut = self.dut
        in_state = "idle"
        current = None
        sample_index = 0
        gap = 0
        read_pipe = deque([None] * MAP_READ_LATENCY)
        reset_left = 0
        reset_cycles = dict(reset_cycles or {})

        while self.pending or self.queue or self.held or self.returning or in_state != "idle":
            await RisingEdge(dut.clk)
            self.cycle += 1

            # reset window
            if self.cycle in reset_cycles:
                reset_left = reset_cycles[self.cycle]
            if reset_left:
                reset_left -= 1
                dut.rst_n.value = 0
                self.idle_inputs()
                if current is not None and in_state != "idle":
                    current.label += " (cut by reset)"
                self.queue.clear()
                self.held.clear()
                self.returning.clear()
                self.rule.reset()
                in_state = "idle"
                current = None
                read_pipe = deque([None] * MAP_READ_LATENCY)
                await FallingEdge(dut.clk)
                if int(dut.fft_cp_ready.value):
                    self.ready_seen_in_reset = True
                continue
            dut.rst_n.value = 1

            # window link
            dut.cp_fft_valid.value = 0
            dut.cp_fft_sof.value = 0
            dut.cp_fft_eof.value = 0
            if in_state == "idle" and self.pending and self.cycle >= self.hold_until:
                if gap > 0:
                    gap -= 1
                else:
                    current = self.pending.popleft()
                    gap = current.gap
                    in_state = "offer"
                    current.offer_cycle = self.cycle
            if in_state == "offer":
                dut.cp_fft_valid.value = 1
                dut.cp_fft_sof.value = 1
                dut.cp_fft_eof.value = int(current.kind == "marker")
                dut.cp_fft_marker.value = int(current.kind == "marker")
                dut.cp_fft_ant.value = current.ant
                dut.cp_fft_desc.value = current.desc
                dut.cp_fft_peak.value = current.peak
                dut.cp_fft_data.value = current.words[0]
            elif in_state == "stream":
                dut.cp_fft_valid.value = 1
                dut.cp_fft_marker.value = 0
                dut.cp_fft_data.value = current.words[sample_index]
                dut.cp_fft_eof.value = int(sample_index == len(current.words) - 1)
                dut.cp_fft_desc.value = self.rng.getrandbits(DESC_W)
                dut.cp_fft_peak.value = self.rng.getrandbits(16)

            # map side: take, reads of the oldest held frame, release
            frames_held = sum(1 for entry in self.held if entry[0].kind == "frame")
            take_ready = frames_held < 2 and self.rng.random() >= self.take_pause
            dut.map_fft_ready.value = int(take_ready)
            dut.map_fft_done.value = 0
            dut.map_fft_rd_en.value = 0
            dut.map_fft_left.value = 0
            issued = None
            released = None
            oldest = self.held[0] if self.held else None
            if oldest is not None:
                item, slot = oldest
                if item.delay > 0:
                    item.delay -= 1
                elif item.read_next < len(item.read_order):
                    if item.gapless or self.rng.random() >= self.read_gap:
                        issued = (item, item.read_order[item.read_next])
                        if item.gapless:
                            dut.map_fft_left.value = len(item.read_order) - item.read_next
                        item.read_next += 1
                        dut.map_fft_rd_en.value = 1
                        dut.map_fft_rd_slot.value = slot
                        dut.map_fft_rd_addr.value = issued[1]
                        if item.gapless and item.read_next == len(item.read_order):
                            released = oldest
                    elif self.rng.random() < 0.3:
                        # a read of a slot the map side does not own is ignored
                        dut.map_fft_rd_slot.value = (slot + self.rng.randint(1, 2)) % SLOTS
                        dut.map_fft_rd_addr.value = self.rng.getrandbits(LOG2_MIN)
                else:
                    if item.done_wait is None:
                        item.done_wait = self.rng.randint(*self.done_delay)
                    if item.done_wait > 0:
                        item.done_wait -= 1
                    else:
                        released = oldest
                if released is not None:
                    dut.map_fft_done.value = 1
            read_pipe.append(issued)

            # sample settled values
            await FallingEdge(dut.clk)
            if int(dut.events.value) >> EVENT_CLIP & 1:
                self.clip_events += 1
            events = int(dut.events.value) & ~(1 << EVENT_CLIP)
            if events:
                self.errors.append(f"cycle {self.cycle}: unexpected events {events:#x}")

            completed = read_pipe.popleft()
            if completed is not None:
                completed[0].read_data[completed[1]] = int(dut.fft_map_rd_data.value)

            # admission rule: ready now follows from the previous cycle
            ready = int(dut.fft_cp_ready.value)
            if ready != self.rule.expected_ready:
                self.errors.append(f"cycle {self.cycle}: fft_cp_ready {ready}, admission rule gives "
                                   f"{self.rule.expected_ready}")
            offered = in_state == "offer"
            accepted = offered and ready
            left = int(dut.map_fft_left.value)
            admissible = offered and self.rule.admissible(self.cycle, current, left)
            if offered and current.kind == "frame" and not self.rule.in_frame:
                if self.rule.slot_state(current, left) == "wait":
                    self.rule.waits += 1
            self.rule.expected_ready = int(offered and not accepted and admissible)

            if accepted:
                current.accept_cycle = self.cycle
                self.accepts.append(current)
                current.slot = self.rule.accept(current)
                self.queue.append(current)
                if current.kind == "marker":
                    current.eof_cycle = self.cycle
                    in_state = "idle"
                else:
                    in_state = "stream"
                    sample_index = 1
            elif in_state == "stream":
                if sample_index == len(current.words) - 1:
                    current.eof_cycle = self.cycle
                    self.rule.end_of_window(self.cycle, current)
                    in_state = "idle"
                else:
                    sample_index += 1

            # a frame is checked once the data of its last read has arrived
            while self.returning and self.returning[0][0] <= self.cycle:
                _, item = self.returning.popleft()
                self.check_frame(item)
                self.finished.append(item)
            if released is not None:
                item, slot = self.held.popleft()
                item.done_cycle = self.cycle
                self.rule.release(slot)
                self.returning.append((self.cycle + MAP_READ_LATENCY, item))

            valid = int(dut.fft_map_valid.value)
            if valid:
                if not self.queue:
                    self.errors.append(f"cycle {self.cycle}: output with nothing in flight")
                    return
                head = self.queue[0]
                if head.valid_cycle is None:
                    head.valid_cycle = self.cycle
                    head.fields = self.capture()
                elif self.capture() != head.fields:
                    self.errors.append(f"cycle {self.cycle}: output link changed while held")
                if take_ready:
                    self.queue.popleft()
                    self.taken.append(head)
                    fields = head.fields
                    self.check_fields(head, fields)
                    self.rule.take(head, fields["slot"])
                    if head.kind == "marker":
                        head.done_cycle = self.cycle
                        self.finished.append(head)
                    else:
                        self.new_hold(head)
                        self.held.append((head, fields["slot"]))

    def capture(self):
        dut = self.dut
        return {
            "slot": int(dut.fft_map_slot.value),
            "ant": int(dut.fft_map_ant.value),
            "desc": int(dut.fft_map_desc.value),
            "marker": int(dut.fft_map_marker.value),
            "exp": int(dut.fft_map_exp.value),
        }

    def check_fields(self, item, fields):
        name = f"{item.label} ({item.kind}, N={1 << item.log2_size})"
        if fields["desc"] != item.desc:
            self.errors.append(f"{name}: descriptor differs, entries out of admission order")
        if fields["ant"] != item.ant:
            self.errors.append(f"{name}: antenna {fields['ant']} != {item.ant}")
        if fields["marker"] != int(item.kind == "marker"):
            self.errors.append(f"{name}: marker flag {fields['marker']}")
        if item.kind == "frame" and fields["slot"] != item.slot:
            self.errors.append(f"{name}: presented in slot {fields['slot']}, claimed slot {item.slot}")
        item.exp = fields["exp"]

    def check_frame(self, item):
        name = f"{item.label} ({item.kind}, N={1 << item.log2_size})"
        if not self.check_data:
            return
        expected = item.expected
        exponent = item.exp - 32 if item.exp >= 16 else item.exp
        if exponent != expected["exponent"]:
            self.errors.append(f"{name}: exponent {exponent} != {expected['exponent']}")
        size = 1 << item.log2_size
        words = [item.read_data.get(k, -1) for k in range(size)]
        real, imag = unpack(words)
        bad = np.flatnonzero((real != expected["out_i"]) | (imag != expected["out_q"]))
        if bad.size:
            k = int(bad[0])
            self.errors.append(
                f"{name}: {bad.size} bins differ from the model, first bin {k}: "
                f"({real[k]}, {imag[k]}) != ({expected['out_i'][k]}, {expected['out_q'][k]})"
            )
        item.result = real + 1j * imag


def numpy_reference(item):
    shift = get_field(item.desc, DESC_FFT_SHIFT)
    return np.fft.fft(item.real.astype(float) + 1j * item.imag.astype(float)) / 2.0**shift


def port_sqnr(item):
    reference = numpy_reference(item)
    error = item.result - reference
    return 10 * np.log10(np.sum(np.abs(reference) ** 2) / np.sum(np.abs(error) ** 2))


def expect_clean(bench):
    assert not bench.errors, "\n".join(bench.errors[:20])


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
def frame_items(bench, rng, sizes, first_tag=0, ant=None, gap=0, label="frame"):
    items = []
    for index, log2_size in enumerate(sizes):
        real, imag = random_frame(rng, log2_size)
        shift = least_clean_shift(real, imag, log2_size)
        tag = first_tag + index
        items.append(Item("frame", bench.frame_desc(log2_size, shift, tag), tag % 4 if ant is None else ant,
                          log2_size, real, imag, gap=gap, label=f"{label} {tag}"))
    return items


async def run_items(bench, items, watchdog_cycles):
    for item in items:
        bench.add(item)
    if not bench.started:
        await bench.start(watchdog_cycles)
    await bench.run()
    expect_clean(bench)
    assert [item.label for item in bench.taken] == [item.label for item in items]
    assert len(bench.finished) == len(items)


@cocotb.test()
async def test_fft_sizes(dut):
    """Every size with random, tone and tiny inputs, shuffled, against the model and NumPy."""
    bench = Bench(dut, SEED + 1, map_delay=(0, 6), read_gap=0.1)
    rng = np.random.default_rng(SEED + 1)
    items = []
    tag = 0
    for log2_size in range(LOG2_MIN, bench.log2_max + 1):
        for kind in ("random", "tone", "tiny"):
            real, imag = {"random": random_frame, "tone": tone_frame, "tiny": tiny_frame}[kind](rng, log2_size)
            shift = 0 if kind == "tiny" else least_clean_shift(real, imag, log2_size)
            tag += 1
            items.append(
                Item("frame", bench.frame_desc(log2_size, shift, tag), tag % 4, log2_size, real, imag,
                     gap=bench.rng.choice([0, 0, 1, 5]), label=f"{kind}")
            )
    bench.rng.shuffle(items)
    for item in items:
        bench.add(item)
    await bench.start(watchdog_cycles=400000)
    await bench.run()
    expect_clean(bench)
    assert len(bench.finished) == len(items)

    lines = []
    for item in sorted(bench.finished, key=lambda entry: (entry.log2_size, entry.label)):
        size = 1 << item.log2_size
        if item.label == "tiny":
            error = np.abs(item.result - numpy_reference(item))
            worst = max(float(np.max(np.abs(error.real))), float(np.max(np.abs(error.imag))))
            lines.append(f"SQNR N={size:5d} tiny   max error {worst:.2f} LSB")
            assert worst <= TINY_ERROR_BOUND, f"tiny input at N={size}: error {worst:.2f} LSB"
        else:
            sqnr = port_sqnr(item)
            lines.append(f"SQNR N={size:5d} {item.label:6s} {sqnr:6.1f} dB")
            assert sqnr >= SQNR_BOUND_DB, f"{item.label} at N={size}: SQNR {sqnr:.1f} dB"
    for line in lines:
        dut._log.info(line)
    if "MRX_FFT_REPORT" in os.environ:
        with open(os.environ["MRX_FFT_REPORT"], "a") as handle:
            handle.write(f"FFT_LOG2_MAX={bench.log2_max}\n" + "\n".join(lines) + "\n")


@cocotb.test()
async def test_admission_and_latency(dut):
    """Largest, smallest, largest: the admission rule holds on every cycle, and the
    smaller frame waits for the bypassed stages."""
    bench = Bench(dut, SEED + 2, map_delay=(0, 0), done_delay=(0, 0), gapless=1.0)
    rng = np.random.default_rng(SEED + 2)
    top = bench.log2_max
    items = frame_items(bench, rng, [LOG2_MIN, top, LOG2_MIN, top, LOG2_MIN + 1, LOG2_MIN + 3], ant=1)
    await run_items(bench, items, 100000)

    # the small frame waited for the bypass rule
    large, small = items[1], items[2]
    assert small.accept_cycle >= large.eof_cycle + bypass_wait(top, LOG2_MIN) + 2
    # frames reaching an idle map side arrive after the datasheet latency
    for item in items[:2]:
        measured = item.valid_cycle - item.eof_cycle
        assert measured == output_latency(item.log2_size), (
            f"N={1 << item.log2_size}: latency {measured} != {output_latency(item.log2_size)}"
        )


@cocotb.test()
async def test_markers_in_order(dut):
    """Markers between small frames keep their order and take no slot."""
    bench = Bench(dut, SEED + 3, map_delay=(0, 20), read_gap=0.3, done_delay=(0, 10), take_pause=0.3)
    rng = np.random.default_rng(SEED + 3)
    items = []
    for index in range(24):
        if bench.rng.random() < 0.45:
            items.append(Item("marker", bench.frame_desc(LOG2_MIN, 0, index), index % 4,
                              gap=bench.rng.choice([0, 0, 3]), label=f"marker {index}"))
        else:
            log2_size = bench.rng.choice([LOG2_MIN, LOG2_MIN + 1])
            items += frame_items(bench, rng, [log2_size], first_tag=index, gap=bench.rng.choice([0, 0, 2]))
    await run_items(bench, items, 100000)
    assert any(item.kind == "marker" for item in items), "no marker in the sequence"


@cocotb.test()
async def test_clipping_and_exponent(dut):
    """FFT_SHIFT too small for the input: clipped bins are counted once each."""
    bench = Bench(dut, SEED + 4)
    rng = np.random.default_rng(SEED + 4)
    items = []
    expected_clips = 0
    for index, log2_size in enumerate([LOG2_MIN, LOG2_MIN + 2, LOG2_MIN + 1]):
        real, imag = tone_frame(rng, log2_size) if index != 1 else random_frame(rng, log2_size)
        real = real // (1 << index)
        imag = imag // (1 << index)
        item = Item("frame", bench.frame_desc(log2_size, index, index), 0, log2_size, real, imag,
                    label=f"clip {index}")
        expected_clips += int(np.sum(item.expected["clip"]))
        items.append(item)
    await run_items(bench, items, 50000)
    assert expected_clips > 0, "stimulus does not clip"
    assert bench.clip_events == expected_clips, f"CLIP events {bench.clip_events} != {expected_clips}"
    assert int(dut.sts_clips.value) == expected_clips, "status word 1 differs from the clip count"
    assert int(dut.sts_frames.value) == len(items), "status word 0 differs from the frame count"
    exponents = {item.expected["exponent"] for item in items}
    assert len(exponents) > 1, "stimulus gives one exponent only"


@cocotb.test()
async def test_map_backpressure(dut):
    """Slow, gapped map reads and random take pauses: frames wait for their slots, nothing is lost."""
    bench = Bench(dut, SEED + 5, map_delay=(50, 400), read_gap=0.5, done_delay=(0, 60), gapless=0.3,
                  take_pause=0.5)
    rng = np.random.default_rng(SEED + 5)
    sizes = [bench.rng.choice([LOG2_MIN, LOG2_MIN + 1, LOG2_MIN + 2]) for _ in range(14)]
    items = frame_items(bench, rng, sizes)
    await run_items(bench, items, 200000)
    assert bench.rule.waits > 0, "no frame waited for its slot"
    assert int(dut.sts_waits.value) > 0, "status word 4 counted no wait"


@cocotb.test()
async def test_reset_under_traffic(dut):
    """Reset mid-frame and mid-read, then a window on the first cycle after reset."""
    bench = Bench(dut, SEED + 6, map_delay=(0, 10), read_gap=0.2)
    rng = np.random.default_rng(SEED + 6)
    items = frame_items(bench, rng, [LOG2_MIN + index % 3 for index in range(6)], ant=2, label="before")
    for item in items:
        bench.add(item)
    await bench.start(watchdog_cycles=100000)
    # reset in the middle of the third window's input
    await bench.run(reset_cycles={400: 3})
    expect_clean(bench)
    assert not bench.ready_seen_in_reset, "fft_cp_ready high during reset"

    # first-cycle access after a reset
    after = frame_items(bench, rng, [LOG2_MIN, LOG2_MIN + 1, LOG2_MIN + 2], first_tag=100, ant=3, label="after")
    bench.finished.clear()
    for item in after:
        bench.add(item)
    reset_cycle = bench.cycle + 3
    bench.hold_until = reset_cycle + 2
    await bench.run(reset_cycles={reset_cycle: 2})
    expect_clean(bench)
    assert [item.label for item in bench.finished] == [item.label for item in after]
    assert after[0].offer_cycle == reset_cycle + 2, "the first window was not offered after reset"
    assert after[0].accept_cycle == after[0].offer_cycle + 1, "first window after reset not accepted at once"


def mean_interval(items):
    settled = items[4:]
    return (settled[-1].accept_cycle - settled[0].accept_cycle) / (len(settled) - 1)


async def measure_rate(dut, log2_size, count, seed, map_delay=(3, 3), gap=0):
    """Back-to-back windows against a map side that reads without gaps and
    starts each frame three cycles after the previous release, as mrx_map does."""
    size = 1 << log2_size
    bench = Bench(dut, seed, map_delay=map_delay, done_delay=(0, 0), gapless=1.0)
    rng = np.random.default_rng(seed)
    items = frame_items(bench, rng, [log2_size] * count, gap=gap)
    await run_items(bench, items, 200000)
    interval = mean_interval(items)
    hold = max(item.done_cycle - item.valid_cycle for item in items)
    dut._log.info(f"THROUGHPUT N={size}: {interval:.1f} cycles per frame, {bench.rule.waits} cycles of slot "
                  f"wait, {bench.rule.early} frames admitted into a slot still read, map hold {hold}")
    return bench, interval


@cocotb.test()
async def test_throughput(dut):
    """Largest size back to back: the build's symbol rate is kept."""
    log2_size = int(dut.FFT_LOG2_MAX.value)
    size = 1 << log2_size
    _, interval = await measure_rate(dut, log2_size, 8, SEED + 7)
    # every active antenna within a symbol of 4(N + N/8) clocks
    antennas = 4 if log2_size == 12 else 2
    budget = 4 * (size + size / 8) / antennas
    assert interval <= budget, f"{interval:.1f} cycles per frame at N={size}, budget {budget:.1f}"


@cocotb.test()
async def test_rate_256(dut):
    """N=256 back to back: four frames per symbol of 4(N + N/32) clocks."""
    _, interval = await measure_rate(dut, 8, 16, SEED + 9)
    assert interval <= 256 * (1 + 1 / 32), f"{interval:.1f} cycles per frame at N=256"


@cocotb.test()
async def test_rate_128(dut):
    """N=128 back to back: four frames per symbol of 4(N + N/32) clocks."""
    _, interval = await measure_rate(dut, 7, 24, SEED + 10)
    assert interval <= 128 * (1 + 1 / 32), f"{interval:.1f} cycles per frame at N=128"


@cocotb.test()
async def test_three_slots_at_symbol_rate(dut):
    """128-point windows every 132 cycles (G = N/32) against mrx_map's frame time
    of N + 3: the three slots never make a window wait."""
    bench, interval = await measure_rate(dut, 7, 24, SEED + 11, gap=3)
    assert bench.rule.waits == 0, f"{bench.rule.waits} cycles of slot wait"
    assert int(dut.sts_waits.value) == 0, "status word 4 counted a wait"
    assert interval <= 132, f"{interval:.1f} cycles per window"


@cocotb.test()
async def test_early_claim(dut):
    """The map side starts each frame late and reads it without gaps: frames are
    admitted into a slot still being read, and every bin is still right."""
    bench = Bench(dut, SEED + 12, map_delay=(60, 120), done_delay=(0, 0), gapless=1.0)
    rng = np.random.default_rng(SEED + 12)
    items = frame_items(bench, rng, [LOG2_MIN] * 16 + [LOG2_MIN + 1] * 6)
    await run_items(bench, items, 200000)
    assert bench.rule.early > 0, "no frame was admitted into a slot still read"
    assert bench.rule.waits > 0, "no frame waited"


async def size_change(dut, large, small, seed):
    bench = Bench(dut, seed, map_delay=(3, 3), done_delay=(0, 0), gapless=1.0)
    rng = np.random.default_rng(seed)
    items = frame_items(bench, rng, [large] * 4 + [small] * 16 + [large] * 2)
    await run_items(bench, items, 400000)
    dut._log.info(f"SIZE CHANGE {1 << large} to {1 << small}: last accept at {items[-1].accept_cycle}, "
                  f"{bench.rule.waits} cycles of slot wait")


@cocotb.test()
async def test_size_decrease_to_smallest(dut):
    """N_max to 128 points and back, back to back: every bin of every frame is right."""
    await size_change(dut, int(dut.FFT_LOG2_MAX.value), LOG2_MIN, SEED + 13)


@cocotb.test()
async def test_size_decrease_by_half(dut):
    """N_max to N_max/2 points and back, back to back: every bin of every frame is right."""
    log2_max = int(dut.FFT_LOG2_MAX.value)
    await size_change(dut, log2_max, log2_max - 1, SEED + 14)


@cocotb.test(skip=os.environ.get("MRX_FFT_PEAK_PROBE") != "1")
async def test_understated_peak(dut):
    """A copy of a valid window with its peak understated must trip the checker."""
    bench = Bench(dut, SEED + 15, map_delay=(0, 0), done_delay=(0, 0))
    rng = np.random.default_rng(SEED + 15)
    real, imag = random_frame(rng, LOG2_MIN)
    good = Item("frame", bench.frame_desc(LOG2_MIN, 7, 0), 0, LOG2_MIN, real, imag, label="good")
    wrong = Item("frame", bench.frame_desc(LOG2_MIN, 7, 1), 0, LOG2_MIN, real.copy(), imag.copy(),
                 label="understated peak")
    wrong.peak = good.peak // 4
    assert max(np.max(np.abs(real)), np.max(np.abs(imag))) > wrong.peak
    bench.add(good)
    await bench.start(watchdog_cycles=20000)
    await bench.run()
    expect_clean(bench)
    dut._log.info("PEAK PROBE: valid window returned")
    bench.add(wrong)
    await bench.run()
    dut._log.info("PEAK PROBE: the understated window passed without an assertion")


# ----------------------------------------------------------------------------
# pytest entry points
# ----------------------------------------------------------------------------
def results_of(path):
    """Names of the testcases that ran and of those that failed."""
    ran = []
    failed = []
    for case in ElementTree.parse(path).getroot().iter("testcase"):
        if case.find("skipped") is not None:
            continue
        ran.append(case.get("name"))
        if case.find("failure") is not None or case.find("error") is not None:
            failed.append(case.get("name"))
    return ran, failed


def fft_sources():
    import mrx_runner

    common = ["rtl/common/mrx_clock_gate.v", "rtl/common/mrx_clock_gate_hold.v", "rtl/common/mrx_lzc.v", "rtl/common/mrx_ram_sp.v",
              "rtl/common/mrx_ram_sp_macro.v"]
    return common + [str(path) for path in mrx_runner.filelist("fft/fft.f")]


TESTS = [
    "test_fft_sizes",
    "test_admission_and_latency",
    "test_markers_in_order",
    "test_clipping_and_exponent",
    "test_map_backpressure",
    "test_reset_under_traffic",
    "test_throughput",
    "test_rate_256",
    "test_rate_128",
    "test_three_slots_at_symbol_rate",
    "test_early_claim",
    "test_size_decrease_to_smallest",
    "test_size_decrease_by_half",
]


@pytest.mark.parametrize("build", ["large", "small"])
def test_fft(build):
    import sys

    sys.path.insert(0, str(HERE.parents[1] / "lib"))
    import mrx_runner

    parameters = {"FFT_LOG2_MAX": mrx_runner.LARGE["FFT_LOG2_MAX"] if build == "large"
                  else mrx_runner.SMALL["FFT_LOG2_MAX"]}
    report = mrx_runner.BUILD / "sim" / f"fft_{build}_sqnr.txt"
    report.parent.mkdir(parents=True, exist_ok=True)
    report.write_text("")
    results = mrx_runner.run(
        toplevel="mrx_fft",
        sources=fft_sources(),
        test_module=sys.modules[__name__],
        build_name=f"fft_{build}",
        parameters=parameters,
        checkers=["dv/sva/mrx_fft_checker.sv"],
        extra_env={"MRX_FFT_REPORT": str(report)},
    )
    ran, failed = results_of(results)
    assert sorted(ran) == sorted(TESTS), f"cocotb tests that ran: {ran}"
    assert not failed, f"failed: {failed}"
    print(report.read_text())


@pytest.mark.long
def test_fft_rate_128():
    import sys

    sys.path.insert(0, str(HERE.parents[1] / "lib"))
    import mrx_runner

    results = mrx_runner.run(
        toplevel="mrx_fft",
        sources=fft_sources(),
        test_module=sys.modules[__name__],
        build_name="fft_large",
        parameters={"FFT_LOG2_MAX": mrx_runner.LARGE["FFT_LOG2_MAX"]},
        checkers=["dv/sva/mrx_fft_checker.sv"],
        testcase="test_rate_128",
    )
    ran, failed = results_of(results)
    assert ran == ["test_rate_128"], "the rate test did not run"
    assert not failed


def test_fft_peak_contract(capfd):
    """The checker stops the simulation on a window whose presented peak is too small."""
    import sys

    sys.path.insert(0, str(HERE.parents[1] / "lib"))
    import mrx_runner

    # The assertion stops the simulator, which the runner reports as an error
    with pytest.raises(RuntimeError):
        mrx_runner.run(
            toplevel="mrx_fft",
            sources=fft_sources(),
            test_module=sys.modules[__name__],
            build_name="fft_large",
            parameters={"FFT_LOG2_MAX": mrx_runner.LARGE["FFT_LOG2_MAX"]},
            checkers=["dv/sva/mrx_fft_checker.sv"],
            testcase="test_understated_peak",
            extra_env={"MRX_FFT_PEAK_PROBE": "1"},
        )
    output = capfd.readouterr()
    log = output.out + output.err
    valid_done = log.find("PEAK PROBE: valid window returned")
    fired = re.search(r"Assertion failed in \S*u_checker\.(first_)?sample_within_peak", log)
    assert valid_done >= 0, "the valid window did not complete"
    assert fired, "the peak assertion did not fire"
    assert fired.start() > valid_done, "the valid window tripped the peak check"
    assert "passed without an assertion" not in log
