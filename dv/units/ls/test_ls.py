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
    CpeRule,
    History,
    angle_error,
    cpe_reference,
    cpe_sums,
    pack_iq,
    raw_estimate,
    unpack_iq,
)
from model_map import KIND_DATA, KIND_PREAMBLE, desc_field, pack_desc, with_drop  # noqa: E402

SEED = int(os.environ.get("MRX_SEED", "1"))
BEAT_PILOT, BEAT_START, BEAT_END, BEAT_MARKER = 0, 1, 2, 3
ANGLE_BOUND = 4
PHASOR_BOUND = 8
CPE_DELAY = 23
DECISION_DELAY = 4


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
        self.rule = CpeRule()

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


async def send_symbol_beats(bench, mask, beats_by_ant, rng, hold_last_until=None):
    """tfit beats of one symbol, antennas ascending. The beats of the last
    antenna after its first may wait for a CPE."""
    active = antennas(mask)
    bench.tfit.append(lambda: not bench.link)
    for ant in active:
        beats = beats_by_ant[ant]
        if not beats:
            bench.tfit.append((ant, 0, 0, True, True))
            continue
        for index, (fit, raw) in enumerate(beats):
            bench.tfit.append((ant, fit, raw, index == len(beats) - 1, False))
            if hold_last_until is not None and ant == active[-1] and len(active) > 1 and index == 0:
                bench.tfit.append(hold_last_until)


def admit_symbols(bench, rng, descs):
    for desc in descs:
        mask = desc_field(desc, "ANT_MASK")
        for index, ant in enumerate(antennas(mask)):
            bench.frame(desc, ant, index == 0, 0, 0, 0, [])


def expect_symbol(bench, desc, beats_by_ant):
    """Sums and early or late CPE of an admitted data symbol by the unit model."""
    mask = desc_field(desc, "ANT_MASK")
    flat = [(ant, fit, raw) for ant in antennas(mask) for fit, raw in beats_by_ant.get(ant, [])]
    return bench.rule.symbol(flat, mask, desc_field(desc, "FIT_MODE"), desc_field(desc, "BURST_START"))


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
    descs = []
    expected = []
    worst = 0.0
    for symbol in range(60):
        mask = rng.randint(1, full_mask)
        linear = symbol % 11 == 5
        desc = symbol_desc(rng, symbol, mask, fit_mode=1 if linear else 0)
        descs.append(desc)
        scale = rng.choice([30, 400, 8000, 32767])
        beats_by_ant = {}
        for ant in antennas(mask):
            count = 0 if (symbol % 13 == 7) else rng.randint(0, 40)
            beats_by_ant[ant] = [(pack_iq(rng.randint(-scale, scale), rng.randint(-scale, scale)),
                                  pack_iq(rng.randint(-scale, scale), rng.randint(-scale, scale)))
                                 for _ in range(count)]
        expected.append((expect_symbol(bench, desc, beats_by_ant)[0], linear))
        admit_symbols(bench, rng, [desc])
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
    for observed, (sums, linear) in zip(bench.cpes, expected):
        worst = max(worst, check_cpe(observed, sums, linear))
    dut._log.info(f"largest CPE angle error {worst:.2f} LSB of 2^16 per turn")
    quadrants = {(x >= 0, y >= 0) for (x, y), linear in expected if not linear and (x, y) != (0, 0)}
    assert len(quadrants) == 4, f"CPE sums in quadrants {sorted(quadrants)} only"


def signed_angle(angle):
    """Angle word in radians, in (-pi, pi]."""
    return (angle if angle < 32768 else angle - 65536) * 2 * math.pi / 65536


def wait_for_cpe(bench, number, faults, limit=300):
    """A tfit entry that holds the beats behind it until CPE number has been
    taken, and notes a fault when it has not come within the limit."""
    left = [limit]

    def done():
        if len(bench.cpes) >= number:
            return True
        left[0] -= 1
        if left[0] <= 0:
            faults.append(f"CPE {number} did not leave while later beats of the highest antenna waited")
            return True
        return False
    return done


def hold_without_cpe(bench, number, faults, cycles=100):
    """A tfit entry that holds the beats behind it for some cycles and notes a
    fault when CPE number is taken meanwhile."""
    left = [cycles]

    def done():
        left[0] -= 1
        if left[0] > 0:
            return False
        if len(bench.cpes) >= number:
            faults.append(f"CPE {number} left before the last beat of the highest antenna")
        return True
    return done


def send_checked_beats(bench, mask, beats_by_ant, late, number, faults):
    """tfit beats of one symbol that show where its CPE is formed. For an early
    CPE the beats of the highest antenna after its first wait until CPE number
    has left, and for a late CPE its last beat waits 100 cycles, in which the
    CPE must not leave."""
    active = antennas(mask)
    bench.tfit.append(lambda: not bench.link)
    for ant in active:
        beats = beats_by_ant.get(ant, [])
        if not beats:
            if late and ant == active[-1] and len(active) > 1:
                bench.tfit.append(hold_without_cpe(bench, number, faults))
            bench.tfit.append((ant, 0, 0, True, True))
            continue
        for index, (fit, raw) in enumerate(beats):
            last = index == len(beats) - 1
            if late and last and ant == active[-1] and len(active) > 1:
                bench.tfit.append(hold_without_cpe(bench, number, faults))
            bench.tfit.append((ant, fit, raw, last, False))
            if not late and index == 0 and not last and ant == active[-1] and len(active) > 1:
                bench.tfit.append(wait_for_cpe(bench, number, faults))


def channel_beats(rng, count, gain, phase, noise, offset_after_first=0.0):
    """Fitted line h and raw estimate h*exp(j*phase) plus noise for each pilot.
    The beats after the first can carry an extra phase offset."""
    beats = []
    for index in range(count):
        h = cmath.rect(rng.uniform(0.7, 1.0) * gain, rng.uniform(-math.pi, math.pi))
        offset = offset_after_first if index else 0.0
        raw = h * cmath.exp(1j * (phase + offset)) + complex(rng.gauss(0, noise), rng.gauss(0, noise))
        beats.append((pack_iq(round(h.real), round(h.imag)),
                      pack_iq(max(-32768, min(32767, round(raw.real))), max(-32768, min(32767, round(raw.imag))))))
    return beats


async def run_checked_symbols(bench, rng, plan):
    """Admit and fit each (desc, beats_by_ant) of the plan in turn, with the
    beats held to show the forming beat that the model gives. Returns the
    model's late flags, its sums and the faults seen."""
    faults = []
    results = []
    for desc, beats_by_ant in plan:
        mask = desc_field(desc, "ANT_MASK")
        sums, late, terms = expect_symbol(bench, desc, beats_by_ant)
        admit_symbols(bench, rng, [desc])
        number = len(bench.cpes) + 1
        send_checked_beats(bench, mask, beats_by_ant, late, number, faults)
        await bench.settle()
        if len(bench.cpes) != number:
            faults.append(f"{len(bench.cpes)} CPEs where {number} were due")
        results.append((sums, late, terms))
    return results, faults


@cocotb.test()
async def ls_cpe_bursts_dr02(dut):
    """Back-to-back bursts of two users with their own channels and a
    per-symbol phase error. The first symbol of each burst is early only when
    its own lower antennas pass the first test, the others are early through
    the previous symbol, and every CPE follows the symbol's phase."""
    bench, rng = await open_bench(dut, 800000, 3)
    full_mask, active = bench.full_mask, bench.active
    symbol = 0
    for burst in range(2):
        # skip symbols before the burst leave the unit idle
        await ClockCycles(dut.clk, 300)
        gains = {ant: rng.uniform(2000, 9000) for ant in active}
        for position in range(4):
            phase = rng.uniform(-0.6, 0.6)
            desc = symbol_desc(rng, symbol, full_mask, burst_start=position == 0)
            beats_by_ant = {ant: channel_beats(rng, 24, gains[ant], phase, 30) for ant in active}
            results, faults = await run_checked_symbols(bench, rng, [(desc, beats_by_ant)])
            assert not faults, faults
            (sums, _, _), = results
            check_cpe(bench.cpes[-1], sums, False)
            measured = signed_angle(bench.cpes[-1][0])
            assert abs(measured - phase) < 0.05, f"burst {burst} symbol {position}: {measured:.3f} vs {phase:.3f}"
            symbol += 1


@cocotb.test()
async def ls_cpe_early_healthy(dut):
    """Healthy lower antennas at the start of each burst: the first test holds,
    so the CPE leaves from the lower antennas and the first beat of the
    highest antenna while its later beats, which carry a wrong phase, wait."""
    bench, rng = await open_bench(dut, 400000, 12)
    full_mask, active = bench.full_mask, bench.active
    plan = []
    phases = []
    for symbol in range(6):
        phase = rng.uniform(-0.03, 0.03)
        desc = symbol_desc(rng, symbol, full_mask, burst_start=True)
        beats_by_ant = {ant: channel_beats(rng, 16, 6000, phase, 5, 2.5 if ant == active[-1] else 0.0)
                        for ant in active}
        plan.append((desc, beats_by_ant))
        phases.append(phase)
    results, faults = await run_checked_symbols(bench, rng, plan)
    assert not faults, faults
    assert all(terms["first_test"] for _, _, terms in results), "the model made a healthy symbol fail the first test"
    for observed, (sums, _, _), phase in zip(bench.cpes, results, phases):
        check_cpe(observed, sums, False)
        assert abs(signed_angle(observed[0]) - phase) < 0.01, f"CPE {signed_angle(observed[0]):.4f} vs {phase:.4f}"


def faded_symbol(rng, active, count=12):
    """Noise on every antenna below the highest, fitted apart from its raw
    estimates, and a strong highest antenna. Returns its phase and beats."""
    phase = rng.uniform(-math.pi, math.pi)
    beats_by_ant = {}
    for ant in active[:-1]:
        beats_by_ant[ant] = [(pack_iq(round(rng.gauss(0, 60)), round(rng.gauss(0, 60))),
                              pack_iq(round(rng.gauss(0, 60)), round(rng.gauss(0, 60)))) for _ in range(count)]
    beats_by_ant[active[-1]] = channel_beats(rng, count, 9000, phase, 30)
    return phase, beats_by_ant


@cocotb.test()
async def ls_cpe_faded_lower(dut):
    """Every antenna below the highest is 40 dB down and carries only noise,
    so the CPE is late: it waits for the last beat of the highest antenna and
    sums every beat of every antenna, in every symbol of the burst."""
    bench, rng = await open_bench(dut, 400000, 7)
    full_mask, active = bench.full_mask, bench.active
    plan = []
    phases = []
    for symbol in range(8):
        phase, beats_by_ant = faded_symbol(rng, active)
        plan.append((symbol_desc(rng, symbol, full_mask, burst_start=symbol == 0), beats_by_ant))
        phases.append(phase)
    results, faults = await run_checked_symbols(bench, rng, plan)
    assert not faults, faults
    assert all(late for _, late, _ in results), "the model kept a faded symbol early"
    for (desc, beats_by_ant), observed, (sums, _, _), phase in zip(plan, bench.cpes, results, phases):
        early_sums = cpe_sums([(a, f, r) for a in active for f, r in beats_by_ant[a]], full_mask, FIT_LINEAR)
        assert sums != early_sums, "the late sums must differ from the early ones"
        check_cpe(observed, sums, False)
        error = abs(cmath.phase(cmath.exp(1j * (signed_angle(observed[0]) - phase))))
        assert error < 0.05, f"CPE {signed_angle(observed[0]):.3f} vs {phase:.3f}"


def noisy_symbol(rng, active, noise):
    """Balanced antennas whose noise fails the first test."""
    phase = rng.uniform(-0.3, 0.3)
    return phase, {ant: channel_beats(rng, 12, 3000, phase, noise) for ant in active}


@cocotb.test()
async def ls_cpe_steady_burst(dut):
    """Low SNR with balanced antennas over a burst: the first symbol is late,
    and every later one is early because the previous symbol's lower antennas
    held at least a third of its fit power."""
    bench, rng = await open_bench(dut, 400000, 13)
    full_mask, active = bench.full_mask, bench.active
    plan = []
    for symbol in range(6):
        _, beats_by_ant = noisy_symbol(rng, active, 600)
        plan.append((symbol_desc(rng, symbol, full_mask, burst_start=symbol == 0), beats_by_ant))
    results, faults = await run_checked_symbols(bench, rng, plan)
    assert not faults, faults
    assert [late for _, late, _ in results] == [True] + [False] * 5, [late for _, late, _ in results]
    assert not any(terms["first_test"] for _, _, terms in results), "a noisy symbol passed the first test"
    assert all(terms["steady"] for _, _, terms in results[1:]), "S must hold after the first symbol"
    for observed, (sums, _, _) in zip(bench.cpes, results):
        check_cpe(observed, sums, False)


@cocotb.test()
async def ls_cpe_steady_broken(dut):
    """The previous symbol stops counting after a BURST_START on a preamble, a
    marker or the symbol itself, after a change of ANT_MASK (through a symbol
    of one antenna) and after a symbol in FIT_MODE 1. Each low-SNR symbol after
    such a break is late, and the one after it early again."""
    bench, rng = await open_bench(dut, 600000, 14)
    full_mask, active = bench.full_mask, bench.active
    expected_late = []
    faults = []
    results = []
    number = 0

    async def fitted(mask, burst_start=False, fit_mode=0, late=None):
        nonlocal number
        desc = symbol_desc(rng, number, mask, fit_mode=fit_mode, burst_start=burst_start)
        _, beats_by_ant = noisy_symbol(rng, antennas(mask), 600)
        sums, model_late, _ = expect_symbol(bench, desc, beats_by_ant)
        admit_symbols(bench, rng, [desc])
        number += 1
        send_checked_beats(bench, mask, beats_by_ant, model_late, number, faults)
        await bench.settle()
        results.append((sums, fit_mode == 1))
        expected_late.append((late, model_late))

    await fitted(full_mask, burst_start=True, late=True)
    await fitted(full_mask, late=False)
    # a preamble that starts a burst
    bench.rule.arrival(True)
    admit_symbols(bench, rng, [symbol_desc(rng, 50, full_mask, kind=KIND_PREAMBLE, burst_start=True)])
    await fitted(full_mask, late=True)
    await fitted(full_mask, late=False)
    # a dropped symbol that starts a burst
    bench.rule.arrival(True)
    bench.marker(symbol_desc(rng, 51, full_mask, burst_start=True), 0)
    await fitted(full_mask, late=True)
    await fitted(full_mask, late=False)
    # the symbol itself starts a burst
    await fitted(full_mask, burst_start=True, late=True)
    await fitted(full_mask, late=False)
    # one antenna, then all again
    await fitted(1, late=False)
    await fitted(full_mask, late=True)
    await fitted(full_mask, late=False)
    # FIT_MODE 1
    await fitted(full_mask, fit_mode=1, late=False)
    await fitted(full_mask, late=True)
    await fitted(full_mask, late=False)
    assert not faults, faults
    assert len(bench.cpes) == len(results), f"{len(bench.cpes)} CPEs for {len(results)} symbols"
    assert all(want == got for want, got in expected_late), expected_late
    for observed, (sums, linear) in zip(bench.cpes, results):
        check_cpe(observed, sums, linear)


@cocotb.test()
async def ls_cpe_pilot_free(dut):
    """Symbols whose row carries no pilot have one empty beat per antenna, so
    the first test holds with zeros and the CPE, an exact zero, leaves at the
    highest antenna's beat. They sit between symbols with a phase, in and at
    the start of a burst. The low-SNR symbol after the row that starts a burst
    is late, because that row clears C."""
    bench, rng = await open_bench(dut, 400000, 15)
    full_mask, active = bench.full_mask, bench.active
    plan = []
    for symbol in range(6):
        if symbol in (1, 3):
            beats_by_ant = {}
        elif symbol == 4:
            _, beats_by_ant = noisy_symbol(rng, active, 600)
        else:
            beats_by_ant = {ant: channel_beats(rng, 16, 6000, 0.05, 5) for ant in active}
        plan.append((symbol_desc(rng, symbol, full_mask, burst_start=symbol in (0, 3)), beats_by_ant))
    # hold the highest antenna's empty beat: the CPE must not leave before it
    faults = []
    results = []
    for number, (desc, beats_by_ant) in enumerate(plan, 1):
        sums, late, _ = expect_symbol(bench, desc, beats_by_ant)
        admit_symbols(bench, rng, [desc])
        if not beats_by_ant:
            bench.tfit.append(lambda: not bench.link)
            for ant in active[:-1]:
                bench.tfit.append((ant, 0, 0, True, True))
            bench.tfit.append(hold_without_cpe(bench, number, faults))
            bench.tfit.append((active[-1], 0, 0, True, True))
        else:
            send_checked_beats(bench, full_mask, beats_by_ant, late, number, faults)
        await bench.settle()
        results.append((sums, late))
    assert not faults, faults
    assert [late for _, late in results] == [False] * 4 + [True, False], [late for _, late in results]
    assert results[1][0] == (0, 0) and results[3][0] == (0, 0)
    for observed, (sums, _) in zip(bench.cpes, results):
        check_cpe(observed, sums, False)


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


def phase_error(angle, phase):
    return abs(cmath.phase(cmath.exp(1j * (signed_angle(angle) - phase))))


@cocotb.test()
async def ls_cpe_cut_window(dut):
    """Lower antennas of pure noise through fits that give the own pilot the
    weight w, with a strong highest antenna and the densest pilots of the
    build's largest symbol. Their residual is only (1 - w) of the noise, so
    n_L * P_L >= 4096 * E_L holds, but P_L < 64 * E_L keeps both symbols of
    the burst late. The large build uses three equally spaced window terms
    (w = 5/6) at 1024 beats per antenna. The small build has one lower
    antenna of at most 512 beats, which that window cannot bring past the
    first bound, so it uses terms at t = 0, 3 and 4 (w = 25/26). A third
    symbol whose fits pass through their own pilots (w = 1) has E_L = 0 and
    is early."""
    bench, rng = await open_bench(dut, 600000, 16)
    full_mask, active = bench.full_mask, bench.active
    count = 1 << (bench.log2_max - 2)
    times = (0, 1, 2) if bench.num_ant == 4 else (0, 3, 4)
    weights = line_fit_weights(times)
    plan = []
    phases = []
    for symbol in range(3):
        phase = rng.uniform(-math.pi, math.pi)
        beats_by_ant = {ant: window_noise_beats(rng, count, 200, weights if symbol < 2 else [1.0])
                        for ant in active[:-1]}
        beats_by_ant[active[-1]] = channel_beats(rng, count, 9000, phase, 30)
        plan.append((symbol_desc(rng, symbol, full_mask, burst_start=symbol == 0), beats_by_ant))
        phases.append(phase)
    results, faults = await run_checked_symbols(bench, rng, plan)
    assert not faults, faults
    assert [late for _, late, _ in results] == [True, True, False], [late for _, late, _ in results]
    for _, _, terms in results[:2]:
        assert terms["noise_test"] and not terms["bound_test"], f"the window does not isolate the bound: {terms}"
    assert results[2][2]["first_test"]
    assert len(bench.cpes) == len(results)
    for observed, (sums, _, _) in zip(bench.cpes, results):
        check_cpe(observed, sums, False)
    for observed, phase in zip(bench.cpes[:2], phases):
        error = phase_error(observed[0], phase)
        assert error < 0.05, f"CPE {signed_angle(observed[0]):.3f} vs {phase:.3f}"


@cocotb.test()
async def ls_cpe_pilot_free_chain(dut):
    """Pilot-free rows inside bursts, where S and C carry the sums of the last
    symbol with pilots across them. With faded lower antennas the symbol after
    the row is late. With balanced low-SNR antennas it is early through C,
    also after two such rows. A pilot-free row that starts a burst is admitted
    without S and clears C, so the symbol after it is late."""
    bench, rng = await open_bench(dut, 600000, 17)
    full_mask, active = bench.full_mask, bench.active
    plan = []
    phases = {}
    # (kind, BURST_START, late)
    script = [
        ("faded", True, True), ("free", False, False), ("faded", False, True),
        ("noisy", True, True), ("free", False, False), ("free", False, False), ("noisy", False, False),
        ("noisy", True, True), ("noisy", False, False), ("free", True, False), ("noisy", False, True),
        ("noisy", False, False),
    ]
    for symbol, (kind, burst_start, _) in enumerate(script):
        if kind == "faded":
            phases[symbol], beats_by_ant = faded_symbol(rng, active)
        elif kind == "noisy":
            _, beats_by_ant = noisy_symbol(rng, active, 600)
        else:
            beats_by_ant = {}
        plan.append((symbol_desc(rng, symbol, full_mask, burst_start=burst_start), beats_by_ant))
    results, faults = await run_checked_symbols(bench, rng, plan)
    assert not faults, faults
    assert [late for _, late, _ in results] == [late for _, _, late in script], [late for _, late, _ in results]
    chains = [terms["steady"] and terms["chain"] for _, _, terms in results]
    assert chains[2] and chains[6] and not chains[10], chains
    assert not any(terms["first_test"] for (kind, _, _), (_, _, terms) in zip(script, results) if kind != "free")
    assert len(bench.cpes) == len(results)
    for observed, (sums, _, _) in zip(bench.cpes, results):
        check_cpe(observed, sums, False)
    for symbol, phase in phases.items():
        error = phase_error(bench.cpes[symbol][0], phase)
        assert error < 0.05, f"symbol {symbol}: CPE {signed_angle(bench.cpes[symbol][0]):.3f} vs {phase:.3f}"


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
    for symbol, beats in enumerate(cases):
        mask = 1 << (bench.num_ant - 1)
        admit_symbols(bench, rng, [symbol_desc(rng, symbol, mask)])
        await send_symbol_beats(bench, mask, {bench.num_ant - 1: beats}, rng)
        expected.append(cpe_sums([(bench.num_ant - 1, fit, raw) for fit, raw in beats], mask))
    await bench.settle()
    assert expected[0] == (6, 6) and expected[1] == (6, -6) and expected[2] == (5, 0), expected
    assert len(bench.cpes) == len(expected), f"{len(bench.cpes)} CPEs for {len(expected)} symbols"
    for observed, sums in zip(bench.cpes, expected):
        check_cpe(observed, sums, False)


@cocotb.test()
async def ls_cpe_one_antenna(dut):
    """One active antenna, each in turn: every beat is summed and the CPE
    leaves at its last beat. The terms are small, so each one counts."""
    bench, rng = await open_bench(dut, 200000, 9)
    expected = []
    for symbol, ant in enumerate(range(bench.num_ant)):
        mask = 1 << ant
        beats = [(pack_iq(rng.randint(100, 200), rng.randint(-200, 200)), pack_iq(rng.randint(-2, 2), rng.randint(-2, 2)))
                 for _ in range(rng.randint(10, 30))]
        admit_symbols(bench, rng, [symbol_desc(rng, symbol, mask)])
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
        expected.append(cpe_sums([(ant, fit, raw) for fit, raw in beats], mask))
    for observed, sums in zip(bench.cpes, expected):
        check_cpe(observed, sums, False)


@cocotb.test()
async def ls_cpe_empty_first_beat(dut):
    """An empty highest antenna forms the CPE of the lower antennas, and an
    empty lower antenna leaves the highest antenna's beats to the rule."""
    bench, rng = await open_bench(dut, 200000, 10)
    full_mask, active = bench.full_mask, bench.active
    strong = [(pack_iq(8000, 1000), pack_iq(3000, 7000)), (pack_iq(5000, -4000), pack_iq(-6000, 2000))]
    plan = [
        (symbol_desc(rng, 0, full_mask), {ant: ([] if ant == active[-1] else strong) for ant in active}),
        (symbol_desc(rng, 1, full_mask), {ant: ([] if ant != active[-1] else strong) for ant in active}),
        (symbol_desc(rng, 2, full_mask), {ant: ([] if ant == active[0] else strong) for ant in active}),
    ]
    results, faults = await run_checked_symbols(bench, rng, plan)
    assert not faults, faults
    assert results[1][0] != (0, 0) and not results[1][1], "the highest antenna's first beat must carry the CPE"
    for observed, (sums, _, _) in zip(bench.cpes, results):
        check_cpe(observed, sums, False)


async def beat_and_cpe_cycles(dut, events, limit):
    """Cycle of every tfit beat (antenna, last) and of every rise of
    ls_eq_cpe_valid, a beat counted in the cycle in which it is presented."""
    cycle = 0
    previous = 0
    for _ in range(limit):
        await RisingEdge(dut.clk)
        await ReadOnly()
        cycle += 1
        if int(dut.tfit_ls_valid.value):
            events.append(("beat", cycle - 1, int(dut.tfit_ls_ant.value), int(dut.tfit_ls_last.value)))
        valid = int(dut.ls_eq_cpe_valid.value)
        if valid and not previous:
            events.append(("cpe", cycle))
        previous = valid


@cocotb.test()
async def ls_cpe_delay(dut):
    """The cycle in which the CPE is offered, counted from the beat that forms
    it: an early CPE whose first highest beat comes well after the lower
    antennas, an early one whose beat follows the last lower beat at once and
    waits for the decision, a late one, and one antenna."""
    bench, rng = await open_bench(dut, 100000, 11)
    full_mask, active = bench.full_mask, bench.active
    events = []
    cocotb.start_soon(beat_and_cpe_cycles(dut, events, 20000))
    cases = []

    def beats_of(beats_by_ant, mask, gap):
        entries = []
        for ant in antennas(mask):
            if ant == antennas(mask)[-1] and gap:
                left = [gap]

                def done(left=left):
                    left[0] -= 1
                    return left[0] <= 0
                entries.append(done)
            beats = beats_by_ant[ant]
            entries += [(ant, fit, raw, index == len(beats) - 1, False) for index, (fit, raw) in enumerate(beats)]
        return entries

    for name, mask, noise, gap in [("early after a gap", full_mask, 5, 20), ("early at once", full_mask, 5, 0),
                                   ("late", full_mask, 600, 20), ("one antenna", 1, 600, 0)]:
        desc = symbol_desc(rng, len(cases), mask, burst_start=True)
        beats_by_ant = {ant: channel_beats(rng, 6, 3000, 0.02, noise) for ant in antennas(mask)}
        sums, late, _ = expect_symbol(bench, desc, beats_by_ant)
        admit_symbols(bench, rng, [desc])
        await bench.settle()
        first = len(events)
        bench.tfit += beats_of(beats_by_ant, mask, gap)
        await bench.settle()
        cases.append((name, mask, late, events[first:]))
        check_cpe(bench.cpes[-1], sums, False)

    for name, mask, late, seen in cases:
        beats = [event for event in seen if event[0] == "beat"]
        rises = [event[1] for event in seen if event[0] == "cpe"]
        assert len(rises) == 1, f"{name}: {len(rises)} CPEs offered"
        top = antennas(mask)[-1]
        high = [event[1] for event in beats if event[2] == top]
        lower = [event[1] for event in beats if event[2] != top]
        forming = high[-1] if (late or len(antennas(mask)) == 1) else high[0]
        ready = forming + CPE_DELAY
        if lower and not late:
            ready = max(ready, lower[-1] + CPE_DELAY + DECISION_DELAY)
        dut._log.info(f"{name}: CPE offered {rises[0] - forming} cycles after its forming beat")
        assert rises[0] == ready, f"{name}: CPE offered at {rises[0] - forming} cycles, {ready - forming} expected"
    assert [late for _, _, late, _ in cases] == [False, False, True, False]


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
    check_cpe(bench.cpes[0], cpe_sums([(0, f, r) for f, r in beats], 1), False)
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
            expect_symbol(bench, desc, {})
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
            expected.append(expect_symbol(bench, desc, beats)[0])
    await bench.settle()
    assert len(bench.cpes) == len(expected), f"{len(bench.cpes)} CPEs, {len(expected)} expected"
    for observed, sums in zip(bench.cpes, expected):
        check_cpe(observed, sums, False)


# ----------------------------------------------------------------------------
# Deep queues of the CPE path
# ----------------------------------------------------------------------------
QUEUE_DEPTH = 256
CPE_IDLE = {
    "symbol_valid": 0, "symbol_mask": 0, "symbol_linear": 0, "symbol_ml": 0, "symbol_steady": 0, "beat_valid": 0, "beat_ant": 0,
    "beat_fit": 0, "beat_raw": 0, "beat_last": 0, "beat_empty": 0, "ml_valid": 0, "ml_x": 0, "ml_y": 0,
    "cpe_ready": 1,
}


async def collect_cpes(dut, cpes):
    while True:
        await FallingEdge(dut.clk)
        if int(dut.cpe_valid.value) and int(dut.cpe_ready.value):
            cpes.append((int(dut.cpe_angle.value), int(dut.cpe_phasor.value)))


async def push_symbol(dut, mask, linear, ml):
    """One admitted data symbol, returning the overflow flag and level seen with the push."""
    await FallingEdge(dut.clk)
    dut.symbol_valid.value = 1
    dut.symbol_mask.value = mask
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
        flat = [(ant, fit, raw) for ant in antennas(mask) for fit, raw in beats_by_ant[ant]]
        symbols.append((mask, linear, beats_by_ant, cpe_sums(flat, mask)))
        overflow, level = await push_symbol(dut, mask, linear, False)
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
