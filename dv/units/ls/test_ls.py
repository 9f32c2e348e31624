# ============================================================================
# test_ls.py : unit tests of mrx_ls against its reference model
# ============================================================================

import cmath
import math
import os
import random
import sys
from pathlib import Path

import cocotb
import numpy as np
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parent / "map"))
sys.path.insert(0, str(HERE.parents[1] / "lib"))

import mrx_bench  # noqa: E402
import mrx_runner  # noqa: E402
from model_ls import (  # noqa: E402
    FIT_LINEAR,
    History,
    angle_error,
    cpe_reference,
    cpe_sums,
    cpe_symbol,
    pack_iq,
    raw_estimate,
    signed,
    symbol_beats,
    unpack_iq,
)
from model_map import KIND_DATA, KIND_PREAMBLE, desc_field, pack_desc, with_drop  # noqa: E402

SEED = int(os.environ.get("MRX_SEED", "1"))
BEAT_PILOT, BEAT_START, BEAT_END, BEAT_MARKER = 0, 1, 2, 3
ANGLE_BOUND = 4
PHASOR_BOUND = 8
CPE_DELAY = 23


# ----------------------------------------------------------------------------
# Testbench
# ----------------------------------------------------------------------------
class LsBench:
    def __init__(self, dut, watchdog_cycles):
        self.dut = dut
        self.num_ant = int(dut.NUM_ANT.value)
        self.num_layer = int(dut.NUM_LAYER.value)
        self.log2_max = int(dut.FFT_LOG2_MAX.value)
        self.full_mask = (1 << self.num_ant) - 1
        self.active = antennas(self.full_mask)
        self.history = History(self.num_ant, self.log2_max)
        self.link = []
        self.notes = []
        self.events = []
        self.expected_events = []
        self.reads = []
        self.read_results = []
        self.tfit = []
        self.cpes = []
        self.ready_rate = 1.0
        self.rng = random.Random(SEED)
        self.in_reset = False
        self.agents_running = False
        self.reset_cycles = 0
        self.ml_beats = []
        self.ml_sums = []
        self.watchdog_cycles = watchdog_cycles
        self.clock_started = False
        self.forms = []

    def idle_inputs(self):
        dut = self.dut
        dut.map_ls_valid.value = 0
        dut.map_ls_type.value = 0
        dut.map_ls_ant.value = 0
        dut.map_ls_desc.value = 0
        dut.map_ls_first.value = 0
        dut.map_ls_slot.value = 0
        dut.map_ls_base.value = 0
        dut.map_ls_stride.value = 0
        dut.map_ls_layer.value = 0
        dut.map_ls_seq.value = 0
        dut.map_ls_data.value = 0
        dut.tfit_hist_rd_en.value = 0
        dut.tfit_hist_rd_ant.value = 0
        dut.tfit_hist_rd_slot.value = 0
        dut.tfit_hist_rd_cluster.value = 0
        dut.tfit_hist_free.value = 0
        dut.tfit_ls_valid.value = 0
        dut.tfit_ls_ant.value = 0
        dut.tfit_ls_fit.value = 0
        dut.tfit_ls_raw.value = 0
        dut.tfit_ls_last.value = 0
        dut.tfit_ls_empty.value = 0
        dut.eq_ls_cpe_ready.value = 0
        dut.ffit_ls_cpe_valid.value = 0
        dut.ffit_ls_cpe_x.value = 0
        dut.ffit_ls_cpe_y.value = 0

    async def reset(self, cycles=4):
        dut = self.dut
        self.in_reset = True
        dut.rst_n.value = 0
        dut.scan_enable.value = 0
        self.idle_inputs()
        if not self.clock_started:
            # Reset and idle inputs are in place before the first edge
            self.clock_started = True
            await Timer(1, unit="ns")
            cocotb.start_soon(Clock(dut.clk, mrx_bench.CLK_PERIOD_NS, unit="ns").start())
            cocotb.start_soon(mrx_bench.watchdog(dut.clk, self.watchdog_cycles))
        if self.agents_running:
            # The driver releases reset and sends queued traffic in the same cycle
            self.reset_cycles = cycles
            while self.in_reset:
                await FallingEdge(dut.clk)
            return
        for _ in range(cycles):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.in_reset = False

    def start_agents(self):
        self.agents_running = True
        cocotb.start_soon(self.driver())
        cocotb.start_soon(self.monitor())

    async def driver(self):
        dut = self.dut
        read_pipe = [None] * 4
        while True:
            await FallingEdge(dut.clk)
            # history read data four cycles after the request
            done = read_pipe.pop(0)
            if done is not None:
                word = int(dut.ls_hist_rd_data.value)
                self.read_results.append((done, [(word >> (32 * i)) & 0xFFFFFFFF for i in range(4)]))
            if self.in_reset:
                if self.reset_cycles != 1:
                    self.reset_cycles = max(0, self.reset_cycles - 1)
                    read_pipe.append(None)
                    continue
                self.reset_cycles = 0
                dut.rst_n.value = 1
                self.in_reset = False
            if self.reads and int(dut.ls_hist_rd_ready.value):
                request = self.reads.pop(0)
                dut.tfit_hist_rd_en.value = 1
                dut.tfit_hist_rd_ant.value = request[0]
                dut.tfit_hist_rd_slot.value = request[1]
                dut.tfit_hist_rd_cluster.value = request[2]
                read_pipe.append(request)
            else:
                dut.tfit_hist_rd_en.value = 0
                read_pipe.append(None)
            # map link, one beat per cycle, a pause entry holds the beats back until a condition holds
            if self.link and callable(self.link[0]):
                if self.link[0]():
                    self.link.pop(0)
                dut.map_ls_valid.value = 0
            elif self.link:
                beat = self.link.pop(0)
                dut.map_ls_valid.value = 1
                for name, value in beat.items():
                    getattr(dut, "map_ls_" + name).value = value
            else:
                dut.map_ls_valid.value = 0
            # tfit beats, a pause entry holds them back until a condition holds
            if self.tfit and callable(self.tfit[0]):
                if self.tfit[0]():
                    self.tfit.pop(0)
                dut.tfit_ls_valid.value = 0
            elif self.tfit:
                ant, fit, raw, last, empty = self.tfit.pop(0)
                dut.tfit_ls_valid.value = 1
                dut.tfit_ls_ant.value = ant
                dut.tfit_ls_fit.value = fit
                dut.tfit_ls_raw.value = raw
                dut.tfit_ls_last.value = int(last)
                dut.tfit_ls_empty.value = int(empty)
            else:
                dut.tfit_ls_valid.value = 0
            # ML sums from mrx_ffit, a pause entry holds them back
            if self.ml_sums and callable(self.ml_sums[0]):
                if self.ml_sums[0]():
                    self.ml_sums.pop(0)
                dut.ffit_ls_cpe_valid.value = 0
            elif self.ml_sums:
                x, y = self.ml_sums.pop(0)
                dut.ffit_ls_cpe_valid.value = 1
                dut.ffit_ls_cpe_x.value = x & ((1 << 37) - 1)
                dut.ffit_ls_cpe_y.value = y & ((1 << 37) - 1)
            else:
                dut.ffit_ls_cpe_valid.value = 0
            # The ready driven here meets the valid of this cycle at the next edge
            ready = self.rng.random() < self.ready_rate
            dut.eq_ls_cpe_ready.value = int(ready)
            if ready and int(dut.ls_eq_cpe_valid.value):
                self.cpes.append((int(dut.ls_eq_cpe_angle.value), int(dut.ls_eq_cpe_phasor.value)))

    async def monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if self.in_reset:
                continue
            notice = (int(dut.ls_tfit_desc.value), int(dut.ls_tfit_ant.value), int(dut.ls_tfit_slot.value))
            if int(dut.ls_tfit_open.value):
                self.events.append(("open",) + notice)
            if int(dut.ls_tfit_pilot.value):
                if self.events and self.events[-1][0] == "pilots":
                    self.events[-1] = ("pilots", self.events[-1][1] + 1)
                else:
                    self.events.append(("pilots", 1))
            if int(dut.ls_tfit_valid.value):
                self.notes.append(notice)
                self.events.append(("end",) + notice)
            cpe = dut.u_cpe
            if int(cpe.d_form.value):
                self.forms.append({"ml": bool(int(cpe.d_ml.value)), "x": signed(int(cpe.d_x_reg.value), 37),
                                   "y": signed(int(cpe.d_y_reg.value), 37),
                                   "every": bool(int(cpe.d_every_reg.value))})
            if int(dut.ls_ffit_valid.value):
                kind = int(dut.ls_ffit_type.value)
                beat = (kind, int(dut.ls_ffit_ant.value))
                if kind == BEAT_PILOT:
                    beat += (int(dut.ls_ffit_layer.value), int(dut.ls_ffit_raw.value))
                else:
                    beat += (int(dut.ls_ffit_desc.value),)
                if kind == BEAT_START:
                    beat += (int(dut.ls_ffit_first.value),)
                self.ml_beats.append(beat)

    async def settle(self, limit=200000):
        for _ in range(limit):
            if not (self.link or self.reads or self.tfit or self.ml_sums):
                break
            await FallingEdge(self.dut.clk)
        await ClockCycles(self.dut.clk, 60)

    # A frame as mrx_map sends it, with the model fed in the same order
    def frame(self, desc, ant, first, slot, base, stride, pilots):
        self.link.append({"type": BEAT_START, "ant": ant, "desc": desc, "first": int(first), "slot": slot,
                          "base": base, "stride": stride})
        preamble = desc_field(desc, "KIND") == KIND_PREAMBLE
        if first:
            self.history.describe(slot, base, stride, preamble)
        for index, (layer, seq, data) in enumerate(pilots):
            self.link.append({"type": BEAT_PILOT, "ant": ant, "layer": layer, "seq": seq, "data": data})
            rboost = desc_field(desc, "RBOOST1" if layer else "RBOOST0")
            self.history.write(ant, base + index, raw_estimate(data, seq, rboost))
        self.link.append({"type": BEAT_END, "ant": ant, "desc": desc})
        self.expected_events.append(("open", desc, ant, slot))
        if pilots:
            self.expected_events.append(("pilots", len(pilots)))
        self.expected_events.append(("end", desc, ant, slot))
        return (desc, ant, slot)

    def marker(self, desc, ant):
        self.link.append({"type": BEAT_MARKER, "ant": ant, "desc": with_drop(desc)})
        self.expected_events.append(("end", with_drop(desc), ant, 0))
        return (with_drop(desc), ant, 0)


async def open_bench(dut, watchdog_cycles, seed_offset):
    """A bench out of reset with its agents running, and the test's own random stream."""
    bench = LsBench(dut, watchdog_cycles)
    await bench.reset()
    bench.start_agents()
    return bench, random.Random(SEED + seed_offset)


def symbol_desc(rng, symbol, mask, kind=KIND_DATA, fit_mode=0, burst_start=False):
    # odd boosts make ties in the second rounding step as well
    return pack_desc(FRAME=3, SYMBOL=symbol, KIND=kind, ANT_MASK=mask, FIT_MODE=fit_mode, FFT_LOG2=8,
                     RBOOST0=rng.randrange(1 << 16) | 1, RBOOST1=rng.randrange(1 << 16) | 1, CLUSTER_SIZE=16,
                     BURST_START=int(burst_start))


def random_pilot(rng, num_layer, scale=32767):
    return (rng.randrange(num_layer), rng.randrange(8),
            pack_iq(rng.randint(-scale - 1, scale), rng.randint(-scale - 1, scale)))


def antennas(mask):
    return [a for a in range(4) if mask >> a & 1]


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
@cocotb.test()
async def ls_raw_and_history(dut):
    """Raw estimates and cluster read-back over data and preamble slots."""
    bench, rng = await open_bench(dut, 500000, 0)
    full_mask = bench.full_mask
    expected_notes = []
    base = 0
    layout = {}
    for slot in range(12):
        preamble = slot == 4
        mask = full_mask if slot % 3 else rng.randint(1, full_mask)
        clusters = rng.randint(1, 20)
        stride = 16 if preamble else rng.randint(0, 4)
        desc = symbol_desc(rng, slot, mask, KIND_PREAMBLE if preamble else KIND_DATA)
        count = clusters * stride
        for index, ant in enumerate(antennas(mask)):
            pilots = [random_pilot(rng, bench.num_layer) for _ in range(count)]
            # values of +-8192 at odd sequence values land on rounding ties
            for p in range(0, count, 3):
                tie = pack_iq(rng.choice([8192, -8192, 0]), rng.choice([8192, -8192, 0]))
                pilots[p] = (rng.randrange(bench.num_layer), rng.choice([1, 3, 5, 7]), tie)
            expected_notes.append(bench.frame(desc, ant, index == 0, slot, base, stride, pilots))
        if slot == 7:
            expected_notes.append(bench.marker(desc, 0))
        layout[slot] = (mask, clusters, stride, preamble)
        base = (base + count) % bench.history.capacity
    for slot, (mask, clusters, stride, preamble) in layout.items():
        if not preamble:
            await send_symbol_beats(bench, mask, {a: [] for a in antennas(mask)}, rng)
    await bench.settle()
    assert bench.notes == expected_notes
    # every frame is opened before its first pilot is counted and ends after its last
    assert bench.events == bench.expected_events, "START notices and pilot pulses out of order"
    requests = []
    for slot, (mask, clusters, stride, preamble) in layout.items():
        groups = (clusters * stride + 3) // 4 if preamble else clusters
        for ant in antennas(mask):
            for cluster in range(groups):
                requests.append((ant, slot, cluster))
    rng.shuffle(requests)
    bench.reads = list(requests)
    await bench.settle()
    assert len(bench.read_results) == len(requests)
    for request, lanes in bench.read_results:
        want = bench.history.read(*request)
        for lane, value in enumerate(want):
            if value is not None:
                assert lanes[lane] == value, f"read {request} lane {lane}: {lanes[lane]:#x} != {value:#x}"


@cocotb.test()
async def ls_slot_ring_wrap(dut):
    """Slot numbers handed out in turn past the wrap of 2^SLOT_W, at most 15
    of them live as mrx_map allows, and pilot addresses that wrap around the
    store."""
    bench, rng = await open_bench(dut, 800000, 1)
    capacity = bench.history.capacity
    base = capacity - 37
    expected_notes = []
    num_slots = 1 << int(dut.SLOT_W.value)
    for group in range(4):
        layout = {}
        for index in range(10):
            symbol = 10 * group + index
            slot = (num_slots - 20 + symbol) % num_slots
            clusters = rng.randint(5, 30)
            stride = rng.randint(1, 4)
            desc = symbol_desc(rng, symbol, 1)
            pilots = [random_pilot(rng, bench.num_layer) for _ in range(clusters * stride)]
            expected_notes.append(bench.frame(desc, 0, True, slot, base, stride, pilots))
            await send_symbol_beats(bench, 1, {0: []}, rng)
            layout[slot] = (clusters, stride)
            base = (base + clusters * stride) % capacity
            # A base that does not follow the previous slot must start a word
            if symbol == 3:
                base = capacity - 16
            if symbol % 4 == 3:
                await bench.settle()
        await bench.settle()
        bench.read_results = []
        bench.reads = [(0, slot, c) for slot, (clusters, stride) in layout.items() for c in range(clusters)]
        expected = list(bench.reads)
        await bench.settle()
        assert [r for r, _ in bench.read_results] == expected
        for request, lanes in bench.read_results:
            assert lanes_match(lanes, bench.history.read(*request)), f"read {request}"
    assert bench.notes == expected_notes


def lanes_match(lanes, want):
    """Lanes the model knows must match, and a read past the written pilots is not checked."""
    return all(value is None or got == value for got, value in zip(lanes, want))


async def send_symbol_beats(bench, mask, beats_by_ant, rng):
    """tfit beats of one symbol, antennas ascending, once the map link is idle."""
    bench.tfit.append(lambda: not bench.link)
    for ant, fit, raw, last, empty in tfit_entries(beats_by_ant, mask):
        bench.tfit.append((ant, fit, raw, last, empty))


def tfit_entries(beats_by_ant, mask):
    """The tfit beats of a symbol as (ant, fit, raw, last, empty)."""
    sequence = symbol_beats(beats_by_ant, mask)
    entries = []
    for position, (ant, fit, raw, empty) in enumerate(sequence):
        last = position == len(sequence) - 1 or sequence[position + 1][0] != ant
        entries.append((ant, fit, raw, last, empty))
    return entries


def admit_symbols(bench, rng, descs, window=0):
    """Frames without pilots that admit each symbol, with t as their stride."""
    for desc in descs:
        mask = desc_field(desc, "ANT_MASK")
        for index, ant in enumerate(antennas(mask)):
            bench.frame(desc, ant, index == 0, 0, 0, window, [])


def expect_symbol(desc, beats_by_ant, window):
    """The unit model's CPE of an admitted data symbol."""
    return cpe_symbol(beats_by_ant, desc_field(desc, "ANT_MASK"), window, desc_field(desc, "FIT_MODE"))


def check_forms(forms, results):
    """Sums and choice at every formed CPE of a fitted symbol against the
    model, in symbol order. A symbol without a choice takes every antenna."""
    forms = [form for form in forms if not form["ml"]]
    assert len(forms) == len(results), f"{len(forms)} CPEs formed, {len(results)} expected"
    for number, (form, result) in enumerate(zip(forms, results)):
        assert (form["x"], form["y"]) == result["sums"], \
            f"symbol {number}: sums ({form['x']}, {form['y']}), model {result['sums']}"
        every = True if result["every"] is None else result["every"]
        assert form["every"] == every, f"symbol {number}: every antenna {form['every']}, model {every}"


def check_cpe(observed, sums, linear):
    angle, phasor = observed
    ref_angle, (ref_i, ref_q) = cpe_reference(sums[0], sums[1], linear)
    if linear or sums == (0, 0):
        assert angle == 0 and phasor == 16384, f"forced zero CPE gave {angle}, {phasor:#x}"
        return 0.0
    error = angle_error(angle, ref_angle)
    assert error <= ANGLE_BOUND, f"angle {angle} vs {ref_angle:.2f}"
    pi, pq = unpack_iq(phasor)
    assert abs(pi - ref_i) <= PHASOR_BOUND and abs(pq - ref_q) <= PHASOR_BOUND, \
        f"phasor ({pi}, {pq}) vs ({ref_i:.1f}, {ref_q:.1f})"
    return error


@cocotb.test()
async def ls_cpe_float(dut):
    """CPE of random symbols against the float reference, with forced zeros."""
    bench, rng = await open_bench(dut, 800000, 2)
    bench.ready_rate = 0.5
    full_mask = bench.full_mask
    expected = []
    results = []
    worst = 0.0
    for symbol in range(60):
        mask = rng.randint(1, full_mask)
        linear = symbol % 11 == 5
        window = rng.randint(1, 4)
        desc = symbol_desc(rng, symbol, mask, fit_mode=1 if linear else 0)
        beats_by_ant = {}
        count = 0 if (symbol % 13 == 7 or linear) else rng.randint(1, 40)
        coherent = symbol % 2 == 0
        turn = rng.uniform(-math.pi, math.pi) if symbol % 4 else rng.uniform(-0.2, 0.2)
        for ant in antennas(mask):
            # scales of each antenna apart, and raw estimates that follow
            # their fits or not, so both choices are made
            scale = rng.choice([30, 400, 8000, 32767])
            if coherent:
                beats_by_ant[ant] = channel_beats(rng, count, scale * 0.7, turn, scale * 0.02)
            else:
                beats_by_ant[ant] = [(pack_iq(rng.randint(-scale, scale), rng.randint(-scale, scale)),
                                      pack_iq(rng.randint(-scale, scale), rng.randint(-scale, scale)))
                                     for _ in range(count)]
        result = expect_symbol(desc, beats_by_ant, window)
        results.append(result)
        expected.append((result["sums"], linear))
        admit_symbols(bench, rng, [desc], window)
        await send_symbol_beats(bench, mask, beats_by_ant, rng)
        # mrx_map admits at most 15 symbols ahead of the fits
        if symbol % 12 == 11:
            await bench.settle()
    # a dropped symbol and a preamble get no CPE
    bench.marker(symbol_desc(rng, 90, 1), 0)
    admit_symbols(bench, rng, [symbol_desc(rng, 91, 1, kind=KIND_PREAMBLE)])
    await bench.settle()
    assert int(dut.sts_cpes.value) == len(expected)
    assert len(bench.cpes) == len(expected), f"{len(bench.cpes)} CPEs for {len(expected)} symbols"
    check_forms(bench.forms, results)
    for observed, (sums, linear) in zip(bench.cpes, expected):
        worst = max(worst, check_cpe(observed, sums, linear))
    dut._log.info(f"largest CPE angle error {worst:.2f} LSB of 2^16 per turn")
    quadrants = {(x >= 0, y >= 0) for (x, y), linear in expected if not linear and (x, y) != (0, 0)}
    assert len(quadrants) == 4, f"CPE sums in quadrants {sorted(quadrants)} only"
    choices = {result["every"] for result in results}
    assert choices >= {True, False}, f"random symbols made the choices {choices} only"


def signed_angle(angle):
    """Angle word in radians, in (-pi, pi]."""
    return (angle if angle < 32768 else angle - 65536) * 2 * math.pi / 65536


def phase_error(angle, phase):
    return abs(cmath.phase(cmath.exp(1j * (signed_angle(angle) - phase))))


def wait_for_cpe(bench, number, faults, limit=300):
    """A tfit entry that holds the beats behind it until CPE number has been
    taken, and notes a fault when it has not come within the limit."""
    left = [limit]

    def done():
        if len(bench.cpes) >= number:
            return True
        left[0] -= 1
        if left[0] <= 0:
            faults.append(f"CPE {number} did not leave while the beats after its forming beat waited")
            return True
        return False
    return done


def hold_without_cpe(bench, number, faults, cycles=60):
    """A tfit entry that holds the beats behind it for some cycles and notes a
    fault when CPE number is taken meanwhile."""
    left = [cycles]

    def done():
        left[0] -= 1
        if left[0] > 0:
            return False
        if len(bench.cpes) >= number:
            faults.append(f"CPE {number} left before its forming beat")
        return True
    return done


def send_checked_beats(bench, mask, beats_by_ant, form, number, faults):
    """tfit beats of one symbol that show where its CPE is formed. The beat
    before the forming one is followed by 60 cycles in which the CPE must not
    leave, and the beats after the forming one wait until it has left."""
    bench.tfit.append(lambda: not bench.link)
    entries = tfit_entries(beats_by_ant, mask)
    for position, entry in enumerate(entries):
        if position == form and position:
            bench.tfit.append(hold_without_cpe(bench, number, faults))
        bench.tfit.append(entry)
        if position == form and position < len(entries) - 1:
            bench.tfit.append(wait_for_cpe(bench, number, faults))


def channel_beats(rng, count, gain, phase, noise, offset_after=None, offset=0.0):
    """Fitted line h and raw estimate h*exp(j*phase) plus noise for each pilot.
    The beats from index offset_after on carry an extra phase offset."""
    beats = []
    for index in range(count):
        h = cmath.rect(rng.uniform(0.7, 1.0) * gain, rng.uniform(-math.pi, math.pi))
        turn = offset if offset_after is not None and index >= offset_after else 0.0
        raw = h * cmath.exp(1j * (phase + turn)) + complex(rng.gauss(0, noise), rng.gauss(0, noise))
        beats.append((pack_iq(round(h.real), round(h.imag)),
                      pack_iq(max(-32768, min(32767, round(raw.real))), max(-32768, min(32767, round(raw.imag))))))
    return beats


async def run_checked_symbols(bench, rng, plan):
    """Admit and fit each (desc, beats_by_ant, t) of the plan in turn, with the
    beats held around the forming beat that the model gives. Checks the sums
    and choice of every symbol and returns the model's results and the
    faults seen."""
    faults = []
    results = []
    first_form = len(bench.forms)
    for desc, beats_by_ant, window in plan:
        mask = desc_field(desc, "ANT_MASK")
        result = expect_symbol(desc, beats_by_ant, window)
        admit_symbols(bench, rng, [desc], window)
        number = len(bench.cpes) + 1
        send_checked_beats(bench, mask, beats_by_ant, result["form"], number, faults)
        await bench.settle()
        if len(bench.cpes) != number:
            faults.append(f"{len(bench.cpes)} CPEs where {number} were due")
        results.append(result)
    assert not faults, faults
    check_forms(bench.forms[first_form:], results)
    return results


def alternative_sums(result):
    """The sums of the choice that the rule did not make."""
    lower, high = result["lower"], result["high"]
    if result["every"]:
        return high[0], high[1]
    return lower[0] + high[0], lower[1] + high[1]


def assert_choice_shown(result, observed, margin=64):
    """The CPE must lie far enough from the angle of the other choice that
    the check of its value also shows the choice."""
    other, _ = cpe_reference(*alternative_sums(result), False)
    assert angle_error(observed[0], other) > margin, "the stimulus does not separate the two choices"


def split_phase_symbol(rng, active, window, clusters, gains, phase, spread, noise):
    """Lower antennas turned by phase + spread, the highest antenna's first
    cluster by phase - spread and its later pilots by a wrong phase, so that
    each choice and each forming beat gives another angle."""
    beats_by_ant = {ant: channel_beats(rng, window * clusters, gains[ant], phase + spread, noise)
                    for ant in active[:-1]}
    beats_by_ant[active[-1]] = channel_beats(rng, window * clusters, gains[active[-1]], phase - spread, noise,
                                             offset_after=window, offset=2.5)
    return beats_by_ant


@cocotb.test()
async def ls_cpe_every_antenna(dut):
    """Healthy antennas of similar power with one to four pilots per cluster:
    every antenna takes part, and the CPE leaves from the highest antenna's
    first cluster while its later pilots, which carry a wrong phase, wait."""
    bench, rng = await open_bench(dut, 400000, 12)
    full_mask, active = bench.full_mask, bench.active
    plan = []
    for symbol in range(6):
        window = [1, 2, 4][symbol % 3]
        gains = {ant: rng.uniform(5000, 7000) for ant in active}
        beats_by_ant = split_phase_symbol(rng, active, window, 6, gains, rng.uniform(-0.2, 0.2), 0.02, 5)
        plan.append((symbol_desc(rng, symbol, full_mask, burst_start=symbol == 0), beats_by_ant, window))
    results = await run_checked_symbols(bench, rng, plan)
    assert all(result["every"] for result in results), "the model left out a healthy lower antenna"
    for observed, result in zip(bench.cpes, results):
        check_cpe(observed, result["sums"], False)
        assert_choice_shown(result, observed)


@cocotb.test()
async def ls_cpe_turned(dut):
    """Healthy antennas of similar power whose symbols turn by 0 to 15
    degrees against their fits: every antenna takes part, the CPE is formed
    at the t-th beat of the highest antenna and follows the turn."""
    bench, rng = await open_bench(dut, 400000, 19)
    full_mask, active = bench.full_mask, bench.active
    plan = []
    turns = []
    for symbol, degrees in enumerate([0, 3, 6, 9, 12, 15, -15, -8]):
        window = [4, 2, 1][symbol % 3]
        turn = math.radians(degrees)
        gains = {ant: rng.uniform(5000, 7000) for ant in active}
        beats_by_ant = {ant: channel_beats(rng, window * 6, gains[ant], turn, 20) for ant in active}
        plan.append((symbol_desc(rng, symbol, full_mask, burst_start=symbol == 0), beats_by_ant, window))
        turns.append(turn)
    results = await run_checked_symbols(bench, rng, plan)
    first_high = (len(active) - 1) * 6
    for (_, _, window), result in zip(plan, results):
        assert result["every"], "the model left out a healthy lower antenna"
        assert result["form"] == first_high * window + window - 1, "not formed at the t-th beat"
    for observed, result, turn in zip(bench.cpes, results, turns):
        check_cpe(observed, result["sums"], False)
        assert phase_error(observed[0], turn) < 0.01, f"CPE {signed_angle(observed[0]):.4f} vs {turn:.4f}"


@cocotb.test()
async def ls_cpe_faded_lower(dut):
    """Every antenna below the highest is 40 dB down and carries only noise
    through fits that follow its own pilots, so the CPE is formed from the
    highest antenna alone. Its pilots are precise enough, so the CPE leaves
    at its t-th beat, or at its fourth when t is 2, and follows its phase."""
    bench, rng = await open_bench(dut, 400000, 7)
    full_mask, active = bench.full_mask, bench.active
    weights = line_fit_weights((0, 1, 2))
    plan = []
    phases = []
    for symbol in range(8):
        window = [2, 4][symbol % 2]
        # a CPE that the first cluster measures precisely enough for the second test
        phase = rng.uniform(-0.03, 0.03)
        beats_by_ant = {ant: window_noise_beats(rng, window * 8, 90, weights) for ant in active[:-1]}
        beats_by_ant[active[-1]] = channel_beats(rng, window * 8, 9000, phase, 30, offset_after=max(window, 4),
                                                 offset=2.5)
        plan.append((symbol_desc(rng, symbol, full_mask, burst_start=symbol == 0), beats_by_ant, window))
        phases.append(phase)
    results = await run_checked_symbols(bench, rng, plan)
    assert not any(result["every"] for result in results), "the model kept a faded lower antenna"
    for (_, beats_by_ant, window), result in zip(plan, results):
        beat = max(window, 4)
        assert result["form"] == len(active[:-1]) * window * 8 + beat - 1, f"not formed at beat {beat}"
    for observed, result, phase in zip(bench.cpes, results, phases):
        check_cpe(observed, result["sums"], False)
        assert phase_error(observed[0], phase) < 0.02, f"CPE {signed_angle(observed[0]):.3f} vs {phase:.3f}"


@cocotb.test()
async def ls_cpe_notched_first(dut):
    """Lower antennas 40 dB down are left out, and the highest antenna's first
    cluster is 20 dB below its later ones, as in a deep frequency-selective
    fade. The second test fails at the t-th beat, so the CPE takes the beats
    of the second cluster until P_H * P_H >= 2^12 * Q_H holds and is formed
    there, while the beats after it, which carry a wrong phase, wait."""
    bench, rng = await open_bench(dut, 400000, 18)
    full_mask, active = bench.full_mask, bench.active
    weights = line_fit_weights((0, 1, 2))
    window = 4
    plan = []
    phases = []
    for symbol in range(6):
        phase = rng.uniform(-0.02, 0.02)
        beats_by_ant = {ant: window_noise_beats(rng, window * 6, 90, weights) for ant in active[:-1]}
        high = channel_beats(rng, window, 900, phase, 150)
        high += channel_beats(rng, window, 9000, phase, 30)
        high += channel_beats(rng, window * 4, 9000, phase + 2.5, 30)
        beats_by_ant[active[-1]] = high
        plan.append((symbol_desc(rng, symbol, full_mask, burst_start=symbol == 0), beats_by_ant, window))
        phases.append(phase)
    results = await run_checked_symbols(bench, rng, plan)
    first_high = len(active[:-1]) * window * 6
    for result in results:
        assert not result["every"], "the model kept a faded lower antenna"
        beat = result["form"] - first_high + 1
        assert window < beat <= 2 * window, f"formed at beat {beat} of the highest antenna, not in its second cluster"
    for observed, result, phase in zip(bench.cpes, results, phases):
        check_cpe(observed, result["sums"], False)
        assert phase_error(observed[0], phase) < 0.02, f"CPE {signed_angle(observed[0]):.3f} vs {phase:.3f}"


@cocotb.test()
async def ls_cpe_low_snr(dut):
    """Antennas of similar fit power whose raw estimates are 13 dB above the
    noise: the lower antennas pass P_L >= 8 * E_L, every antenna takes part,
    and the CPE still leaves from the highest antenna's first cluster."""
    bench, rng = await open_bench(dut, 400000, 13)
    full_mask, active = bench.full_mask, bench.active
    plan = []
    for symbol in range(6):
        window = [2, 4, 1][symbol % 3]
        gains = {ant: rng.uniform(2800, 3200) for ant in active}
        beats_by_ant = split_phase_symbol(rng, active, window, 6, gains, rng.uniform(-0.2, 0.2), 0.05, 400)
        plan.append((symbol_desc(rng, symbol, full_mask, burst_start=symbol == 0), beats_by_ant, window))
    results = await run_checked_symbols(bench, rng, plan)
    assert all(result["every"] for result in results), "the model left out a lower antenna of similar power"
    for observed, result in zip(bench.cpes, results):
        check_cpe(observed, result["sums"], False)


def exact_beats(count, amplitude, turn):
    """Beats with fit (amplitude, 0), so p is exact, and a raw estimate turned
    by the given angle."""
    raw = cmath.rect(amplitude, turn)
    return [(pack_iq(amplitude, 0), pack_iq(round(raw.real), round(raw.imag)))] * count


def offset_beats(count, amplitude, offset):
    """Beats with fit (amplitude, 0) and raw estimate (amplitude, offset), so
    that p and e are exact."""
    return [(pack_iq(amplitude, 0), pack_iq(amplitude, offset))] * count


@cocotb.test()
async def ls_cpe_power_ratio(dut):
    """Both bounds of the first test: fit power per beat of the highest
    antenna's first cluster at, just above and just below 16 times that of
    the lower antennas, and P_L at and just below 8 * E_L. The lower antennas
    have several lengths, the highest antenna is once shorter than t, and its
    strong later beats must not enter the test."""
    bench, rng = await open_bench(dut, 400000, 17)
    full_mask, active = bench.full_mask, bench.active
    # (lower amplitude and offset, highest amplitude, t, lower count, highest count, every antenna)
    cases = [
        (256, 64, 1024, 2, 24, 12, True),    # p of 256 and 4096, exactly 16
        (255, 64, 1024, 2, 24, 12, False),   # p of 254, just above 16
        (257, 64, 1024, 4, 24, 12, True),    # p of 258, just below 16
        (255, 64, 1024, 4, 9, 12, False),
        (256, 64, 1024, 4, 40, 3, True),     # highest antenna shorter than t
        (255, 64, 1024, 4, 40, 3, False),
        (256, 91, 512, 2, 24, 12, True),     # e of 32, P_L exactly 8 * E_L
        (256, 92, 512, 2, 24, 12, False),    # e of 33
        (256, 64, 1024, 1, 5, 9, True),
        (255, 64, 1024, 1, 5, 9, False),
    ]
    plan = []
    for symbol, (amplitude, offset, high_amplitude, window, lower_count, high_count, _) in enumerate(cases):
        beats_by_ant = {}
        for index, ant in enumerate(active[:-1]):
            beats_by_ant[ant] = offset_beats(lower_count + index, amplitude, offset)
        # raw equal to fit: u and Q_H are 0, so the second test holds from the fourth beat
        high = offset_beats(min(max(window, 4), high_count), high_amplitude, 0)
        high += exact_beats(high_count - len(high), 8000, 2.0)
        beats_by_ant[active[-1]] = high
        plan.append((symbol_desc(rng, symbol, full_mask), beats_by_ant, window))
    results = await run_checked_symbols(bench, rng, plan)
    assert [result["every"] for result in results] == [case[-1] for case in cases], \
        [result["every"] for result in results]
    for observed, result in zip(bench.cpes, results):
        check_cpe(observed, result["sums"], False)
        assert_choice_shown(result, observed)


def line_fit_weights(times):
    """Intercept weights at t = 0 of a line fit through the given times."""
    design = np.array([[1.0, t] for t in times])
    return (np.linalg.inv(design.T @ design) @ design.T)[0]


def window_noise_beats(rng, count, noise, weights):
    """Pure-noise beats whose fit is a line through the own pilot and the
    other window terms, each term an independent noise sample."""
    beats = []
    for _ in range(count):
        terms = [complex(rng.gauss(0, noise), rng.gauss(0, noise)) for _ in weights]
        fit = sum(w * term for w, term in zip(weights, terms))
        beats.append((pack_iq(round(fit.real), round(fit.imag)), pack_iq(round(terms[0].real), round(terms[0].imag))))
    return beats


@cocotb.test()
async def ls_cpe_cut_window(dut):
    """Lower antennas of pure noise through fits that give the own pilot the
    weight w, with a strong highest antenna and the densest pilots of the
    build's largest symbol (four per cluster). The fits follow the noise of
    their own pilots, so every lower term points near angle 0, but their fit
    power per beat is far below 1/16 of the highest antenna's, so they are
    left out. The large build uses three equally spaced window terms
    (w = 5/6), the small build terms at t = 0, 3 and 4 (w = 25/26)."""
    bench, rng = await open_bench(dut, 600000, 16)
    full_mask, active = bench.full_mask, bench.active
    count = 1 << (bench.log2_max - 2)
    window = 4
    times = (0, 1, 2) if bench.num_ant == 4 else (0, 3, 4)
    weights = line_fit_weights(times)
    plan = []
    phases = []
    for symbol in range(2):
        phase = rng.uniform(-0.03, 0.03)
        beats_by_ant = {ant: window_noise_beats(rng, count, 200, weights) for ant in active[:-1]}
        beats_by_ant[active[-1]] = channel_beats(rng, count, 9000, phase, 30)
        plan.append((symbol_desc(rng, symbol, full_mask, burst_start=symbol == 0), beats_by_ant, window))
        phases.append(phase)
    results = await run_checked_symbols(bench, rng, plan)
    assert not any(result["every"] for result in results), "the model kept the noise of the lower antennas"
    for observed, result, phase in zip(bench.cpes, results, phases):
        lower_x = result["lower"][0]
        assert lower_x > 0, f"the lower terms sum to X = {lower_x}, not towards angle 0"
        check_cpe(observed, result["sums"], False)
        assert phase_error(observed[0], phase) < 0.02, f"CPE {signed_angle(observed[0]):.3f} vs {phase:.3f}"


@cocotb.test()
async def ls_cpe_pilot_free(dut):
    """Symbols whose row carries no pilot and symbols in FIT_MODE 1 send one
    empty beat per antenna. Their CPE, an exact zero, is formed at the first
    of them, so it must leave while the empty beats of the other antennas
    wait. They sit between symbols with pilots and a phase."""
    bench, rng = await open_bench(dut, 400000, 15)
    full_mask, active = bench.full_mask, bench.active
    plan = []
    kinds = ["pilots", "free", "pilots", "linear", "free", "pilots", "linear"]
    for symbol, kind in enumerate(kinds):
        if kind == "pilots":
            gains = {ant: 6000 for ant in active}
            beats_by_ant = split_phase_symbol(rng, active, 2, 8, gains, 0.05, 0.0, 5)
            window = 2
        else:
            beats_by_ant = {}
            window = 0 if kind == "free" else 2
        desc = symbol_desc(rng, symbol, full_mask, fit_mode=1 if kind == "linear" else 0, burst_start=symbol == 3)
        plan.append((desc, beats_by_ant, window))
    results = await run_checked_symbols(bench, rng, plan)
    for kind, result in zip(kinds, results):
        assert (result["form"] == 0) == (kind != "pilots"), f"{kind}: formed at beat {result['form']}"
    for observed, result, kind in zip(bench.cpes, results, kinds):
        check_cpe(observed, result["sums"], kind == "linear")
        if kind != "pilots":
            assert observed == (0, 16384), f"{kind}: CPE {observed}"


@cocotb.test()
async def ls_cpe_empty_first_beat(dut):
    """An empty highest antenna after lower antennas with pilots forms the
    CPE of the lower antennas at its empty beat. An empty lowest antenna is
    the symbol's first beat, so it forms a zero CPE at once, and an empty
    antenna between others leaves the rule to the rest."""
    bench, rng = await open_bench(dut, 200000, 10)
    full_mask, active = bench.full_mask, bench.active
    strong = [(fit, raw) for fit, raw in channel_beats(rng, 3, 8000, 0.1, 20)]
    plan = [
        (symbol_desc(rng, 0, full_mask), {ant: ([] if ant == active[-1] else strong) for ant in active}, 2),
        (symbol_desc(rng, 1, full_mask), {ant: ([] if ant == active[0] else strong) for ant in active}, 2),
        (symbol_desc(rng, 2, full_mask), {ant: ([] if ant == active[0] else strong) for ant in active}, 1),
    ]
    if len(active) > 2:
        plan.append((symbol_desc(rng, 3, full_mask), {ant: ([] if ant == active[1] else strong) for ant in active}, 2))
    results = await run_checked_symbols(bench, rng, plan)
    assert results[0]["every"] and results[0]["high"][5] == 0 and results[0]["sums"] != (0, 0)
    assert results[0]["form"] == len(active) * len(strong) - len(strong)
    assert results[1]["form"] == 0 and results[1]["sums"] == (0, 0)
    for observed, result in zip(bench.cpes, results):
        check_cpe(observed, result["sums"], False)


@cocotb.test()
async def ls_cpe_bursts_dr02(dut):
    """Back-to-back bursts of two users with their own channels and a phase
    error per symbol. Every CPE follows the symbol's phase, whether the
    model lets every antenna take part or not."""
    bench, rng = await open_bench(dut, 800000, 3)
    full_mask, active = bench.full_mask, bench.active
    symbol = 0
    for burst in range(2):
        # skip symbols before the burst leave the unit idle
        await ClockCycles(dut.clk, 300)
        gains = {ant: rng.uniform(2000, 9000) for ant in active}
        if burst:
            gains[active[0]] = 150
        for position in range(4):
            phase = rng.uniform(-0.25, 0.25)
            window = 2
            desc = symbol_desc(rng, symbol, full_mask, burst_start=position == 0)
            beats_by_ant = {ant: channel_beats(rng, 24, gains[ant], phase, 30) for ant in active}
            (result,) = await run_checked_symbols(bench, rng, [(desc, beats_by_ant, window)])
            check_cpe(bench.cpes[-1], result["sums"], False)
            measured = signed_angle(bench.cpes[-1][0])
            assert abs(measured - phase) < 0.05, f"burst {burst} symbol {position}: {measured:.3f} vs {phase:.3f}"
            symbol += 1


@cocotb.test()
async def ls_cpe_rounding(dut):
    """Terms whose fraction decides the angle: each product sum is 150 or
    -150, or exactly 128 or -128, so every term rounds away from its floor."""
    bench, rng = await open_bench(dut, 200000, 8)
    cases = [
        # (fit, raw): X and Y terms of 150 and 150, 150 and -150, 128 and -128
        [(pack_iq(150, 0), pack_iq(1, 1))] * 6,
        [(pack_iq(150, 0), pack_iq(1, -1))] * 6,
        [(pack_iq(128, 0), pack_iq(1, -1))] * 5,
        [(pack_iq(0, 150), pack_iq(-1, 1))] * 3 + [(pack_iq(75, 0), pack_iq(2, 2))] * 2,
    ]
    expected = []
    top = bench.num_ant - 1
    for symbol, beats in enumerate(cases):
        mask = 1 << top
        admit_symbols(bench, rng, [symbol_desc(rng, symbol, mask)], 2)
        await send_symbol_beats(bench, mask, {top: beats}, rng)
        expected.append(cpe_sums({top: beats}, mask, 2))
    await bench.settle()
    assert expected[0] == (6, 6) and expected[1] == (6, -6) and expected[2] == (5, 0), expected
    assert len(bench.cpes) == len(expected), f"{len(bench.cpes)} CPEs for {len(expected)} symbols"
    assert [(form["x"], form["y"]) for form in bench.forms] == expected
    for observed, sums in zip(bench.cpes, expected):
        check_cpe(observed, sums, False)


@cocotb.test()
async def ls_cpe_one_antenna(dut):
    """One active antenna, each in turn: every beat is summed, past t too, and
    the CPE leaves at its last beat. The terms are small, so each one counts."""
    bench, rng = await open_bench(dut, 200000, 9)
    expected = []
    for symbol, ant in enumerate(range(bench.num_ant)):
        mask = 1 << ant
        beats = [(pack_iq(rng.randint(100, 200), rng.randint(-200, 200)), pack_iq(rng.randint(-2, 2), rng.randint(-2, 2)))
                 for _ in range(rng.randint(10, 30))]
        admit_symbols(bench, rng, [symbol_desc(rng, symbol, mask)], 2)
        count_before = len(bench.cpes)
        bench.tfit.append(lambda: not bench.link)
        for fit, raw in beats[:-1]:
            bench.tfit.append((ant, fit, raw, False, False))
        await bench.settle()
        assert len(bench.cpes) == count_before, f"CPE of antenna {ant} left before its last beat"
        last_fit, last_raw = beats[-1]
        bench.tfit.append((ant, last_fit, last_raw, True, False))
        await bench.settle()
        assert len(bench.cpes) == count_before + 1, f"no CPE after the last beat of antenna {ant}"
        result = cpe_symbol({ant: beats}, mask, 2)
        assert result["form"] == len(beats) - 1
        expected.append(result["sums"])
    assert [(form["x"], form["y"]) for form in bench.forms] == expected
    for observed, sums in zip(bench.cpes, expected):
        check_cpe(observed, sums, False)


async def beat_and_cpe_cycles(dut, events, limit):
    """Cycle of every tfit beat and of every rise of ls_eq_cpe_valid, a beat
    counted in the cycle in which it is presented."""
    cycle = 0
    previous = 0
    for _ in range(limit):
        await RisingEdge(dut.clk)
        await ReadOnly()
        cycle += 1
        if int(dut.tfit_ls_valid.value):
            events.append(("beat", cycle - 1))
        valid = int(dut.ls_eq_cpe_valid.value)
        if valid and not previous:
            events.append(("cpe", cycle))
        previous = valid


@cocotb.test()
async def ls_cpe_delay(dut):
    """The cycle in which the CPE is offered, counted from the beat that forms
    it: a CPE of every antenna and one of the highest antenna's first cluster
    alone, each with its highest antenna's beats right behind the last lower
    beat and 20 cycles later, one formed past the first cluster by the second
    test, one formed at an empty first beat and one of a single antenna."""
    bench, rng = await open_bench(dut, 100000, 11)
    full_mask, active = bench.full_mask, bench.active
    events = []
    cocotb.start_soon(beat_and_cpe_cycles(dut, events, 40000))
    weights = line_fit_weights((0, 1, 2))
    cases = []

    def entries_with_gap(beats_by_ant, mask, gap):
        """The tfit beats with gap idle cycles before the highest antenna's first."""
        entries = tfit_entries(beats_by_ant, mask)
        if gap:
            left = [gap]

            def done():
                left[0] -= 1
                return left[0] <= 0
            top = antennas(mask)[-1]
            entries.insert(next(i for i, entry in enumerate(entries) if entry[0] == top), done)
        return entries

    healthy = {ant: channel_beats(rng, 8, 6000, 0.1, 5) for ant in active}
    faded = {ant: window_noise_beats(rng, 8, 90, weights) for ant in active[:-1]}
    faded[active[-1]] = channel_beats(rng, 8, 9000, 0.01, 30)
    notched = dict(faded)
    notched[active[-1]] = channel_beats(rng, 2, 900, 0.01, 150) + channel_beats(rng, 6, 9000, 0.01, 30)
    # (name, mask, beats, t, gap, every antenna, beat of the highest antenna that forms)
    plan = [("every antenna at once", full_mask, healthy, 1, 0, True, 1),
            ("every antenna after a gap", full_mask, healthy, 2, 20, True, 2),
            ("first cluster at once", full_mask, faded, 4, 0, False, 4),
            ("first cluster after a gap", full_mask, faded, 2, 20, False, 4),
            ("past the first cluster", full_mask, notched, 2, 0, False, None),
            ("empty first beat", full_mask, {}, 0, 0, None, None),
            ("one antenna", 1, {0: channel_beats(rng, 12, 6000, -0.5, 5)}, 2, 0, None, None)]
    for symbol, (name, mask, beats_by_ant, window, gap, every, beat) in enumerate(plan):
        desc = symbol_desc(rng, symbol, mask, burst_start=True)
        result = expect_symbol(desc, beats_by_ant, window)
        assert result["every"] == every, f"{name}: the model chose {result['every']}"
        first_high = sum(len(beats_by_ant.get(ant, [])) for ant in antennas(mask)[:-1])
        if beat is not None:
            assert result["form"] == first_high + beat - 1, f"{name}: formed at {result['form']}"
        if name == "past the first cluster":
            assert result["form"] > first_high + window - 1, f"{name}: formed within the first cluster"
        admit_symbols(bench, rng, [desc], window)
        await bench.settle()
        first = len(events)
        bench.tfit += entries_with_gap(beats_by_ant, mask, gap)
        await bench.settle()
        cases.append((name, result, events[first:]))
        check_cpe(bench.cpes[-1], result["sums"], False)

    for name, result, seen in cases:
        beats = [event[1] for event in seen if event[0] == "beat"]
        rises = [event[1] for event in seen if event[0] == "cpe"]
        assert len(rises) == 1, f"{name}: {len(rises)} CPEs offered"
        forming = beats[result["form"]]
        dut._log.info(f"{name}: CPE offered {rises[0] - forming} cycles after its forming beat")
        assert rises[0] == forming + CPE_DELAY, \
            f"{name}: CPE offered {rises[0] - forming} cycles after its forming beat, {CPE_DELAY} expected"


@cocotb.test()
async def ls_reset_under_traffic(dut):
    """Reset in mid-frame and mid-CPE, then traffic from the first cycle after reset."""
    bench, rng = await open_bench(dut, 500000, 4)
    desc = symbol_desc(rng, 0, 1)
    bench.frame(desc, 0, True, 0, 0, 4, [random_pilot(rng, bench.num_layer) for _ in range(200)])
    await send_symbol_beats(bench, 1, {0: [(pack_iq(100, 0), pack_iq(0, 100))] * 50}, rng)
    await ClockCycles(dut.clk, 60)
    await FallingEdge(dut.clk)
    # traffic queued now leaves in the first cycle after the reset
    bench.link = []
    bench.tfit = []
    bench.history = History(bench.num_ant, bench.log2_max)
    desc = symbol_desc(rng, 1, 1)
    expected = [bench.frame(desc, 0, True, 3, 100, 2, [random_pilot(rng, bench.num_layer) for _ in range(10)])]
    beats = [(pack_iq(1000, 0), pack_iq(0, 1000))] * 3
    await send_symbol_beats(bench, 1, {0: beats}, rng)
    await bench.reset(cycles=2)
    bench.notes = []
    bench.cpes = []
    bench.read_results = []
    await bench.settle()
    assert bench.notes == expected
    assert len(bench.cpes) == 1
    check_cpe(bench.cpes[0], cpe_sums({0: beats}, 1, 2), False)
    bench.reads = [(0, 3, c) for c in range(5)]
    await bench.settle()
    for request, lanes in bench.read_results:
        assert lanes_match(lanes, bench.history.read(*request)), f"read {request}"


def ml_frame_beats(bench, desc, ant, first, pilots):
    """The ML link beats that one FIT_MODE 2 frame must give."""
    beats = [(BEAT_START, ant, desc, int(first))]
    for layer, seq, data in pilots:
        rboost = desc_field(desc, "RBOOST1" if layer else "RBOOST0")
        beats.append((BEAT_PILOT, ant, layer if bench.num_layer > 1 else 0, raw_estimate(data, seq, rboost)))
    beats.append((BEAT_END, ant, desc))
    return beats


@cocotb.test()
async def ls_ml_link(dut):
    """FIT_MODE 2 frames and markers reach mrx_ffit with their raw estimates, other modes do not."""
    bench, rng = await open_bench(dut, 500000, 7)
    full_mask = bench.full_mask
    expected = []
    base = 0
    for symbol, (kind, fit_mode, count) in enumerate([(KIND_PREAMBLE, 2, 48), (KIND_DATA, 0, 8), (KIND_DATA, 2, 12),
                                                      (KIND_PREAMBLE, 2, 0), (KIND_DATA, 2, 5)]):
        desc = symbol_desc(rng, symbol, full_mask, kind, fit_mode)
        for index, ant in enumerate(antennas(full_mask)):
            pilots = [random_pilot(rng, bench.num_layer) for _ in range(count)]
            bench.frame(desc, ant, index == 0, symbol, base, 16 if kind == KIND_PREAMBLE else 2, pilots)
            if fit_mode == 2:
                expected += ml_frame_beats(bench, desc, ant, index == 0, pilots)
        base += count
        if symbol == 2:
            bench.marker(desc, 0)
            expected.append((BEAT_MARKER, 0, with_drop(desc)))
        if kind == KIND_DATA:
            await send_symbol_beats(bench, full_mask, {a: [] for a in antennas(full_mask)}, rng)
            if fit_mode == 2:
                bench.ml_sums.append((0, 0))
    await bench.settle()
    assert bench.ml_beats == expected, f"{len(bench.ml_beats)} beats, {len(expected)} expected"


@cocotb.test()
async def ls_ml_cpe(dut):
    """ML data symbols take their CPE from the sums of mrx_ffit, in symbol order with fitted symbols."""
    bench, rng = await open_bench(dut, 500000, 8)
    full_mask = bench.full_mask
    expected = []
    for symbol in range(6):
        ml_mode = symbol % 3 != 2
        desc = symbol_desc(rng, symbol, full_mask, KIND_DATA, 2 if ml_mode else 0)
        for index, ant in enumerate(antennas(full_mask)):
            bench.frame(desc, ant, index == 0, symbol, symbol * 8, 2, [random_pilot(rng, bench.num_layer)
                                                                      for _ in range(8)])
        if ml_mode:
            await send_symbol_beats(bench, full_mask, {a: [] for a in antennas(full_mask)}, rng)
            sums = (rng.randint(-(1 << 34), 1 << 34), rng.randint(-(1 << 34), 1 << 34)) if symbol else (0, 0)
            if symbol == 4:
                # X of every pilot of four antennas at full scale, beyond 36 bits
                sums = (1 << 35, -(1 << 35) + rng.randint(0, 1 << 30))
            expected.append(sums)
            # the sums of the first symbols come after the next symbol's tfit beats
            bench.ml_sums.append(lambda: not bench.tfit)
            bench.ml_sums.append(sums)
        else:
            beats = {a: [(pack_iq(rng.randint(-4000, 4000), rng.randint(-4000, 4000)),
                          pack_iq(rng.randint(-4000, 4000), rng.randint(-4000, 4000))) for _ in range(3)]
                     for a in antennas(full_mask)}
            await send_symbol_beats(bench, full_mask, beats, rng)
            expected.append(expect_symbol(desc, beats, 2)["sums"])
    await bench.settle()
    assert len(bench.cpes) == len(expected), f"{len(bench.cpes)} CPEs, {len(expected)} expected"
    for observed, sums in zip(bench.cpes, expected):
        check_cpe(observed, sums, False)


# ----------------------------------------------------------------------------
# Deep queues of the CPE path
# ----------------------------------------------------------------------------
QUEUE_DEPTH = 256
CPE_IDLE = {
    "symbol_valid": 0, "symbol_mask": 0, "symbol_linear": 0, "symbol_ml": 0, "symbol_window": 0, "beat_valid": 0, "beat_ant": 0,
    "beat_fit": 0, "beat_raw": 0, "beat_last": 0, "beat_empty": 0, "ml_valid": 0, "ml_x": 0, "ml_y": 0,
    "cpe_ready": 1,
}


async def collect_cpes(dut, cpes):
    while True:
        await FallingEdge(dut.clk)
        if int(dut.cpe_valid.value) and int(dut.cpe_ready.value):
            cpes.append((int(dut.cpe_angle.value), int(dut.cpe_phasor.value)))


async def push_symbol(dut, mask, linear, ml, window=2):
    """One admitted data symbol, returning the overflow flag and level seen with the push."""
    await FallingEdge(dut.clk)
    dut.symbol_valid.value = 1
    dut.symbol_mask.value = mask
    dut.symbol_window.value = window
    dut.symbol_linear.value = int(linear)
    dut.symbol_ml.value = int(ml)
    await Timer(1, "ps")
    flags = int(dut.queue_overflow.value), int(dut.symbol_level.value)
    await FallingEdge(dut.clk)
    dut.symbol_valid.value = 0
    return flags


async def push_sums(dut, sums):
    """One pair of ML sums, returning the ready seen with the push."""
    await FallingEdge(dut.clk)
    dut.ml_valid.value = 1
    dut.ml_x.value = sums[0] & ((1 << 37) - 1)
    dut.ml_y.value = sums[1] & ((1 << 37) - 1)
    await Timer(1, "ps")
    ready = int(dut.ml_ready.value)
    await FallingEdge(dut.clk)
    dut.ml_valid.value = 0
    return ready


async def send_beats(dut, mask, beats_by_ant):
    """tfit beats of one symbol, antennas ascending, one per clock."""
    for ant in antennas(mask):
        beats = beats_by_ant[ant]
        items = [(0, 0, True, True)] if not beats else [
            (fit, raw, index == len(beats) - 1, False) for index, (fit, raw) in enumerate(beats)]
        for fit, raw, last, empty in items:
            await FallingEdge(dut.clk)
            dut.beat_valid.value = 1
            dut.beat_ant.value = ant
            dut.beat_fit.value = fit
            dut.beat_raw.value = raw
            dut.beat_last.value = int(last)
            dut.beat_empty.value = int(empty)
    await FallingEdge(dut.clk)
    dut.beat_valid.value = 0


async def wait_cpes(dut, cpes, count, limit=20000):
    for _ in range(limit):
        if len(cpes) >= count:
            return
        await FallingEdge(dut.clk)
    raise AssertionError(f"{len(cpes)} CPEs after {limit} clocks, {count} expected")


@cocotb.test()
async def ls_queues_full_depth(dut):
    """The symbol queue and the ML-sums queue of mrx_ls_cpe filled to 256.

    Each queue reports its level, a push into a full queue is refused, and
    every entry comes out once and in order, which the CPEs of the symbols
    show against the model.
    """
    rng = random.Random(SEED + 11)
    await mrx_bench.start(dut, 400000, idle=CPE_IDLE)
    cpes = []
    cocotb.start_soon(collect_cpes(dut, cpes))
    full_mask = 0xF

    # Symbol queue: fitted and linear symbols, every push at once
    symbols = []
    for number in range(QUEUE_DEPTH):
        mask = rng.randint(1, full_mask)
        linear = rng.random() < 0.2
        beats_by_ant = {}
        for ant in antennas(mask):
            count = rng.choice([0, 1, 3, 6])
            beats_by_ant[ant] = [(pack_iq(rng.randint(-9000, 9000), rng.randint(-9000, 9000)),
                                  pack_iq(rng.randint(-9000, 9000), rng.randint(-9000, 9000)))
                                 for _ in range(count)]
        # the window of the symbol is part of its queue entry
        window = rng.randint(1, 4)
        symbols.append((mask, linear, beats_by_ant, cpe_sums(beats_by_ant, mask, window, FIT_LINEAR if linear else 0)))
        overflow, level = await push_symbol(dut, mask, linear, False, window)
        assert not overflow and level == number, f"push {number}: overflow {overflow}, level {level}"
    await ClockCycles(dut.clk, 8)
    assert int(dut.symbol_level.value) == QUEUE_DEPTH, f"level {int(dut.symbol_level.value)} when full"
    overflow, level = await push_symbol(dut, full_mask, False, False)
    assert overflow and level == QUEUE_DEPTH, f"push into the full queue: overflow {overflow}, level {level}"
    await ClockCycles(dut.clk, 4)
    assert int(dut.symbol_level.value) == QUEUE_DEPTH, "the refused push changed the level"
    assert not cpes

    for number, (mask, _, beats_by_ant, _) in enumerate(symbols):
        await send_beats(dut, mask, beats_by_ant)
        if number == 0:
            await ClockCycles(dut.clk, 4)
            assert int(dut.symbol_level.value) == QUEUE_DEPTH - 1
    await wait_cpes(dut, cpes, QUEUE_DEPTH)
    await ClockCycles(dut.clk, 200)
    assert len(cpes) == QUEUE_DEPTH, f"{len(cpes)} CPEs for {QUEUE_DEPTH} symbols"
    assert int(dut.symbol_level.value) == 0 and not int(dut.orphan_beat.value)
    for observed, (_, linear, _, sums) in zip(cpes, symbols):
        check_cpe(observed, sums, linear)

    # ML-sums queue: the sums of 256 ML symbols arrive before any beat
    cpes.clear()
    ml_symbols = []
    for number in range(QUEUE_DEPTH):
        mask = rng.randint(1, full_mask)
        sums = (rng.randint(-(1 << 34), 1 << 34), rng.randint(-(1 << 34), 1 << 34))
        ml_symbols.append((mask, sums))
        overflow, _ = await push_symbol(dut, mask, False, True)
        assert not overflow
        ready = await push_sums(dut, sums)
        assert ready, f"ML sums {number} refused below the depth"
    await ClockCycles(dut.clk, 8)
    assert int(dut.sums_level.value) == QUEUE_DEPTH, f"ML-sums level {int(dut.sums_level.value)} when full"
    refused = (rng.randint(1, 1 << 30), rng.randint(1, 1 << 30))
    ready = await push_sums(dut, refused)
    assert not ready, "a push into the full ML-sums queue was taken"
    await ClockCycles(dut.clk, 4)
    assert int(dut.sums_level.value) == QUEUE_DEPTH, "the refused push changed the ML-sums level"

    for mask, _ in ml_symbols:
        await send_beats(dut, mask, {ant: [] for ant in antennas(mask)})
    await wait_cpes(dut, cpes, QUEUE_DEPTH)

    # One more symbol and its own sums: the refused pair never appears
    last_sums = (-(rng.randint(1, 1 << 30)), rng.randint(1, 1 << 30))
    ml_symbols.append((1, last_sums))
    await push_symbol(dut, 1, False, True)
    assert await push_sums(dut, last_sums)
    await send_beats(dut, 1, {0: []})
    await wait_cpes(dut, cpes, QUEUE_DEPTH + 1)
    await ClockCycles(dut.clk, 200)
    assert len(cpes) == QUEUE_DEPTH + 1, f"{len(cpes)} CPEs for {QUEUE_DEPTH + 1} ML symbols"
    assert int(dut.sums_level.value) == 0 and int(dut.symbol_level.value) == 0
    for observed, (_, sums) in zip(cpes, ml_symbols):
        check_cpe(observed, sums, False)


# ----------------------------------------------------------------------------
# pytest entry points
# ----------------------------------------------------------------------------
SOURCES = [
    "rtl/common/mrx_clock_gate.v",
    "rtl/common/mrx_clock_gate_hold.v",
    "rtl/common/mrx_fifo.v",
    "rtl/common/mrx_lzc.v",
    "rtl/common/mrx_cordic.v",
    "rtl/common/mrx_ram_1r1w.v",
    "rtl/common/mrx_ram_1r1w_macro.v",
    "rtl/common/mrx_ram_sp.v",
    "rtl/common/mrx_ram_sp_macro.v",
] + [str(p) for p in mrx_runner.filelist("ls/ls.f")]
CHECKERS = ["dv/sva/mrx_ls_checker.sv", "dv/sva/mrx_ls_hist_checker.sv"]


QUEUE_TESTS = ["ls_queues_full_depth"]


@pytest.mark.parametrize("build", ["large", "small"])
def test_ls(build):
    parameters = mrx_runner.LARGE if build == "large" else mrx_runner.SMALL
    mrx_runner.run(
        toplevel="mrx_ls",
        sources=SOURCES,
        test_module=sys.modules[__name__],
        build_name=f"ls_{build}",
        parameters=parameters,
        checkers=CHECKERS,
        testcase=[name for name in mrx_runner.testcases(__file__) if name not in QUEUE_TESTS],
    )


def test_ls_queues():
    """mrx_ls_cpe alone, which has no build parameter, with its operand checker."""
    mrx_runner.run(
        toplevel="mrx_ls_cpe",
        sources=SOURCES,
        test_module=sys.modules[__name__],
        build_name="ls_cpe",
        checkers=["dv/sva/mrx_ls_checker.sv"],
        testcase=QUEUE_TESTS,
    )
