# ============================================================================
# test_ffit_ml.py : ML smoothing tests of mrx_ffit against model_ml
# ============================================================================

import os
import sys
from pathlib import Path

import numpy as np
import pytest
import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parent / "tfit"))
sys.path.insert(0, str(HERE.parents[1] / "lib"))

import model_ml as ml  # noqa: E402
from model_tfit import TBL_CLUSTER, TBL_PATTERN, derive_streams, pack_desc, pattern_table  # noqa: E402
from test_ffit import FfitHarness, env_params  # noqa: E402

EVENT_ML_DROP = 6
BEAT_PILOT, BEAT_START, BEAT_END, BEAT_MARKER = 0, 1, 2, 3
FRAME_GAP = 6
ERROR_SNR_DB = (0, 10, 20, 30)


def ml_pattern(size=16):
    """Two pilots per row and layer, nulls above the cluster."""
    pattern = [[0] * 32 for _ in range(4)]
    for row in range(4):
        for position in range(size, 32):
            pattern[row][position] = 1
    for row in (0, 2):
        pattern[row][2] = 2
        pattern[row][10] = 3
    for row in (1, 3):
        pattern[row][6] = 2
        pattern[row][14] = 3
    return pattern


# ----------------------------------------------------------------------------
# Harness: the tfit-side harness plus the ML link from mrx_ls
# ----------------------------------------------------------------------------
class MlHarness(FfitHarness):
    def __init__(self, dut):
        super().__init__(dut)
        self.frames = []
        self.cpe = []
        self.cpe_cycles = []
        self.end_cycles = []
        self.drops = 0
        self.pass_done = []
        self.link_idle_cycle = 0
        # The FFT delivers one antenna frame per N clocks at most
        self.frame_period = 128
        # With a symbol period set, a symbol's first frame waits for it
        self.symbol_period = 0
        self.symbol_start = None

    async def start(self, watchdog_cycles=3_000_000):
        await super().start(watchdog_cycles)
        cocotb.start_soon(self.ls_link())
        cocotb.start_soon(self.monitor())

    async def ls_link(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            dut.ls_ffit_valid.value = 0
            if not self.frames:
                continue
            frame = self.frames.pop(0)
            if self.symbol_period and frame[0][2]:
                while self.symbol_start is not None and self.cycle < self.symbol_start + self.symbol_period:
                    await FallingEdge(dut.clk)
                self.symbol_start = self.cycle
            started = self.cycle
            for beat_type, ant, first, layer, desc, raw in frame:
                if beat_type == BEAT_END:
                    self.end_cycles.append((ant, desc, self.cycle))
                dut.ls_ffit_valid.value = 1
                dut.ls_ffit_type.value = beat_type
                dut.ls_ffit_ant.value = ant
                dut.ls_ffit_first.value = first
                dut.ls_ffit_layer.value = layer
                dut.ls_ffit_desc.value = desc
                dut.ls_ffit_raw.value = ((int(raw.imag) & 0xFFFF) << 16) | (int(raw.real) & 0xFFFF)
                await FallingEdge(dut.clk)
            dut.ls_ffit_valid.value = 0
            self.link_idle_cycle = self.cycle
            for _ in range(max(FRAME_GAP - 1, self.frame_period - (self.cycle - started) - 1)):
                await FallingEdge(dut.clk)

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            if int(dut.ffit_ls_cpe_valid.value):
                x = int(dut.ffit_ls_cpe_x.value)
                y = int(dut.ffit_ls_cpe_y.value)
                self.cpe.append((x - (1 << 37) if x >> 36 else x, y - (1 << 37) if y >> 36 else y))
                self.cpe_cycles.append(self.cycle)
            if int(dut.events.value) >> EVENT_ML_DROP & 1:
                self.drops += 1
            if int(dut.u_ml.pass_done.value):
                self.pass_done.append(self.cycle)

    async def wait_idle(self, bound=400_000):
        for _ in range(bound):
            await FallingEdge(self.dut.clk)
            if not self.frames and not self.queue and not self.record_fifo and not any(self.slot_busy) \
                    and not int(self.dut.ffit_eq_valid.value) and int(self.dut.sym_state_reg.value) == 0 \
                    and not int(self.dut.u_ml.busy.value):
                for _ in range(40):
                    await FallingEdge(self.dut.clk)
                return
        raise AssertionError("ML traffic did not drain")


# ----------------------------------------------------------------------------
# Scenario: one ML burst, its model and its expected beats
# ----------------------------------------------------------------------------
class Burst:
    def __init__(self, rng, num_ant, num_layer, fft_log2=7, size=16, first_sc=4, allocation=(1, 1, 0, 1, 1, 1),
                 m=2, q=4, half=8, rolloff=64, ramp=0, data_symbols=2, ant_mask=None, table_bank=0,
                 amplitude=4000.0, noise=40.0, noise_scale=1000, noise_shift=20, start_symbol=0, seed_delay=3.0,
                 layer_order=None):
        self.num_ant, self.num_layer = num_ant, num_layer
        self.layer_order = list(range(num_layer)) if layer_order is None else list(layer_order)
        self.n = 1 << fft_log2
        self.fft_log2, self.size, self.first_sc = fft_log2, size, first_sc
        self.allocation = list(allocation)
        self.m, self.q, self.half, self.rolloff, self.ramp = m, q, half, rolloff, ramp
        self.taps = ml.make_taps(q, half, rolloff)
        self.noise_scale, self.noise_shift = noise_scale, noise_shift
        self.table_bank = table_bank
        self.ant_mask = (1 << num_ant) - 1 if ant_mask is None else ant_mask
        self.pattern = ml_pattern(size)
        self.streams, _, _ = derive_streams(self.pattern)
        self.period = 2
        sc = np.arange(self.n)
        self.channel = {}
        for a in range(num_ant):
            for layer in range(num_layer):
                delays = rng.uniform(0, seed_delay, 3)
                gains = (rng.normal(size=3) + 1j * rng.normal(size=3)) * np.array([1.0, 0.5, 0.25])
                h = sum(g * np.exp(-2j * np.pi * sc * d / self.n) for g, d in zip(gains, delays))
                self.channel[(a, layer)] = amplitude * h / np.sqrt(np.sum(np.abs(gains) ** 2))
        self.rng = rng
        self.noise = noise
        self.data_symbols = data_symbols
        self.start_symbol = start_symbol
        self.clusters = [c for c, flag in enumerate(self.allocation) if flag]
        self.alloc = ml.allocated_subcarriers(self.n, first_sc, size, self.allocation)

    def noisy(self, value):
        v = value + self.noise * (self.rng.normal() + 1j * self.rng.normal()) / np.sqrt(2)
        return complex(int(np.clip(np.round(v.real), -32768, 32767)), int(np.clip(np.round(v.imag), -32768, 32767)))

    def desc(self, index, kind, layer=0, drop=0, last=False):
        return pack_desc(KIND=kind, SYMBOL=self.start_symbol + index, BURST_SYM=index, PERIOD=self.period - 1,
                         FIT_MODE=2, BURST_START=int(index == 0), BURST_END=int(last), PRE_LAYER=layer,
                         ANT_MASK=self.ant_mask, CLUSTER_SIZE=self.size, FIRST_SC=self.first_sc,
                         NUM_CLUSTERS=len(self.allocation), FFT_LOG2=self.fft_log2, ML_M=self.m - 1,
                         BANK=self.table_bank, DROP=drop)

    def active(self):
        return [a for a in range(self.num_ant) if self.ant_mask >> a & 1]

    def build(self, lose_preamble=None):
        """Frames of the ls link, records of the tfit side and the raw pilots."""
        frames, records = [], []
        self.sums = {key: np.zeros(self.n, dtype=complex) for key in self.channel}
        self.float_sums = {key: np.zeros(self.n, dtype=complex) for key in self.channel}
        self.data_pilots = []
        index = 0
        for layer in self.layer_order:
            for _ in range(self.m):
                desc = self.desc(index, 2, layer)
                if lose_preamble == index:
                    frames.append([(BEAT_MARKER, self.active()[0], 1, 0, self.desc(index, 2, layer, drop=1), 0j)])
                    records.append(self.record(self.desc(index, 2, layer, drop=1), marker=1))
                    index += 1
                    continue
                for order, a in enumerate(self.active()):
                    beats = [(BEAT_START, a, int(order == 0), 0, desc, 0j)]
                    for sc in np.flatnonzero(self.alloc):
                        raw = self.noisy(self.channel[(a, layer)][sc])
                        self.sums[(a, layer)][sc] += ml.ramp_forward(raw, int(sc), self.ramp)
                        self.float_sums[(a, layer)][sc] += raw
                        beats.append((BEAT_PILOT, a, 0, layer, desc, raw))
                    beats.append((BEAT_END, a, 0, 0, desc, 0j))
                    frames.append(beats)
                records.append(self.record(desc, marker=1))
                index += 1
        self.data_records = []
        for k in range(self.data_symbols):
            desc = self.desc(index, 1, last=(k == self.data_symbols - 1))
            row = index % self.period
            pilots = []
            for order, a in enumerate(self.active()):
                beats = [(BEAT_START, a, int(order == 0), 0, desc, 0j)]
                for c in self.clusters:
                    for x in range(self.size):
                        kind = self.pattern[row][x]
                        if kind in (2, 3):
                            layer = (kind - 2) if self.num_layer > 1 else 0
                            sc = self.first_sc + c * self.size + x
                            raw = self.noisy(self.channel[(a, layer)][sc] * np.exp(0.3j))
                            beats.append((BEAT_PILOT, a, 0, kind - 2, desc, raw))
                            pilots.append((a, layer, sc, raw))
                beats.append((BEAT_END, a, 0, 0, desc, 0j))
                frames.append(beats)
            record = self.record(desc, marker=0, row=row)
            records.append(record)
            self.data_records.append(record)
            self.data_pilots.append(pilots)
            index += 1
        return frames, records

    def record(self, desc, marker, row=0):
        layer1 = sum(1 << s for s, (_, layer) in enumerate(self.streams) if layer)
        return dict(desc=desc, marker=marker, erase=0 if marker else 1, row=row, ns=len(self.streams), present=0,
                    layer1=layer1, values={}, clusters=[(c, 77 + c) for c in self.clusters],
                    ordinals=len(self.clusters), ant_mask=self.ant_mask, cluster_size=self.size,
                    first_sc=self.first_sc)

    def model(self):
        self.h = {}
        residual = 0
        for key, sums in self.sums.items():
            if not self.ant_mask >> key[0] & 1:
                continue
            integer_sums = [complex(int(s.real), int(s.imag)) for s in sums]
            self.h[key], r = ml.bit_true_pass(integer_sums, self.alloc, self.q, self.half, self.taps, self.m,
                                              self.ramp)
            residual += r
        self.residual = residual
        self.noise_value = ml.noise_estimate(residual, self.noise_scale, self.noise_shift)
        self.cpe = []
        for pilots in self.data_pilots:
            summed = ml.summed_pilots(pilots, self.active())
            self.cpe.append(ml.cpe_sums([(raw, self.h[(a, layer)][sc]) for a, layer, sc, raw in summed]))

    def expected(self, record, erased=False):
        row = record["row"]
        positions = [x for x in range(self.size) if self.pattern[row][x] == 0]
        beats = []
        for c in self.clusters:
            for number, x in enumerate(positions):
                sc = self.first_sc + c * self.size + x
                h = []
                for a in range(self.num_ant):
                    for layer in range(self.num_layer):
                        if erased or not self.ant_mask >> a & 1:
                            h.append(0j)
                        else:
                            h.append(self.h[(a, layer)][sc])
                beats.append(dict(marker=0, cluster=c, sc=sc, h=h, erase=int(erased),
                                  noise=0 if erased else self.noise_value))
        return beats


async def load_tables(harness, bursts):
    seen = set()
    for burst in bursts:
        if burst.table_bank in seen:
            continue
        seen.add(burst.table_bank)
        await harness.table_write_many(TBL_PATTERN, pattern_table(burst.pattern), burst.table_bank)
        await harness.table_write_many(TBL_CLUSTER, {c: flag for c, flag in enumerate(burst.allocation)},
                                       burst.table_bank)
        await harness.table_write_many(
            ml.TBL_ML_TAPS, ml.taps_table(burst.q, burst.half, burst.rolloff, burst.taps, burst.ramp,
                                          burst.noise_scale, burst.noise_shift), burst.table_bank)


def symbol_beats(beats):
    symbols, current = [], []
    for beat in beats:
        current.append(beat)
        if beat["eos"]:
            symbols.append(current)
            current = []
    return symbols


def compare(burst, got_symbols, erased=False, label=""):
    errors = []
    data = [s for s in got_symbols if not s[0]["marker"]]
    if len(data) != len(burst.data_records):
        return [f"{label}: {len(data)} data symbols, {len(burst.data_records)} expected"]
    for k, (record, got) in enumerate(zip(burst.data_records, data)):
        want = burst.expected(record, erased)
        if len(got) != len(want):
            errors.append(f"{label} symbol {k}: {len(got)} beats, {len(want)} expected")
            continue
        for beat, ref in zip(got, want):
            for field in ("cluster", "sc", "erase", "noise"):
                if beat[field] != ref[field]:
                    errors.append(f"{label} symbol {k} sc {ref['sc']}: {field} {beat[field]} != {ref[field]}")
            if beat["h"] != ref["h"]:
                errors.append(f"{label} symbol {k} sc {ref['sc']}: H {beat['h']} != {ref['h']}")
    return errors


async def run_bursts(dut, bursts, ready=1.0, lose=None, hold_records=False):
    harness = MlHarness(dut)
    await harness.start()
    harness.ready_probability = ready
    harness.frame_period = max(burst.n for burst in bursts)
    await load_tables(harness, bursts)
    built = []
    for number, burst in enumerate(bursts):
        frames, records = burst.build(lose_preamble=(lose or {}).get(number))
        built.append((frames, records))
        harness.frames.extend(frames)
        if not hold_records:
            harness.queue.extend(records)
    return harness, built


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
@cocotb.test()
async def ml_pass_bit_true(dut):
    """One ML burst with a gap in the allocation: every H, the noise and the CPE sums are bit-true."""
    num_ant, num_layer, _ = env_params()
    rng = np.random.default_rng(11)
    burst = Burst(rng, num_ant, num_layer, ramp=ml.ramp_word(3.0, 1.0, 128), noise_scale=3000, noise_shift=18)
    harness, _ = await run_bursts(dut, [burst], ready=0.6)
    await harness.wait_idle()
    burst.model()
    dut._log.info(f"passes {int(dut.sts_ml_passes.value)} drops {int(dut.sts_ml_drops.value)} "
                  f"owned {int(dut.sts_ml_owned.value)} noise {int(dut.sts_ml_noise.value)}")
    errors = compare(burst, symbol_beats(harness.beats), label="burst") + harness.errors
    if harness.cpe != burst.cpe:
        errors.append(f"CPE sums {harness.cpe} != {burst.cpe}")
    assert not errors, f"{len(errors)} mismatches, first: {errors[:5]}"
    assert int(dut.sts_ml_passes.value) == len(burst.active()) * num_layer, "passes counted"


async def limit_case(dut, q, half, rolloff, fft_log2=8, first_sc=8):
    num_ant, num_layer, _ = env_params()
    rng = np.random.default_rng(q * 100 + half)
    burst = Burst(rng, num_ant, num_layer, fft_log2=fft_log2, q=q, half=half, rolloff=rolloff, m=1,
                  first_sc=first_sc, allocation=[1] * 10, ramp=ml.ramp_word(6.0, 2.0, 1 << fft_log2))
    assert ml.rule_r8(q, half, rolloff)
    harness, _ = await run_bursts(dut, [burst])
    await harness.wait_idle()
    burst.model()
    errors = compare(burst, symbol_beats(harness.beats), label=f"Q {q}") + harness.errors
    assert not errors, f"{len(errors)} mismatches, first: {errors[:5]}"


@cocotb.test()
async def ml_limit_smallest_q(dut):
    """Q = 2 with the largest roll-off that keeps Q > 1 + roll-off, and 4Q + 1 taps."""
    await limit_case(dut, 2, 4, 255)


@cocotb.test()
async def ml_limit_largest_q(dut):
    """Q = 16 with roll-off 1 and 65 taps."""
    await limit_case(dut, 16, 32, 256)


@cocotb.test()
async def ml_rule_r8(dut):
    """ffit_chk_ok follows rule R8 for sets at and beyond the limits, per bank."""
    harness = MlHarness(dut)
    await harness.start()
    cases = [(0, 0, 0), (2, 4, 255), (2, 4, 256), (1, 0, 0), (16, 32, 256), (17, 8, 0), (4, 9, 64),
             (4, 8, 257), (3, 6, 256), (4, 7, 64), (16, 31, 0)]
    for q, half, rolloff in cases:
        for bank in (0, 1):
            await harness.table_write_many(ml.TBL_ML_TAPS, {0: q | half << 8 | rolloff << 16}, bank)
            dut.chk_bank.value = bank
            for _ in range(3):
                await FallingEdge(dut.clk)
            got = int(dut.ffit_chk_ok.value)
            assert got == int(ml.rule_r8(q, half, rolloff)), f"Q {q} K {half} roll-off {rolloff}: {got}"
        answers = await harness.table_read(ml.TBL_ML_TAPS, 0, 1)
        assert answers == [(3, q | half << 8 | rolloff << 16)], answers


@cocotb.test()
async def ml_rule_r8_long_sets(dut):
    """ffit_chk_ok accepts the sets longer than K = 2Q that R8 allows (5Q <=
    2K + 1, K <= min(3Q, 32)) and refuses the K around them."""
    harness = MlHarness(dut)
    await harness.start()
    accepted = [(2, 5, 128), (2, 6, 255), (3, 7, 128), (4, 10, 64), (4, 12, 256), (8, 20, 128), (8, 24, 128),
                (11, 32, 0), (13, 32, 256)]
    refused = [(4, 9, 64), (4, 13, 64), (8, 19, 128), (8, 25, 128), (11, 33, 0), (13, 33, 0), (14, 32, 0),
               (16, 48, 0), (2, 7, 0), (3, 10, 0)]
    for q, half, rolloff in accepted + refused:
        expected = (q, half, rolloff) in accepted
        assert ml.rule_r8(q, half, rolloff) == expected, f"model R8 for Q {q} K {half}"
        for bank in (0, 1):
            await harness.table_write_many(ml.TBL_ML_TAPS, {0: q | half << 8 | rolloff << 16}, bank)
            dut.chk_bank.value = bank
            for _ in range(3):
                await FallingEdge(dut.clk)
            got = int(dut.ffit_chk_ok.value)
            assert got == int(expected), f"Q {q} K {half} roll-off {rolloff}: {got}"


@cocotb.test()
async def ml_long_filter_smallest_q(dut):
    """Q = 2 with K = 3Q (13 taps): the pass is bit-true."""
    await limit_case(dut, 2, 6, 128)


@cocotb.test()
async def ml_long_filter(dut):
    """Q = 8 with K = 3Q (49 taps), the set firmware loads for Q = 8, across a
    gap in the allocation: the pass is bit-true."""
    await limit_case(dut, 8, 24, 128)


@cocotb.test()
async def ml_long_filter_odd_q(dut):
    """Q = 5 with the shortest long set, K = 12 (25 taps, five per branch)."""
    await limit_case(dut, 5, 12, 200)


@cocotb.test()
async def ml_back_to_back(dut):
    """Two ML bursts with different channels and table banks, sink ready on 70% of cycles."""
    num_ant, num_layer, _ = env_params()
    rng = np.random.default_rng(21)
    first = Burst(rng, num_ant, num_layer, table_bank=0, ramp=ml.ramp_word(3.0, 1.0, 128))
    second = Burst(rng, num_ant, num_layer, table_bank=1, q=3, half=5, rolloff=100, m=1, start_symbol=40,
                   allocation=(0, 1, 1, 1, 0, 1, 1), first_sc=2)
    harness, _ = await run_bursts(dut, [first, second], ready=0.7)
    await harness.wait_idle()
    first.model()
    second.model()
    symbols = symbol_beats(harness.beats)
    split = len(first.data_records) + first.m * num_layer
    errors = compare(first, symbols[:split], label="first") + compare(second, symbols[split:], label="second")
    errors += harness.errors
    if harness.cpe != first.cpe + second.cpe:
        errors.append(f"CPE sums {harness.cpe} != {first.cpe + second.cpe}")
    assert not errors, f"{len(errors)} mismatches, first: {errors[:5]}"


def log_cpe_timing(dut, harness, top):
    """Logs, per data symbol, the cycles from the END of the highest
    antenna's frame on the ML link to the sums and from the sums to the
    symbol's first H beat."""
    data = [s for s in symbol_beats(harness.beats) if not s[0]["marker"]]
    ends = [cycle for ant, desc, cycle in harness.end_cycles
            if ant == top and (desc >> 34) & 3 == 1]
    for k, (end, sums, symbol) in enumerate(zip(ends, harness.cpe_cycles, data)):
        dut._log.info(f"symbol {k}: sums {sums - end} cycles after the highest antenna's END, "
                      f"first H beat {symbol[0]['cycle'] - sums} cycles after the sums")


@cocotb.test()
async def ml_cpe_faded_lower(dut):
    """Every antenna below the highest is 40 dB down, so its pilots are
    mostly noise and the highest antenna's pilots carry the CPE sums. The
    sums are bit-true, and their angle is the phase that the data pilots
    carry."""
    num_ant, num_layer, _ = env_params()
    rng = np.random.default_rng(41)
    burst = Burst(rng, num_ant, num_layer, data_symbols=3, amplitude=8000.0)
    for a, layer in burst.channel:
        if a != max(burst.active()):
            burst.channel[(a, layer)] = burst.channel[(a, layer)] / 100
    harness, _ = await run_bursts(dut, [burst])
    await harness.wait_idle()
    burst.model()
    log_cpe_timing(dut, harness, max(burst.active()))
    errors = compare(burst, symbol_beats(harness.beats), label="burst") + harness.errors
    if harness.cpe != burst.cpe:
        errors.append(f"CPE sums {harness.cpe} != {burst.cpe}")
    assert not errors, f"{len(errors)} mismatches, first: {errors[:5]}"
    for x, y in harness.cpe:
        angle = float(np.angle(complex(x, y)))
        assert abs(angle - 0.3) < 0.1, f"CPE angle {angle:.3f} of sums {(x, y)}, 0.3 sent"


@cocotb.test()
async def ml_cpe_faded_first_pilot(dut):
    """The antennas below the highest are 60 dB down, and the highest
    antenna's layer-0 channel has a two-path notch on the subcarrier of the
    first pilot of each data symbol, so only the highest antenna's later
    pilots carry the phase. The sums are bit-true, and their angle is within
    0.05 rad of the phase that the data pilots carry."""
    num_ant, num_layer, _ = env_params()
    rng = np.random.default_rng(47)
    burst = Burst(rng, num_ant, num_layer, data_symbols=1, amplitude=8000.0)
    top = max(burst.active())
    for a, layer in burst.channel:
        if a != top:
            burst.channel[(a, layer)] = burst.channel[(a, layer)] / 1000
    frames, _ = burst.build()
    first_pilot = next(sc for _, _, sc, _ in burst.data_pilots[0])
    sc = np.arange(burst.n)
    burst.channel[(top, 0)] = 4000.0 * (1 - np.exp(-2j * np.pi * (sc - first_pilot) * 1.5 / burst.n))
    harness, _ = await run_bursts(dut, [burst])
    await harness.wait_idle()
    burst.model()
    log_cpe_timing(dut, harness, top)
    errors = compare(burst, symbol_beats(harness.beats), label="burst") + harness.errors
    if harness.cpe != burst.cpe:
        errors.append(f"CPE sums {harness.cpe} != {burst.cpe}")
    assert not errors, f"{len(errors)} mismatches, first: {errors[:5]}"
    x, y = harness.cpe[0]
    angle = float(np.angle(complex(x, y)))
    assert abs(angle - 0.3) < 0.05, f"CPE angle {angle:.3f} of sums {(x, y)}, 0.3 sent"


@cocotb.test()
async def ml_cpe_one_antenna(dut):
    """One active antenna, each in turn: every pilot enters the CPE sums."""
    num_ant, num_layer, _ = env_params()
    rng = np.random.default_rng(43)
    bursts = [Burst(rng, num_ant, num_layer, m=1, data_symbols=1, ant_mask=1 << a, start_symbol=10 * a,
                    table_bank=a % 2, amplitude=300.0, noise=4.0)
              for a in range(num_ant)]
    harness, _ = await run_bursts(dut, bursts)
    await harness.wait_idle()
    want = []
    for burst in bursts:
        burst.model()
        want += burst.cpe
    assert harness.cpe == want, f"CPE sums {harness.cpe} != {want}"


@cocotb.test()
async def ml_no_free_bank(dut):
    """A third burst finds both banks owned: ML_DROP per preamble and erased data symbols."""
    num_ant, num_layer, _ = env_params()
    rng = np.random.default_rng(31)
    bursts = [Burst(rng, num_ant, num_layer, m=1, data_symbols=1, start_symbol=10 * k) for k in range(3)]
    harness, built = await run_bursts(dut, bursts, hold_records=True)
    # The equalizer side holds the first two bursts until every preamble has arrived
    for _ in range(100_000):
        await FallingEdge(dut.clk)
        if not harness.frames:
            break
    for _ in range(1000):
        await FallingEdge(dut.clk)
    assert harness.drops == num_layer, f"{harness.drops} ML_DROP events"
    for _, records in built:
        harness.queue.extend(records)
    await harness.wait_idle()
    for burst in bursts[:2]:
        burst.model()
    symbols = symbol_beats(harness.beats)
    per = bursts[0].m * num_layer + 1
    errors = compare(bursts[0], symbols[:per], label="first") + compare(bursts[1], symbols[per:2 * per], label="second")
    errors += compare(bursts[2], symbols[2 * per:], erased=True, label="dropped")
    assert harness.cpe[:2] == bursts[0].cpe + bursts[1].cpe, harness.cpe
    assert harness.cpe[2] == (0, 0), harness.cpe
    assert not errors, f"{len(errors)} mismatches, first: {errors[:5]}"


@cocotb.test()
async def ml_no_free_bank_held_sink(dut):
    """The equalizer side stalls inside the first burst's data symbol until ML_DROP counts.

    Four bursts of one preamble per layer and one data symbol. The first two own both banks while
    the sink is held, so the third is dropped and erased, and the fourth gets the first bank back.
    """
    num_ant, num_layer, _ = env_params()
    rng = np.random.default_rng(71)
    bursts = [Burst(rng, num_ant, num_layer, m=1, data_symbols=1, start_symbol=10 * k) for k in range(4)]
    harness, _ = await run_bursts(dut, bursts, ready=0.0)
    for _ in range(200_000):
        await FallingEdge(dut.clk)
        if harness.drops:
            break
    assert harness.drops, "no ML_DROP while the sink was held"
    harness.ready_probability = 1.0
    await harness.wait_idle()
    assert harness.drops == num_layer, f"{harness.drops} ML_DROP events"
    for k in (0, 1, 3):
        bursts[k].model()
    symbols = symbol_beats(harness.beats)
    per = num_layer + 1
    errors = []
    for k, burst in enumerate(bursts):
        errors += compare(burst, symbols[k * per:(k + 1) * per], erased=(k == 2), label=f"burst {k}")
    assert not errors, f"{len(errors)} mismatches, first: {errors[:5]}"


@cocotb.test()
async def ml_held_sink_many_bursts(dut):
    """Back-to-back bursts of one preamble per layer and one data symbol while the sink is held.

    Up to 127 ML symbols arrive, as many as mrx_map can admit with history slots. The first two
    bursts own both banks, and every later burst finds none, queues its record and burst end, and
    is erased. The record and burst-end queues must take them all.
    """
    num_ant, num_layer, _ = env_params()
    rng = np.random.default_rng(83)
    count = 127 // (num_layer + 1)
    bursts = [Burst(rng, num_ant, num_layer, m=1, data_symbols=1, start_symbol=(num_layer + 1) * k)
              for k in range(count)]
    harness, _ = await run_bursts(dut, bursts, ready=0.0)
    for _ in range(400_000):
        await FallingEdge(dut.clk)
        if not harness.frames:
            break
    assert not harness.frames, "the ML link did not deliver every frame"
    for _ in range(1000):
        await FallingEdge(dut.clk)
    held = int(dut.u_ml.record_level.value)
    assert held == count, f"{held} burst records queued behind the held sink, {count} expected"
    harness.ready_probability = 1.0
    await harness.wait_idle(bound=2_000_000)
    assert harness.drops == num_layer * (count - 2), f"{harness.drops} ML_DROP events"
    for burst in bursts[:2]:
        burst.model()
    symbols = symbol_beats(harness.beats)
    per = num_layer + 1
    errors = []
    for k, burst in enumerate(bursts):
        errors += compare(burst, symbols[k * per:(k + 1) * per], erased=(k >= 2), label=f"burst {k}")
    assert not errors, f"{len(errors)} mismatches, first: {errors[:5]}"


@cocotb.test()
async def ml_lost_preamble(dut):
    """A preamble lost as a DROP marker erases its burst's data symbols, the next burst is intact."""
    num_ant, num_layer, _ = env_params()
    rng = np.random.default_rng(41)
    bursts = [Burst(rng, num_ant, num_layer, m=2, data_symbols=1), Burst(rng, num_ant, num_layer, m=1, data_symbols=1,
                                                                          start_symbol=30)]
    harness, _ = await run_bursts(dut, bursts, lose={0: 1})
    await harness.wait_idle()
    bursts[1].model()
    symbols = symbol_beats(harness.beats)
    per = bursts[0].m * num_layer + 1
    errors = compare(bursts[0], symbols[:per], erased=True, label="lost") + compare(bursts[1], symbols[per:], label="next")
    assert not errors, f"{len(errors)} mismatches, first: {errors[:5]}"


@cocotb.test()
async def ml_error_variance(dut):
    """Error variance in centre subcarriers against the true channel, at raw-estimate SNRs of 0 to 30 dB.

    Channels of three paths within a span of three samples, centred by the ramp, are smoothed from
    M = 1 and M = 4 preambles per layer. At every SNR the measured variance must be within 0.5 dB of
    the filter-energy prediction of the loaded taps, M = 4 must divide it by four within 0.3 dB, and
    the bit-true result must stay within 0.3 dB of the floating-point model.
    """
    num_ant, num_layer, _ = env_params()
    rng = np.random.default_rng(61)
    fft_log2, q, half, rolloff, amplitude = 9, 4, 8, 128, 4000.0
    n = 1 << fft_log2
    # Enough bursts for about 3,000 independent errors per figure, so the
    # spread of the M = 4 ratio stays near a quarter of its 0.3 dB limit
    runs = {1: 4, 4: 4} if num_ant > 2 else {1: 14, 4: 14}
    bursts = []
    for snr_db in ERROR_SNR_DB:
        sigma = amplitude * 10 ** (-snr_db / 20)
        for m, count in runs.items():
            for _ in range(count):
                burst = Burst(rng, num_ant, num_layer, fft_log2=fft_log2, size=16, first_sc=0,
                              allocation=[1] * (n // 16), m=m, q=q, half=half, rolloff=rolloff,
                              ramp=ml.ramp_word(3.0, 0.0, n), data_symbols=1, amplitude=amplitude, noise=sigma,
                              start_symbol=20 * len(bursts))
                burst.snr_db = snr_db
                bursts.append(burst)
    harness, _ = await run_bursts(dut, bursts, ready=0.8)
    await harness.wait_idle(bound=3_000_000 * len(ERROR_SNR_DB))
    symbols = [s for s in symbol_beats(harness.beats) if not s[0]["marker"]]
    assert len(symbols) == len(bursts), f"{len(symbols)} data symbols"
    centre = [sc for sc in range(n) if 2 * half <= sc < n - 2 * half]
    gain = float(np.mean(ml.predicted_variance(n, q, half, bursts[0].taps, 1.0, 1)[centre]))
    hardware = {}
    floating = {}
    for burst, symbol in zip(bursts, symbols):
        by_sc = {beat["sc"]: beat["h"] for beat in symbol}
        key = (burst.snr_db, burst.m)
        for (a, layer), truth in burst.channel.items():
            average = burst.float_sums[(a, layer)] / burst.m
            smooth = ml.float_smooth(average, burst.alloc, q, half, burst.taps, burst.ramp / 65536.0)
            for sc in centre:
                if sc not in by_sc:
                    continue
                h = by_sc[sc][a * num_layer + layer]
                hardware.setdefault(key, []).append(abs(h - truth[sc]) ** 2)
                floating.setdefault(key, []).append(abs(smooth[sc] - truth[sc]) ** 2)

    def db(x):
        return 10 * np.log10(x)

    for snr_db in ERROR_SNR_DB:
        predicted = gain * (amplitude * 10 ** (-snr_db / 20)) ** 2
        measured = {m: float(np.mean(hardware[(snr_db, m)])) for m in runs}
        reference = {m: float(np.mean(floating[(snr_db, m)])) for m in runs}
        dut._log.info(f"{snr_db} dB: prediction {predicted:.2f}, measured {measured}, float {reference}")
        assert abs(db(measured[1] / predicted)) <= 0.5, f"{snr_db} dB, M = 1: {measured[1]:.2f} vs {predicted:.2f}"
        ratio = measured[1] / measured[4]
        assert abs(db(ratio / 4)) <= 0.3, f"{snr_db} dB: M = 4 ratio {ratio:.2f}"
        for m in runs:
            assert abs(db(measured[m] / reference[m])) <= 0.3, \
                f"{snr_db} dB, M = {m}: {measured[m]:.2f} vs float {reference[m]:.2f}"


async def pass_time_case(dut, fft_log2):
    """Preambles of every layer in adjacent symbols at G = N/32 and M = 1,
    the last pass measured from the end of the last preamble frame."""
    num_ant, num_layer, _ = env_params()
    rng = np.random.default_rng(51)
    n = 1 << fft_log2
    burst = Burst(rng, num_ant, num_layer, fft_log2=fft_log2, m=1, q=16, half=32, rolloff=128, first_sc=0,
                  allocation=[1] * (n // 16), data_symbols=0)
    harness, built = await run_bursts(dut, [burst])
    harness.symbol_period = 4 * (n + n // 32)
    frames = built[0][0]
    passes = len(burst.active()) * num_layer
    for _ in range(200_000):
        await FallingEdge(dut.clk)
        if not harness.frames and len(harness.pass_done) == passes:
            break
    assert len(harness.pass_done) == passes, f"{len(harness.pass_done)} passes ended, {passes} expected"
    end_of_last_frame = harness.link_idle_cycle
    elapsed = harness.pass_done[-1] - end_of_last_frame
    bound = 2 * n + 80
    dut._log.info(f"N = {n}: last pass ended {elapsed} cycles after the last preamble frame "
                  f"(bound {bound}, {len(frames)} frames, {passes} passes)")
    assert elapsed <= bound, f"{elapsed} > {bound}"


@cocotb.test()
async def ml_pass_time(dut):
    """The last pass ends within 2N plus the filter delay after the last preamble frame, at 512 points."""
    await pass_time_case(dut, 9)


@cocotb.test()
async def ml_pass_time_128(dut):
    """The same bound at 128 points, where the fixed part of a pass dominates."""
    await pass_time_case(dut, 7)


class PortMonitor:
    """Cycles in which a sub-bank port was wanted by the pass or by the
    equalizer side but taken by accumulation or by the pass of the other bank."""

    def __init__(self, dut):
        self.dut = dut
        self.pass_held = 0
        self.eq_held = 0
        cocotb.start_soon(self.run())

    async def run(self):
        bank = self.dut.u_ml.u_bank
        while True:
            await RisingEdge(self.dut.clk)
            if int(bank.pass_req_valid.value) and not int(bank.pass_req_grant.value):
                self.pass_held += 1
            emit = self.dut.u_emit
            if int(emit.ml_read.value) and int(emit.advance.value) and int(emit.current_valid.value) \
                    and int(emit.next_found.value) and int(emit.end_known.value) and not int(emit.ml_free.value):
                self.eq_held += 1


async def shared_port_case(dut, first_data_symbols):
    """Two ML bursts on one antenna with frames N cycles apart, the second
    with its layers in reverse order, both banks of each sub-bank on one port."""
    num_ant, num_layer, _ = env_params()
    rng = np.random.default_rng(83 + first_data_symbols)
    common = dict(m=1, ant_mask=1, first_sc=0, allocation=[1] * 8, noise_scale=3000, noise_shift=18)
    bursts = [Burst(rng, num_ant, num_layer, data_symbols=first_data_symbols, **common),
              Burst(rng, num_ant, num_layer, data_symbols=2, table_bank=1, q=3, half=5, rolloff=100, start_symbol=10,
                    layer_order=list(range(num_layer))[::-1], **common)]
    ports = PortMonitor(dut)
    reads = ReadMonitor(dut)
    harness, _ = await run_bursts(dut, bursts, ready=0.7)
    await harness.wait_idle()
    errors = harness.errors + reads.errors
    symbols = symbol_beats(harness.beats)
    start = 0
    for k, burst in enumerate(bursts):
        burst.model()
        count = len(burst.data_records) + burst.m * num_layer
        errors += compare(burst, symbols[start:start + count], label=f"burst {k}")
        start += count
    want_cpe = [sums for burst in bursts for sums in burst.cpe]
    if harness.cpe != want_cpe:
        errors.append(f"CPE sums {harness.cpe} != {want_cpe}")
    dut._log.info(f"pass held {ports.pass_held} cycles, equalizer reads held {ports.eq_held} cycles")
    assert not errors, f"{len(errors)} mismatches, first: {errors[:5]}"
    return ports


@cocotb.test()
async def ml_shared_port_pass(dut):
    """The first burst has preambles only, so the second burst's first
    preamble is accumulated into the other bank of the sub-bank whose pass
    still runs. The pass gives way, and every value equals the model."""
    ports = await shared_port_case(dut, 0)
    assert ports.pass_held > 0, "no pass gave way to accumulation"


@cocotb.test()
async def ml_shared_port_read(dut):
    """The second burst's preambles are accumulated while the first burst's
    data symbol is read at the equalizer's pace, sink ready on 70% of cycles.
    The reads give way, and every value and CPE sum equals the model."""
    ports = await shared_port_case(dut, 1)
    assert ports.eq_held > 0, "no equalizer read gave way"


@cocotb.test()
async def ml_pass_other_bank(dut):
    """A 512-point burst of preambles only is followed at once by a 128-point
    burst in the other bank with another filter, so a pass of the second
    burst is due while the first burst's last pass still reads. It must wait
    for that pass to end, and every value and CPE sum of the second burst
    equals the model."""
    num_ant, num_layer, _ = env_params()
    rng = np.random.default_rng(97)
    common = dict(m=1, ant_mask=1, first_sc=0)
    first = Burst(rng, num_ant, num_layer, fft_log2=9, allocation=[1] * 32, data_symbols=0, q=16, half=32,
                  rolloff=128, **common)
    second = Burst(rng, num_ant, num_layer, fft_log2=7, allocation=[1] * 8, data_symbols=2, table_bank=1, q=3,
                   half=5, rolloff=100, start_symbol=10, noise_scale=3000, noise_shift=18, **common)
    reads = ReadMonitor(dut)
    harness, _ = await run_bursts(dut, [first, second])
    harness.frame_period = second.n
    held = 0
    for _ in range(400_000):
        await FallingEdge(dut.clk)
        ml_unit = dut.u_ml
        if int(ml_unit.job_valid.value) and int(ml_unit.newest_valid.value) and not int(ml_unit.same_bank.value):
            held += 1
        if not harness.frames and len(harness.pass_done) == 2 * num_layer:
            break
    await harness.wait_idle()
    errors = harness.errors + reads.errors
    symbols = symbol_beats(harness.beats)
    start = first.m * num_layer
    second.model()
    errors += compare(second, symbols[start:], label="second burst")
    if harness.cpe != second.cpe:
        errors.append(f"CPE sums {harness.cpe} != {second.cpe}")
    dut._log.info(f"a pass of the other bank waited {held} cycles")
    assert len(harness.pass_done) == 2 * num_layer, f"{len(harness.pass_done)} passes ended"
    assert held > 0, "no pass of the other bank was due while a pass was in flight"
    assert not errors, f"{len(errors)} mismatches, first: {errors[:5]}"


class ReadMonitor:
    """Every ML RAM read that mrx_ffit issues for an RE, and every RE beat of
    an ML data symbol that mrx_eq takes, in order. Each taken beat must
    consume the oldest issued read, so a read that is lost, duplicated or
    overtaken shows as a word address that does not match."""

    def __init__(self, dut):
        self.dut = dut
        self.issued = []
        self.taken = 0
        self.errors = []
        cocotb.start_soon(self.run())

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            if not int(dut.rst_n.value):
                continue
            if int(dut.u_emit.ml_issue.value):
                self.issued.append(int(dut.u_emit.ml_issue_addr.value))
            taken = int(dut.ffit_eq_valid.value) and int(dut.eq_ffit_ready.value)
            if taken and not int(dut.ffit_eq_marker.value) and not int(dut.ffit_eq_erase.value):
                word = int(dut.ffit_eq_sc.value) >> 2
                if self.taken >= len(self.issued):
                    self.errors.append(f"beat {self.taken} (word {word}) taken with no read issued for it")
                elif self.issued[self.taken] != word:
                    self.errors.append(f"beat {self.taken}: word {word}, oldest issued read {self.issued[self.taken]}")
                self.taken += 1


@cocotb.test()
async def ml_read_backpressure(dut):
    """The equalizer's ready is low on a random 70% of cycles while an ML
    burst of four data symbols is read: every issued ML RAM read reaches
    exactly one RE beat in order, and every H and noise equals the model."""
    num_ant, num_layer, _ = env_params()
    rng = np.random.default_rng(23)
    burst = Burst(rng, num_ant, num_layer, data_symbols=4, noise_scale=3000, noise_shift=18)
    reads = ReadMonitor(dut)
    harness, _ = await run_bursts(dut, [burst], ready=0.3)
    await harness.wait_idle()
    burst.model()
    errors = compare(burst, symbol_beats(harness.beats), label="burst") + harness.errors + reads.errors
    data_beats = sum(len(burst.expected(record)) for record in burst.data_records)
    assert reads.taken == data_beats, f"{reads.taken} ML beats taken, {data_beats} expected"
    assert len(reads.issued) == reads.taken, f"{len(reads.issued)} reads issued for {reads.taken} beats"
    assert not errors, f"{len(errors)} mismatches, first: {errors[:5]}"


# ----------------------------------------------------------------------------
# pytest entry
# ----------------------------------------------------------------------------
TESTS = ["ml_pass_bit_true", "ml_read_backpressure", "ml_limit_smallest_q", "ml_limit_largest_q", "ml_rule_r8", "ml_back_to_back",
         "ml_cpe_faded_lower", "ml_cpe_faded_first_pilot", "ml_cpe_one_antenna",
         "ml_no_free_bank", "ml_no_free_bank_held_sink", "ml_held_sink_many_bursts", "ml_lost_preamble", "ml_pass_time", "ml_pass_time_128",
         "ml_shared_port_pass",
         "ml_shared_port_read", "ml_pass_other_bank",
         "ml_error_variance",
         "ml_rule_r8_long_sets", "ml_long_filter_smallest_q", "ml_long_filter", "ml_long_filter_odd_q"]


@pytest.mark.parametrize("testcase", TESTS)
def test_ffit_ml_large(testcase):
    import mrx_runner
    from test_ffit import run_build

    run_build(mrx_runner.LARGE, "ffit_large", testcase, module=sys.modules[__name__])


@pytest.mark.parametrize("testcase", TESTS)
def test_ffit_ml_small(testcase):
    import mrx_runner
    from test_ffit import run_build

    run_build(mrx_runner.SMALL, "ffit_small", testcase, module=sys.modules[__name__])
