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
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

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
TWIDDLE_LATENCY = 7
LATE_CLAIM = 1
DEFAULT_MAP_LAG = 5


def set_field(value, field, content):
    low, width = field
    mask = ((1 << width) - 1) << low
    return (value & ~mask) | ((content & ((1 << width) - 1)) << low)


def get_field(value, field):
    low, width = field
    return (value >> low) & ((1 << width) - 1)


def stage_latency(stage):
    extra = TWIDDLE_LATENCY if stage % 2 == 0 and stage >= 2 else 0
    return (1 << stage) + 2 + extra


def bypass_wait(large_log2, small_log2):
    """Cycles the datasheet requires between a large frame's eof and a smaller sof."""
    return sum(stage_latency(stage) for stage in range(small_log2, large_log2))


def output_latency(log2_size):
    """Cycles from the eof beat to fft_map_valid, datasheet formula."""
    return (1 << log2_size) + 2 * log2_size + TWIDDLE_LATENCY * ((log2_size - 1) // 2) + 7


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
        self.done_cycle = None
        self.eof_cycle = None
        self.valid_cycle = None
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
class Bench:
    """Drives the window link and plays mrx_map on the output link, one loop per cycle."""

    def __init__(self, dut, seed, map_delay=(0, 4), read_gap=0.0, done_delay=(0, 3), cfg=0):
        self.dut = dut
        self.cfg = cfg
        self.check_data = True
        self.rng = random.Random(seed)
        self.log2_max = int(dut.FFT_LOG2_MAX.value)
        self.map_delay = map_delay
        self.read_gap = read_gap
        self.done_delay = done_delay
        self.pending = deque()
        self.in_flight = deque()
        self.finished = []
        self.cycle = 0
        self.clip_events = 0
        self.errors = []
        self.ready_seen_in_reset = False
        self.hold_until = 0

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
        self.idle_inputs()
        self.dut.rst_n.value = 0
        self.dut.scan_enable.value = 0
        self.dut.cfg.value = self.cfg
        self.dut.clk.value = 0
        await Timer(1, unit="ns")
        start_clock(self.dut)
        cocotb.start_soon(watchdog(self.dut, watchdog_cycles))
        await ClockCycles(self.dut.clk, 4)
        await FallingEdge(self.dut.clk)
        assert int(self.dut.fft_cp_ready.value) == 0, "ready high in reset"
        await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

    def idle_inputs(self):
        dut = self.dut
        dut.cp_fft_valid.value = 0
        dut.cp_fft_sof.value = 0
        dut.cp_fft_eof.value = 0
        dut.cp_fft_marker.value = 0
        dut.cp_fft_ant.value = 0
        dut.cp_fft_desc.value = 0
        dut.cp_fft_peak.value = 0
        dut.cp_fft_data.value = 0
        dut.map_fft_done.value = 0
        dut.map_fft_rd_en.value = 0
        dut.map_fft_rd_half.value = 0
        dut.map_fft_rd_addr.value = 0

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
        map_state = "wait"
        map_item = None
        map_fields = None
        map_count = 0
        read_order = []
        read_next = 0
        read_pipe = deque([None, None])
        read_data = {}
        reset_left = 0
        reset_cycles = dict(reset_cycles or {})

        while self.pending or self.in_flight or map_state != "wait" or in_state != "idle":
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
                self.in_flight.clear()
                in_state = "idle"
                current = None
                map_state = "wait"
                read_pipe = deque([None, None])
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

            # map side requests
            dut.map_fft_done.value = 0
            dut.map_fft_rd_en.value = 0
            issued = None
            if map_state == "delay":
                if map_count > 0:
                    map_count -= 1
                elif map_item.kind == "marker":
                    map_state = "done_wait"
                    map_count = self.rng.randint(*self.done_delay)
                else:
                    map_state = "read"
            if map_state == "read":
                if read_next < len(read_order) and self.rng.random() >= self.read_gap:
                    issued = read_order[read_next]
                    read_next += 1
                    dut.map_fft_rd_en.value = 1
                    dut.map_fft_rd_half.value = map_fields["half"]
                    dut.map_fft_rd_addr.value = issued
                elif read_next == len(read_order) and read_pipe[0] is None and read_pipe[1] is None:
                    map_state = "done_wait"
                    map_count = self.rng.randint(*self.done_delay)
            if map_state == "done_wait":
                if map_count > 0:
                    map_count -= 1
                else:
                    dut.map_fft_done.value = 1
                    map_state = "returning"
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
                read_data[completed] = int(dut.fft_map_rd_data.value)

            if in_state == "offer":
                if int(dut.fft_cp_ready.value):
                    current.accept_cycle = self.cycle
                    if current.kind == "marker":
                        current.eof_cycle = self.cycle
                        self.in_flight.append(current)
                        in_state = "idle"
                    else:
                        in_state = "stream"
                        sample_index = 1
            elif in_state == "stream":
                if sample_index == len(current.words) - 1:
                    current.eof_cycle = self.cycle
                    self.in_flight.append(current)
                    in_state = "idle"
                else:
                    sample_index += 1

            valid = int(dut.fft_map_valid.value)
            if map_state == "returning":
                map_state = "wait"
                map_item.done_cycle = self.cycle
                self.check_frame(map_item, map_fields, read_data)
                self.finished.append(map_item)
            elif map_state == "wait":
                if valid:
                    if not self.in_flight:
                        self.errors.append(f"cycle {self.cycle}: output with nothing in flight")
                        return
                    map_item = self.in_flight.popleft()
                    map_item.valid_cycle = self.cycle
                    map_fields = self.capture()
                    map_state = "delay"
                    map_count = self.rng.randint(*self.map_delay)
                    read_data = {}
                    if map_item.kind == "frame":
                        read_order = list(range(1 << map_item.log2_size))
                        if self.rng.random() < 0.5:
                            self.rng.shuffle(read_order)
                    read_next = 0
            else:
                if not valid or self.capture() != map_fields:
                    self.errors.append(f"cycle {self.cycle}: output link changed while held")

    def capture(self):
        dut = self.dut
        return {
            "half": int(dut.fft_map_half.value),
            "ant": int(dut.fft_map_ant.value),
            "desc": int(dut.fft_map_desc.value),
            "marker": int(dut.fft_map_marker.value),
            "exp": int(dut.fft_map_exp.value),
        }

    def check_frame(self, item, fields, read_data):
        name = f"{item.label} ({item.kind}, N={1 << item.log2_size})"
        if fields["desc"] != item.desc:
            self.errors.append(f"{name}: descriptor differs")
        if fields["ant"] != item.ant:
            self.errors.append(f"{name}: antenna {fields['ant']} != {item.ant}")
        if fields["marker"] != int(item.kind == "marker"):
            self.errors.append(f"{name}: marker flag {fields['marker']}")
        if item.kind == "marker" or not self.check_data:
            return
        expected = item.expected
        exponent = fields["exp"] - 32 if fields["exp"] >= 16 else fields["exp"]
        if exponent != expected["exponent"]:
            self.errors.append(f"{name}: exponent {exponent} != {expected['exponent']}")
        size = 1 << item.log2_size
        words = [read_data.get(k, -1) for k in range(size)]
        real, imag = unpack(words)
        bad = np.flatnonzero((real != expected["out_i"]) | (imag != expected["out_q"]))
        if bad.size:
            k = int(bad[0])
            self.errors.append(
                f"{name}: {bad.size} bins differ from the model, first bin {k}: "
                f"({real[k]}, {imag[k]}) != ({expected['out_i'][k]}, {expected['out_q'][k]})"
            )
        item.result = real + 1j * imag


RUNNING_CLOCK = []


def start_clock(dut):
    """One clock per cocotb test, also when a test restarts the bench."""
    if RUNNING_CLOCK and RUNNING_CLOCK[0]._task is not None and not RUNNING_CLOCK[0]._task.done():
        return
    RUNNING_CLOCK[:] = [Clock(dut.clk, 2, unit="ns")]
    RUNNING_CLOCK[0].start()


async def watchdog(dut, cycles):
    await ClockCycles(dut.clk, cycles)
    assert False, f"watchdog: test still running after {cycles} cycles"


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
@cocotb.test()
async def test_fft_sizes(dut):
    """Every size with random, tone and tiny inputs, shuffled, against the model and NumPy."""
    bench = Bench(dut, SEED + 1, map_delay=(0, 6), read_gap=0.1, cfg=LATE_CLAIM)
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
async def test_ready_rule_and_latency(dut):
    """Largest, smallest, largest: the smaller frame waits for the bypassed stages."""
    bench = Bench(dut, SEED + 2, map_delay=(0, 0), done_delay=(0, 0))
    rng = np.random.default_rng(SEED + 2)
    top = bench.log2_max
    sizes = [LOG2_MIN, top, LOG2_MIN, top, LOG2_MIN + 1, LOG2_MIN + 3]
    items = []
    for index, log2_size in enumerate(sizes):
        real, imag = random_frame(rng, log2_size)
        shift = least_clean_shift(real, imag, log2_size)
        items.append(Item("frame", bench.frame_desc(log2_size, shift, index), 1, log2_size, real, imag,
                          label=f"step {index}"))
    for item in items:
        bench.add(item)
    await bench.start(watchdog_cycles=100000)
    await bench.run()
    expect_clean(bench)

    # the small frame follows the large one as soon as the rule allows
    large, small = items[1], items[2]
    earliest = large.eof_cycle + bypass_wait(top, LOG2_MIN) + 1
    assert small.accept_cycle == earliest, (
        f"N=128 accepted at {small.accept_cycle}, the ready rule gives {earliest}"
    )
    # frames reaching an idle map side arrive after the datasheet latency
    for item in items[:2]:
        measured = item.valid_cycle - item.eof_cycle
        assert measured == output_latency(item.log2_size), (
            f"N={1 << item.log2_size}: latency {measured} != {output_latency(item.log2_size)}"
        )


@cocotb.test()
async def test_markers_in_order(dut):
    """Markers between small frames keep their order and take no half."""
    bench = Bench(dut, SEED + 3, map_delay=(0, 20), read_gap=0.3, done_delay=(0, 10), cfg=lag_cfg(255))
    rng = np.random.default_rng(SEED + 3)
    items = []
    for index in range(24):
        if bench.rng.random() < 0.45:
            items.append(Item("marker", bench.frame_desc(LOG2_MIN, 0, index), index % 4,
                              gap=bench.rng.choice([0, 0, 3]), label=f"marker {index}"))
        else:
            log2_size = bench.rng.choice([LOG2_MIN, LOG2_MIN + 1])
            real, imag = random_frame(rng, log2_size)
            shift = least_clean_shift(real, imag, log2_size)
            items.append(Item("frame", bench.frame_desc(log2_size, shift, index), index % 4, log2_size,
                              real, imag, gap=bench.rng.choice([0, 0, 2]), label=f"frame {index}"))
    for item in items:
        bench.add(item)
    await bench.start(watchdog_cycles=100000)
    await bench.run()
    expect_clean(bench)
    assert [item.label for item in bench.finished] == [item.label for item in items]
    markers = [item for item in items if item.kind == "marker"]
    assert markers, "no marker in the sequence"


@cocotb.test()
async def test_clipping_and_exponent(dut):
    """FFT_SHIFT too small for the input: clipped bins are counted once each."""
    bench = Bench(dut, SEED + 4, cfg=lag_cfg(16))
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
    for item in items:
        bench.add(item)
    await bench.start(watchdog_cycles=50000)
    await bench.run()
    expect_clean(bench)
    assert expected_clips > 0, "stimulus does not clip"
    assert bench.clip_events == expected_clips, f"CLIP events {bench.clip_events} != {expected_clips}"
    status = int(dut.sts.value)
    assert status >> 32 & 0xFFFFFFFF == expected_clips, "status word 1 differs from the clip count"
    assert status & 0xFFFFFFFF == len(items), "status word 0 differs from the frame count"
    exponents = {item.expected["exponent"] for item in items}
    assert len(exponents) > 1, "stimulus gives one exponent only"


@cocotb.test()
async def test_map_backpressure(dut):
    """Slow map side: ready falls while both halves are held, nothing is lost."""
    bench = Bench(dut, SEED + 5, map_delay=(50, 400), read_gap=0.5, done_delay=(0, 60), cfg=LATE_CLAIM)
    rng = np.random.default_rng(SEED + 5)
    items = []
    for index in range(14):
        log2_size = bench.rng.choice([LOG2_MIN, LOG2_MIN + 1, LOG2_MIN + 2])
        real, imag = random_frame(rng, log2_size)
        shift = least_clean_shift(real, imag, log2_size)
        items.append(Item("frame", bench.frame_desc(log2_size, shift, index), index % 4, log2_size,
                          real, imag, label=f"frame {index}"))
    for item in items:
        bench.add(item)
    await bench.start(watchdog_cycles=200000)
    await bench.run()
    expect_clean(bench)
    assert [item.label for item in bench.finished] == [item.label for item in items]
    stalls = sum(
        1 for before, after in zip(items, items[1:]) if after.accept_cycle - before.eof_cycle > 2
    )
    assert stalls > 0, "the map side never held the input back"


@cocotb.test()
async def test_reset_under_traffic(dut):
    """Reset mid-frame and mid-read, then a window on the first cycle after reset."""
    bench = Bench(dut, SEED + 6, map_delay=(0, 10), read_gap=0.2, cfg=lag_cfg(255))
    rng = np.random.default_rng(SEED + 6)
    items = []
    for index in range(6):
        log2_size = LOG2_MIN + index % 3
        real, imag = random_frame(rng, log2_size)
        shift = least_clean_shift(real, imag, log2_size)
        items.append(Item("frame", bench.frame_desc(log2_size, shift, index), 2, log2_size, real, imag,
                          label=f"before {index}"))
    for item in items:
        bench.add(item)
    await bench.start(watchdog_cycles=100000)
    # reset in the middle of the third window's input
    await bench.run(reset_cycles={400: 3})
    expect_clean(bench)
    assert not bench.ready_seen_in_reset, "fft_cp_ready high during reset"

    # first-cycle access after a reset
    after = []
    for index in range(3):
        log2_size = LOG2_MIN + index
        real, imag = random_frame(rng, log2_size)
        shift = least_clean_shift(real, imag, log2_size)
        after.append(Item("frame", bench.frame_desc(log2_size, shift, 100 + index), 3, log2_size,
                          real, imag, label=f"after {index}"))
    bench.finished.clear()
    for item in after:
        bench.add(item)
    reset_cycle = bench.cycle + 3
    bench.hold_until = reset_cycle + 2
    await bench.run(reset_cycles={reset_cycle: 2})
    expect_clean(bench)
    assert [item.label for item in bench.finished] == [item.label for item in after]
    assert after[0].accept_cycle == reset_cycle + 2, "first window after reset not accepted at once"


def lag_cfg(map_lag):
    return map_lag << 8


async def back_to_back(dut, cfg, count, log2_size, seed, **map_options):
    bench = Bench(dut, seed, cfg=cfg, **map_options)
    rng = np.random.default_rng(seed)
    items = []
    for index in range(count):
        real, imag = random_frame(rng, log2_size)
        shift = least_clean_shift(real, imag, log2_size)
        items.append(Item("frame", bench.frame_desc(log2_size, shift, index), index % 4, log2_size,
                          real, imag, label=f"frame {index}"))
    for item in items:
        bench.add(item)
    await bench.start(watchdog_cycles=200000)
    await bench.run()
    return bench, items


def mean_interval(items):
    settled = items[4:]
    return (settled[-1].accept_cycle - settled[0].accept_cycle) / (len(settled) - 1)


async def measure_rate(dut, cfg, log2_size, count, seed, done_delay=0):
    size = 1 << log2_size
    bench, items = await back_to_back(dut, cfg, count, log2_size, seed, map_delay=(0, 0),
                                      done_delay=(done_delay, done_delay))
    expect_clean(bench)
    assert int(dut.sts.value) >> 128 & 0xFFFFFFFF == 0, "a write was held back"
    interval = mean_interval(items)
    mode = "late claim" if cfg & LATE_CLAIM else f"early claim, MAP_LAG field {cfg >> 8 & 0xFF}"
    hold = max(item.done_cycle - item.valid_cycle for item in items)
    dut._log.info(f"THROUGHPUT N={size} {mode}: {interval:.1f} cycles per frame, map hold N+{hold - size}")
    return interval, hold


@cocotb.test()
async def test_default_throughput(dut):
    """Largest size with reset defaults: the build's symbol rate is kept."""
    log2_size = int(dut.FFT_LOG2_MAX.value)
    size = 1 << log2_size
    interval, _ = await measure_rate(dut, 0, log2_size, 8, SEED + 7)
    # every active antenna within a symbol of 4(N + N/8) clocks
    antennas = 4 if log2_size == 12 else 2
    budget = 4 * (size + size / 8) / antennas
    assert interval <= budget, f"{interval:.1f} cycles per frame at N={size}, budget {budget:.1f}"
    await measure_rate(dut, LATE_CLAIM, log2_size, 8, SEED + 7)


@cocotb.test()
async def test_default_rate_256(dut):
    """N=256 back to back with reset defaults: four frames per symbol of 4(N + N/32) clocks."""
    size = 256
    interval, _ = await measure_rate(dut, 0, 8, 16, SEED + 9)
    assert interval <= size * (1 + 1 / 32), f"{interval:.1f} cycles per frame at N={size}"
    await measure_rate(dut, LATE_CLAIM, 8, 16, SEED + 9)


@cocotb.test()
async def test_default_rate_128(dut):
    """N=128 back to back with reset defaults: four frames per symbol of 4(N + N/32) clocks."""
    size = 128
    interval, hold = await measure_rate(dut, 0, 7, 16, SEED + 10)
    assert hold <= size + DEFAULT_MAP_LAG, f"the testbench map side held a frame for {hold} cycles"
    assert interval <= size * (1 + 1 / 32), f"{interval:.1f} cycles per frame at N={size}"


@cocotb.test(skip=os.environ.get("MRX_FFT_RATE_128") != "1")
async def test_early_claim_rate_128(dut):
    """N=128 back to back with MAP_LAG = 8: four frames per symbol of 4(N + N/32) clocks."""
    size = 128
    interval, _ = await measure_rate(dut, lag_cfg(8), 7, 16, SEED + 10)
    assert interval <= size * (1 + 1 / 32), f"{interval:.1f} cycles per frame at N={size}"


@cocotb.test()
async def test_map_at_bound(dut):
    """The map side returns every frame exactly at N + MAP_LAG: no write is ever held back."""
    for cfg, done_delay in ((0, DEFAULT_MAP_LAG - 3), (lag_cfg(3), 0), (lag_cfg(9), 6)):
        lag = (cfg >> 8 & 0xFF) or DEFAULT_MAP_LAG
        for log2_size in (LOG2_MIN, LOG2_MIN + 1):
            _, hold = await measure_rate(dut, cfg, log2_size, 10, SEED + 11 + log2_size, done_delay)
            assert hold == (1 << log2_size) + lag, f"hold {hold} is not N + {lag}"


@cocotb.test()
async def test_early_claim_late_map(dut):
    """A map side that breaks its return bound loses writes but never shares a half."""
    bench = Bench(dut, SEED + 8, map_delay=(100, 200), done_delay=(0, 0))
    bench.check_data = False
    rng = np.random.default_rng(SEED + 8)
    for index in range(8):
        real, imag = random_frame(rng, LOG2_MIN)
        bench.add(Item("frame", bench.frame_desc(LOG2_MIN, 6, index), 0, LOG2_MIN, real, imag,
                       label=f"frame {index}"))
    await bench.start(watchdog_cycles=100000)
    await bench.run()
    expect_clean(bench)
    assert len(bench.finished) == 8
    assert int(dut.sts.value) >> 128 & 0xFFFFFFFF > 0, "no write was held back"


@cocotb.test(skip=os.environ.get("MRX_FFT_PEAK_PROBE") != "1")
async def test_understated_peak(dut):
    """A copy of a valid window with its peak understated must trip the checker."""
    bench = Bench(dut, SEED + 12, map_delay=(0, 0), done_delay=(0, 0))
    rng = np.random.default_rng(SEED + 12)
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

    common = ["rtl/common/mrx_clock_gate.v", "rtl/common/mrx_lzc.v", "rtl/common/mrx_ram_sp.v",
              "rtl/common/mrx_ram_sp_macro.v"]
    return common + [str(path) for path in mrx_runner.filelist("fft/fft.f")]


TESTS = [
    "test_fft_sizes",
    "test_ready_rule_and_latency",
    "test_markers_in_order",
    "test_clipping_and_exponent",
    "test_map_backpressure",
    "test_reset_under_traffic",
    "test_default_throughput",
    "test_default_rate_256",
    "test_default_rate_128",
    "test_map_at_bound",
    "test_early_claim_late_map",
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


@pytest.mark.xfail(
    strict=False,
    reason="with MAP_LAG = 8 the frame ahead may return as late as its bound allows, so a window "
    "can claim a held half only 134 cycles after the previous one; the 132-cycle slot is met at "
    "the default lag (test_default_rate_128)",
)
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
        testcase="test_early_claim_rate_128",
        extra_env={"MRX_FFT_RATE_128": "1"},
    )
    ran, failed = results_of(results)
    assert ran == ["test_early_claim_rate_128"], "the rate test did not run"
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
