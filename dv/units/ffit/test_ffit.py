# ============================================================================
# test_ffit.py : mrx_ffit unit tests against least squares
# ============================================================================

import os
import sys
from pathlib import Path

import numpy as np
import pytest
import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[1] / "lib"))
sys.path.insert(0, str(HERE.parent / "tfit"))

from model_ffit import (  # noqa: E402
    TBL_FFIT_MASK,
    TBL_FFIT_WEIGHT,
    FreqFitModel,
    layer_mask,
    lstsq_channel,
    make_freq_tables,
)
import mrx_bench  # noqa: E402
from model_tfit import (  # noqa: E402
    TBL_PATTERN,
    derive_streams,
    pack_desc,
    pattern_table,
    unpack_iq,
)

READ_LATENCY = 3
# A cluster word is read no earlier than NOISE_LAG cycles after its count, and
# the first RE beat leaves TRAIL_AFTER_WORD cycles after that read at the earliest
NOISE_LAG = 16
TRAIL_AFTER_WORD = 9
EVENT_ERASE = 7


def env_params():
    return (
        int(os.environ.get("MRX_NUM_ANT", "4")),
        int(os.environ.get("MRX_NUM_LAYER", "2")),
        int(os.environ.get("MRX_FFT_LOG2_MAX", "12")),
    )


def worked_pattern(cluster_size=14):
    pattern = [[0] * 32 for _ in range(4)]
    for row in range(4):
        for position in range(cluster_size, 32):
            pattern[row][position] = 1
    for row in (0, 2):
        pattern[row][4] = 2
        pattern[row][8] = 2
    for row in (1, 3):
        pattern[row][0] = 2
        pattern[row][12] = 2
    return pattern


def two_layer_pattern():
    """Layer 0 at positions 1 and 9, layer 1 at 5 and 13, null at 15."""
    pattern = [[0] * 32 for _ in range(4)]
    for row in range(4):
        for position in range(16, 32):
            pattern[row][position] = 1
        pattern[row][15] = 1
    for row in (0, 2):
        pattern[row][1] = 2
        pattern[row][5] = 3
    for row in (1, 3):
        pattern[row][9] = 2
        pattern[row][13] = 3
    return pattern


# ----------------------------------------------------------------------------
# Harness: a model of the mrx_tfit side and an equalizer sink
# ----------------------------------------------------------------------------
class FfitHarness:
    def __init__(self, dut):
        self.dut = dut
        self.num_ant, self.num_layer, self.fft_log2_max = env_params()
        self.cycle = 0
        self.queue = []
        self.slot_busy = [False, False]
        self.slot_record = [None, None]
        self.next_slot = 0
        self.done = [0, 0]
        self.final = [0, 0]
        self.beats = []
        self.events = 0
        self.errors = []
        self.ready_probability = 1.0
        self.cluster_gap = 20
        self.rng = np.random.default_rng(int(os.environ.get("MRX_SEED", "1")))
        self.progress_log = []
        self.progress_hold = False
        self.driven_done = [0, 0]
        self.driven_final = [0, 0]
        self.frees = 0
        # records queued ahead of the handshake, 0 takes a slot only when its record is offered
        self.record_depth = 0
        self.record_fifo = []

    async def start(self, watchdog_cycles=4_000_000):
        self.idle_inputs()
        await mrx_bench.start(self.dut, watchdog_cycles, reset_cycles=5)
        cocotb.start_soon(self.counter())
        cocotb.start_soon(self.link())
        cocotb.start_soon(self.responder())
        cocotb.start_soon(self.sink())

    def idle_inputs(self):
        dut = self.dut
        dut.scan_enable.value = 0
        dut.tbl_req_valid.value = 0
        dut.tbl_req_write.value = 0
        dut.tbl_req_bank.value = 0
        dut.tbl_req_id.value = 0
        dut.tbl_req_addr.value = 0
        dut.tbl_req_wdata.value = 0
        dut.tfit_ffit_valid.value = 0
        dut.tfit_ffit_desc.value = 0
        dut.tfit_ffit_info.value = 0
        dut.tfit_ffit_done.value = 0
        dut.tfit_ffit_final.value = 0
        dut.tfit_ffit_progress.value = 0
        dut.tfit_ffit_rd_data.value = 0
        dut.tfit_ffit_crd_data.value = 0
        dut.eq_ffit_ready.value = 0
        dut.ls_ffit_valid.value = 0
        dut.ls_ffit_type.value = 0
        dut.ls_ffit_ant.value = 0
        dut.ls_ffit_first.value = 0
        dut.ls_ffit_layer.value = 0
        dut.ls_ffit_desc.value = 0
        dut.ls_ffit_raw.value = 0
        dut.chk_bank.value = 0

    async def counter(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1

    async def watchdog(self, bound):
        start = self.cycle
        while self.cycle - start < bound:
            await RisingEdge(self.dut.clk)
        dut = self.dut
        state = {
            name: int(getattr(dut, name).value)
            for name in ("sym_state_reg", "out_valid_reg", "p1_valid_reg", "p2_valid_reg",
                         "emit_position_reg")
        }
        state.update({
            name: int(getattr(dut.u_coef, name).value)
            for name in ("coef_state_reg", "buffer_valid_reg", "coef_ordinal_reg")
        })
        dut._log.error(f"stuck: {state} beats {len(self.beats)} queue {len(self.queue)} "
                       f"done {self.done} final {self.final}")
        raise AssertionError(f"watchdog: no completion within {bound} cycles")

    async def table_write_many(self, table_id, entries, bank=0):
        dut = self.dut
        for index, word in entries.items():
            await FallingEdge(dut.clk)
            dut.tbl_req_valid.value = 1
            dut.tbl_req_write.value = 1
            dut.tbl_req_bank.value = bank
            dut.tbl_req_id.value = table_id
            dut.tbl_req_addr.value = index
            dut.tbl_req_wdata.value = int(word) & 0xFFFFFFFF
        await FallingEdge(dut.clk)
        dut.tbl_req_valid.value = 0
        for _ in range(8):
            await FallingEdge(dut.clk)

    async def table_read(self, table_id, index, bank=0):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.tbl_req_valid.value = 1
        dut.tbl_req_write.value = 0
        dut.tbl_req_bank.value = bank
        dut.tbl_req_id.value = table_id
        dut.tbl_req_addr.value = index
        await FallingEdge(dut.clk)
        dut.tbl_req_valid.value = 0
        answers = []
        for wait in range(1, 9):
            if int(dut.tbl_rsp_valid.value):
                answers.append((wait, int(dut.tbl_rsp_rdata.value)))
            await FallingEdge(dut.clk)
        return answers

    # ------------------------------------------------------------------
    # Records and stream slots, in the order mrx_tfit gives them
    # ------------------------------------------------------------------
    def post(self, record):
        self.queue.append(record)

    def take_slot(self, record):
        if self.slot_busy[self.next_slot]:
            return False
        slot = self.next_slot
        self.next_slot = 1 - self.next_slot
        self.slot_busy[slot] = True
        self.slot_record[slot] = record
        record["slot"] = slot
        record["timer"] = self.cluster_gap
        self.done[slot] = 0
        self.final[slot] = 0
        return True

    def drive_progress(self):
        # mrx_tfit strobes every count step and final flag, but not the clear of a new slot
        stepped = any(self.done[s] > self.driven_done[s] or self.final[s] > self.driven_final[s]
                      for s in (0, 1))
        self.driven_done = list(self.done)
        self.driven_final = list(self.final)
        self.dut.tfit_ffit_done.value = (self.done[1] << 10) | self.done[0]
        self.dut.tfit_ffit_final.value = (self.final[1] << 1) | self.final[0]
        self.dut.tfit_ffit_progress.value = int(stepped)

    async def link(self):
        dut = self.dut
        presented = None
        taken = False
        while True:
            await FallingEdge(dut.clk)
            if not int(dut.rst_n.value):
                presented = None
                taken = False
                dut.tfit_ffit_valid.value = 0
                dut.tfit_ffit_progress.value = 0
                continue
            # clusters of each owned slot become ready one by one
            for slot in (0, 1):
                record = self.slot_record[slot]
                if record is None or self.final[slot] or self.progress_hold:
                    continue
                record["timer"] -= 1
                if record["timer"] <= 0:
                    if self.done[slot] < record["ordinals"]:
                        self.done[slot] += 1
                        self.progress_log.append((self.cycle, slot, self.done[slot]))
                        record["timer"] = self.cluster_gap
                    else:
                        self.final[slot] = 1
            if int(dut.ffit_tfit_free.value):
                oldest = self.next_slot if self.slot_busy[self.next_slot] else 1 - self.next_slot
                if not self.slot_busy[oldest]:
                    self.errors.append("free with no slot owned")
                self.slot_busy[oldest] = False
                self.slot_record[oldest] = None
                self.frees += 1
            if presented is not None and taken:
                presented = None
                taken = False
                dut.tfit_ffit_valid.value = 0
                self.drive_progress()
                continue

            # mrx_tfit takes a slot as soon as it is free and queues the record behind it
            if self.record_depth:
                while self.queue and len(self.record_fifo) < self.record_depth:
                    if not self.queue[0]["marker"] and not self.take_slot(self.queue[0]):
                        break
                    self.record_fifo.append(self.queue.pop(0))
            source = self.record_fifo if self.record_depth else self.queue

            if presented is None and source:
                record = source[0]
                if not self.record_depth and not record["marker"] and not self.take_slot(record):
                    self.drive_progress()
                    continue
                source.pop(0)
                presented = record
                info = (record["marker"] | record["erase"] << 1 | record.get("slot", 0) << 2
                        | record["row"] << 3 | record["ns"] << 5 | record["present"] << 9
                        | record["layer1"] << 17)
                dut.tfit_ffit_valid.value = 1
                dut.tfit_ffit_desc.value = record["desc"]
                dut.tfit_ffit_info.value = info
            self.drive_progress()

            # ready depends on valid in the same cycle, so it is read after the inputs settle
            if presented is not None:
                await ReadOnly()
                taken = bool(int(dut.ffit_tfit_ready.value))

    async def responder(self):
        dut = self.dut
        stream_queue = [None] * READ_LATENCY
        cluster_queue = [None] * READ_LATENCY
        while True:
            await FallingEdge(dut.clk)
            stream_request = cluster_request = None
            if int(dut.ffit_tfit_rd_en.value):
                stream_request = (int(dut.ffit_tfit_rd_slot.value), int(dut.ffit_tfit_rd_addr.value))
                self.check_ready(*stream_request, stream=True)
            if int(dut.ffit_tfit_crd_en.value):
                cluster_request = (int(dut.ffit_tfit_crd_slot.value), int(dut.ffit_tfit_crd_addr.value))
                self.check_ready(*cluster_request, stream=False)
            stream_queue.append(stream_request)
            cluster_queue.append(cluster_request)
            request = stream_queue.pop(0)
            if request is not None and self.slot_record[request[0]] is not None:
                slot, address = request
                record = self.slot_record[slot]
                ordinal, stream = divmod(address, record["ns"])
                word = 0
                for ant in range(self.num_ant):
                    v = record["values"].get((ant, ordinal, stream), 0j)
                    word |= (((int(v.imag) & 0xFFFF) << 16) | (int(v.real) & 0xFFFF)) << (32 * ant)
                dut.tfit_ffit_rd_data.value = word
            request = cluster_queue.pop(0)
            if request is not None and self.slot_record[request[0]] is not None:
                slot, ordinal = request
                cluster, noise = self.slot_record[slot]["clusters"][ordinal]
                dut.tfit_ffit_crd_data.value = (cluster << 32) | noise

    def check_ready(self, slot, address, stream):
        record = self.slot_record[slot]
        if record is None:
            self.errors.append(f"read of unowned slot {slot}")
            return
        ordinal = address // record["ns"] if stream else address
        if ordinal >= self.done[slot]:
            self.errors.append(f"read of ordinal {ordinal} before it was written ({self.done[slot]})")

    async def sink(self):
        dut = self.dut
        held = None
        while True:
            await FallingEdge(dut.clk)
            if int(dut.events.value) >> EVENT_ERASE & 1:
                self.events += 1
            if not int(dut.rst_n.value):
                held = None
                continue
            valid = int(dut.ffit_eq_valid.value)
            # ready set now is sampled with this cycle's beat at the next rising edge
            ready = int(self.rng.random() < self.ready_probability)
            dut.eq_ffit_ready.value = ready
            if valid:
                beat = self.read_beat()
                if held is not None and beat != held:
                    self.errors.append("payload changed while stalled")
                if ready:
                    beat["cycle"] = self.cycle
                    self.beats.append(beat)
                    held = None
                else:
                    held = beat

    def read_beat(self):
        dut = self.dut
        h_word = int(dut.ffit_eq_h.value)
        h = [complex(*unpack_iq((h_word >> (32 * k)) & 0xFFFFFFFF)) for k in range(self.num_ant * self.num_layer)]
        return dict(
            sos=int(dut.ffit_eq_sos.value), eos=int(dut.ffit_eq_eos.value),
            marker=int(dut.ffit_eq_marker.value), soc=int(dut.ffit_eq_soc.value),
            eoc=int(dut.ffit_eq_eoc.value), cluster=int(dut.ffit_eq_cluster.value),
            sc=int(dut.ffit_eq_sc.value), noise=int(dut.ffit_eq_noise.value),
            erase=int(dut.ffit_eq_erase.value), h=h,
            desc=int(dut.ffit_eq_desc.value) if int(dut.ffit_eq_sos.value) else None,
        )


# ----------------------------------------------------------------------------
# Records and expectations
# ----------------------------------------------------------------------------
def make_record(rng, pattern, symbol_number, row, present, alloc, num_ant, ant_mask=None,
                erase=0, marker=0, cluster_size=14, first_sc=10, amplitude=4096.0, bank=0):
    streams, _, _ = derive_streams(pattern, cluster_size)
    layer1 = sum(1 << s for s, (_, layer) in enumerate(streams) if layer)
    ant_mask = (1 << num_ant) - 1 if ant_mask is None else ant_mask
    desc = pack_desc(KIND=1, SYMBOL=symbol_number, BURST_SYM=row, PERIOD=1, ANT_MASK=ant_mask,
                     CLUSTER_SIZE=cluster_size, FIRST_SC=first_sc, NUM_CLUSTERS=len(alloc),
                     DROP=marker, BANK=bank)
    clusters = [c for c, flag in enumerate(alloc) if flag]
    values = {}
    for ant in range(num_ant):
        for ordinal in range(len(clusters)):
            base = amplitude * (rng.normal() + 1j * rng.normal()) / np.sqrt(2)
            tilt = amplitude * 0.01 * (rng.normal() + 1j * rng.normal())
            for s, (position, _) in enumerate(streams):
                if not present >> s & 1:
                    continue
                v = base + tilt * position + 60 * (rng.normal() + 1j * rng.normal())
                values[(ant, ordinal, s)] = complex(np.clip(np.round(v.real), -32768, 32767),
                                                    np.clip(np.round(v.imag), -32768, 32767))
    noise = [int(rng.integers(1, 1 << 20)) for _ in clusters]
    return dict(desc=desc, marker=marker, erase=erase, row=row, ns=len(streams), present=present,
                layer1=layer1, values=values, clusters=list(zip(clusters, noise)),
                ordinals=len(clusters), ant_mask=ant_mask, cluster_size=cluster_size,
                first_sc=first_sc)


def expected_beats(record, pattern, model, num_ant, num_layer):
    streams, _, _ = derive_streams(pattern, record["cluster_size"])
    if record["marker"]:
        return [dict(marker=1)]
    data_positions = [x for x in range(record["cluster_size"]) if pattern[record["row"]][x] == 0]
    if not data_positions or not record["clusters"]:
        return [dict(marker=1)]
    erased = record["erase"] or model.erased(record["present"], record["layer1"])
    beats = []
    for ordinal, (cluster, noise) in enumerate(record["clusters"]):
        for number, x in enumerate(data_positions):
            h_bits, h_ref = [], []
            for ant in range(num_ant):
                for layer in range(num_layer):
                    mask = layer_mask(record["present"], record["layer1"], layer)
                    active = record["ant_mask"] >> ant & 1
                    if erased or not active:
                        h_bits.append(0j)
                        h_ref.append(None)
                        continue
                    weights = model.weight_set(layer, mask)
                    values = [record["values"].get((ant, ordinal, s), 0j) for s in range(len(streams))]
                    a6, b6 = model.coefficients(weights, values, len(streams))
                    h_bits.append(model.evaluate(a6, b6, x))
                    used = [s for s in range(len(streams)) if mask >> s & 1]
                    h_ref.append(lstsq_channel([streams[s][0] for s in used], [values[s] for s in used], x))
            beats.append(dict(
                marker=0, cluster=cluster, sc=record["first_sc"] + cluster * record["cluster_size"] + x,
                soc=int(number == 0), eoc=int(number == len(data_positions) - 1), noise=noise,
                erase=int(bool(erased)), h=h_bits, h_ref=h_ref))
    beats[0]["sos"] = 1
    beats[-1]["eos"] = 1
    return beats


def check_beats(harness, records, pattern, model):
    errors = list(harness.errors)
    got = harness.beats
    position = 0
    for number, record in enumerate(records):
        wanted = expected_beats(record, pattern, model, harness.num_ant, harness.num_layer)
        for k, want in enumerate(wanted):
            if position >= len(got):
                errors.append(f"record {number}: missing beats")
                break
            beat = got[position]
            position += 1
            if want["marker"]:
                if not (beat["marker"] and beat["sos"] and beat["eos"]):
                    errors.append(f"record {number}: expected a marker beat, got {beat}")
                if beat["desc"] != record["desc"]:
                    errors.append(f"record {number}: marker descriptor differs")
                continue
            for field in ("cluster", "sc", "soc", "eoc", "noise", "erase"):
                if beat[field] != want[field]:
                    errors.append(f"record {number} beat {k}: {field} {beat[field]} != {want[field]}")
            if beat["sos"] != want.get("sos", 0) or beat["eos"] != want.get("eos", 0) or beat["marker"]:
                errors.append(f"record {number} beat {k}: framing sos {beat['sos']} eos {beat['eos']}")
            if beat["sos"] and beat["desc"] != record["desc"]:
                errors.append(f"record {number}: descriptor differs")
            for pair, (h, h_bits, h_ref) in enumerate(zip(beat["h"], want["h"], want["h_ref"])):
                if h != h_bits:
                    errors.append(f"record {number} beat {k} pair {pair}: {h} != bit-true {h_bits}")
                if h_ref is not None and (abs(h.real - h_ref.real) > 1 or abs(h.imag - h_ref.imag) > 1):
                    errors.append(f"record {number} beat {k} pair {pair}: {h} vs lstsq {h_ref}")
    if position != len(got):
        errors.append(f"{len(got) - position} unexpected beats")
    if errors:
        for line in errors[:30]:
            harness.dut._log.error(line)
        raise AssertionError(f"{len(errors)} mismatches, first: {errors[0]}")


async def run_records(harness, records, pattern, model, bound=100000):
    dog = cocotb.start_soon(harness.watchdog(bound))
    base = len(harness.beats)
    for record in records:
        harness.post(record)
    wanted = sum(len(expected_beats(r, pattern, model, harness.num_ant, harness.num_layer)) for r in records)
    while len(harness.beats) - base < wanted:
        await FallingEdge(harness.dut.clk)
    for _ in range(40):
        await FallingEdge(harness.dut.clk)
    assert int(harness.dut.gate_en.value) == 0, "clock enable still on with no work"
    assert not any(harness.slot_busy), f"stream slots still owned: {harness.slot_busy}"
    dog.cancel()
    beats = harness.beats
    harness.beats = beats[base:]
    try:
        check_beats(harness, records, pattern, model)
    finally:
        harness.beats = beats


async def setup(dut, pattern, masks_by_layer, missing=(), size=32):
    harness = FfitHarness(dut)
    await harness.start()
    streams, _, _ = derive_streams(pattern, size)
    positions = [p for p, _ in streams]
    tables = make_freq_tables(positions, masks_by_layer, missing)
    await harness.table_write_many(TBL_PATTERN, pattern_table(pattern))
    for table_id, entries in tables.items():
        await harness.table_write_many(table_id, entries)
    return harness, FreqFitModel(tables, harness.num_layer)


def layer_masks(num_layer, layer0, layer1=(0,)):
    masks = {0: set(layer0)}
    if num_layer > 1:
        masks[1] = set(layer1)
    return masks


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
@cocotb.test()
async def worked_layout(dut):
    """Four streams of the worked layout, every data RE against lstsq."""
    num_ant, num_layer, _ = env_params()
    pattern = worked_pattern()
    harness, model = await setup(dut, pattern, layer_masks(num_layer, [0b1111, 0b0110, 0b1001]))
    rng = np.random.default_rng(1)
    alloc = [1, 0, 1, 1, 0, 1, 1]
    records = [make_record(rng, pattern, k, k % 2, 0b1111, alloc, num_ant) for k in range(4)]
    records.append(make_record(rng, pattern, 4, 0, 0b0110, alloc, num_ant))
    records.append(make_record(rng, pattern, 5, 1, 0b1001, alloc, num_ant, ant_mask=0b1))
    await run_records(harness, records, pattern, model)


@cocotb.test()
async def pattern_above_cluster(dut):
    """PATTERN positions 14 to 31 of every row hold random types, data and
    pilots of both layers included, with S = 14. The data positions and the
    streams follow the positions below S alone, so every beat equals the
    model of the worked layout."""
    num_ant, num_layer, _ = env_params()
    pattern = worked_pattern()
    rng = np.random.default_rng(9)
    for row in range(4):
        for position in range(14, 32):
            pattern[row][position] = int(rng.integers(0, 4))
    assert len(derive_streams(pattern)[0]) > 8 and len(derive_streams(pattern, 14)[0]) == 4
    harness, model = await setup(dut, pattern, layer_masks(num_layer, [0b1111, 0b0110]), size=14)
    alloc = [1, 0, 1, 1, 0, 1]
    records = [make_record(rng, pattern, k, k % 2, 0b1111, alloc, num_ant) for k in range(4)]
    records.append(make_record(rng, pattern, 4, 0, 0b0110, alloc, num_ant))
    await run_records(harness, records, pattern, model)


@cocotb.test()
async def ml_burst_end_marker(dut):
    """Three ML bursts of one preamble per layer and one data symbol. The data
    symbol of the first carries no BURST_END and is followed, on the ML link
    and as a marker record, by the burst-end marker that mrx_cp sends when a
    frame ends in skip symbols (KIND 0 with DROP and BURST_END). The marker
    ends the first burst and releases its bank, so the third burst, sent once
    the first two have drained, claims that bank: no ML_DROP, and every
    channel and CPE sum equals the model."""
    from test_ffit_ml import BEAT_MARKER, Burst, compare, run_bursts, symbol_beats

    num_ant, num_layer, _ = env_params()
    rng = np.random.default_rng(41)
    bursts = [Burst(rng, num_ant, num_layer, m=1, data_symbols=1, start_symbol=10 * k) for k in range(3)]
    harness, built = await run_bursts(dut, bursts, hold_records=True)

    # The first burst's data symbol loses BURST_END and the marker follows it
    frames0, records0 = built[0]
    last = records0[-1]["desc"]
    opened = last & ~(1 << 38)
    marker = (opened & ~(3 << 34) & ~(15 << 65)) | (1 << 76) | (1 << 38)
    held = [frame for frame in harness.frames if frame in built[2][0]]
    harness.frames = [frame for frame in harness.frames if frame not in built[2][0]]
    end = harness.frames.index(frames0[-1])
    harness.frames = [[(t, a, f, lay, opened if d == last else d, raw) for t, a, f, lay, d, raw in frame]
                      for frame in harness.frames]
    harness.frames.insert(end + 1, [(BEAT_MARKER, bursts[0].active()[0], 1, 0, marker, 0j)])
    records0[-1]["desc"] = opened
    records0.append(bursts[0].record(marker, marker=1))
    harness.queue.extend(records0 + built[1][1])
    await harness.wait_idle()
    owned = int(dut.sts_ml_owned.value)
    assert owned == 0, f"banks {owned:#x} still owned after the first two bursts drained"
    harness.frames.extend(held)
    harness.queue.extend(built[2][1])
    await harness.wait_idle()

    assert harness.drops == 0, f"{harness.drops} ML_DROP events, the first burst kept its bank"
    for burst in bursts:
        burst.model()
    symbols = symbol_beats(harness.beats)
    per = bursts[0].m * num_layer + 1
    errors = compare(bursts[0], symbols[:per + 1], label="first")
    errors += compare(bursts[1], symbols[per + 1:2 * per + 1], label="second")
    errors += compare(bursts[2], symbols[2 * per + 1:], label="third")
    errors += harness.errors
    wanted = bursts[0].cpe + bursts[1].cpe + bursts[2].cpe
    if harness.cpe != wanted:
        errors.append(f"CPE sums {harness.cpe} != {wanted}")
    assert not errors, f"{len(errors)} mismatches, first: {errors[:5]}"


@cocotb.test()
async def absent_streams_and_erase(dut):
    """Masks of present streams choose the sets, a mask with no set erases."""
    num_ant, num_layer, _ = env_params()
    pattern = worked_pattern()
    harness, model = await setup(dut, pattern, layer_masks(num_layer, [0b1111, 0b0010, 0b0100]))
    rng = np.random.default_rng(2)
    alloc = [1, 1, 0, 1]
    records = [
        make_record(rng, pattern, 0, 0, 0b0010, alloc, num_ant),
        make_record(rng, pattern, 1, 0, 0b0110, alloc, num_ant),
        make_record(rng, pattern, 2, 1, 0b1111, alloc, num_ant),
    ]
    await run_records(harness, records, pattern, model)
    assert harness.events == 3, f"{harness.events} ERASE events for 3 erased clusters"
    erased = int(dut.sts_erased.value)
    assert erased == 3, f"erased counter {erased}"


@cocotb.test()
async def markers_and_empty(dut):
    """Markers, ML erasure and a symbol without clusters keep their order."""
    num_ant, num_layer, _ = env_params()
    pattern = worked_pattern()
    harness, model = await setup(dut, pattern, layer_masks(num_layer, [0b1111]))
    rng = np.random.default_rng(3)
    alloc = [1, 0, 1]
    records = [
        make_record(rng, pattern, 0, 0, 0, alloc, num_ant, marker=1),
        make_record(rng, pattern, 1, 1, 0b1111, alloc, num_ant),
        make_record(rng, pattern, 2, 0, 0, alloc, num_ant, erase=1),
        make_record(rng, pattern, 3, 1, 0b1111, [0, 0, 0], num_ant),
        make_record(rng, pattern, 4, 0, 0, alloc, num_ant, marker=1),
        make_record(rng, pattern, 5, 0, 0b1111, alloc, num_ant),
    ]
    await run_records(harness, records, pattern, model)


@cocotb.test()
async def backpressure(dut):
    """Equalizer ready on 30% of cycles, payload held while stalled."""
    num_ant, num_layer, _ = env_params()
    pattern = two_layer_pattern() if num_layer > 1 else worked_pattern()
    streams, _, _ = derive_streams(pattern)
    all_layer0 = sum(1 << s for s, (_, layer) in enumerate(streams) if layer == 0)
    all_layer1 = sum(1 << s for s, (_, layer) in enumerate(streams) if layer == 1)
    harness, model = await setup(dut, pattern, layer_masks(num_layer, [all_layer0], [all_layer1]))
    harness.ready_probability = 0.3
    harness.cluster_gap = 4
    rng = np.random.default_rng(4)
    alloc = [1, 1, 1, 0, 1]
    present = all_layer0 | all_layer1
    records = [make_record(rng, pattern, k, k % 2, present, alloc, num_ant, cluster_size=16) for k in range(5)]
    await run_records(harness, records, pattern, model)


@cocotb.test()
async def trailing_latency(dut):
    """Clusters start as soon as they are counted, their words are read once
    the lag has passed, and the latency is measured."""
    num_ant, num_layer, _ = env_params()
    pattern = worked_pattern()
    harness, model = await setup(dut, pattern, layer_masks(num_layer, [0b1111]))
    harness.cluster_gap = 60
    rng = np.random.default_rng(5)
    alloc = [1, 1, 1, 1]
    records = [make_record(rng, pattern, 0, 0, 0b1111, alloc, num_ant)]
    await run_records(harness, records, pattern, model)
    firsts = [b["cycle"] for b in harness.beats if b["soc"]]
    ready = [cycle for cycle, slot, done in harness.progress_log]
    latency = [first - written for first, written in zip(firsts, ready)]
    cocotb.log.warning(f"cluster written to first RE beat: {latency} cycles")
    assert max(latency) <= NOISE_LAG + TRAIL_AFTER_WORD, f"latency {latency}"
    gaps = [firsts[k + 1] - firsts[k] for k in range(len(firsts) - 1)]
    assert min(gaps) >= 50, "a cluster started before it was written"


@cocotb.test()
async def progress_with_link_idle(dut):
    """Clusters written after the record is taken start on progress alone."""
    num_ant, num_layer, _ = env_params()
    pattern = worked_pattern()
    harness, model = await setup(dut, pattern, layer_masks(num_layer, [0b1111]))
    harness.cluster_gap = 60
    rng = np.random.default_rng(8)
    record = make_record(rng, pattern, 0, 1, 0b1111, [1, 0, 1, 1, 1], num_ant)

    # record offered but not taken
    waiting_cycles = 0

    async def count_waiting():
        nonlocal waiting_cycles
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if int(dut.tfit_ffit_valid.value) and not int(dut.ffit_tfit_ready.value):
                waiting_cycles += 1

    counter = cocotb.start_soon(count_waiting())
    await run_records(harness, [record], pattern, model, bound=2000)
    counter.cancel()
    assert waiting_cycles == 0, f"record link held valid for {waiting_cycles} cycles after the transfer"

    # cluster start after its write
    firsts = [b["cycle"] for b in harness.beats if b["soc"]]
    written = [cycle for cycle, slot, done in harness.progress_log]
    assert len(firsts) == len(written) == record["ordinals"], f"{len(firsts)} clusters, {len(written)} written"
    latency = [first - cycle for first, cycle in zip(firsts, written)]
    assert max(latency) <= NOISE_LAG + TRAIL_AFTER_WORD, f"latency {latency}"


@cocotb.test()
async def idle_before_fit(dut):
    """The gate closes on a taken record whose fit has not started, and the
    whole fit landing at once wakes the unit."""
    num_ant, num_layer, _ = env_params()
    pattern = worked_pattern()
    harness, model = await setup(dut, pattern, layer_masks(num_layer, [0b1111]))
    rng = np.random.default_rng(9)
    record = make_record(rng, pattern, 0, 0, 0b1111, [1, 1, 0, 1, 1], num_ant)
    dog = cocotb.start_soon(harness.watchdog(20000))
    harness.progress_hold = True
    harness.post(record)

    # record taken and weight sets loaded, no cluster written
    while harness.queue:
        await FallingEdge(dut.clk)
    for _ in range(200):
        await FallingEdge(dut.clk)
    assert not int(dut.tfit_ffit_valid.value), "record not taken"
    enabled = 0
    for _ in range(2000):
        await FallingEdge(dut.clk)
        enabled += int(dut.gate_en.value)
    assert enabled == 0, f"gate open on {enabled} of 2000 cycles while the fit was pending"
    assert not harness.beats, "beats sent before any cluster was written"

    # every cluster and the final flag in one cycle
    slot = record["slot"]
    harness.done[slot] = record["ordinals"]
    harness.final[slot] = 1
    wanted = len(expected_beats(record, pattern, model, num_ant, num_layer))
    while len(harness.beats) < wanted:
        await FallingEdge(dut.clk)
    for _ in range(40):
        await FallingEdge(dut.clk)
    assert int(dut.gate_en.value) == 0, "clock enable still on with no work"
    assert not any(harness.slot_busy), f"stream slots still owned: {harness.slot_busy}"
    dog.cancel()
    check_beats(harness, [record], pattern, model)


@cocotb.test()
async def table_access(dut):
    """Reads return what was written, one answer per request."""
    harness = FfitHarness(dut)
    await harness.start()
    for bank in (0, 1):
        for table_id, index, word, expected in (
            (TBL_FFIT_WEIGHT, 5, 0x80000001, 0x80000001),
            (TBL_FFIT_WEIGHT, 1023, 0x7FFFFFFF, 0x7FFFFFFF),
            (TBL_FFIT_MASK, 300, 0x5F, 0x5F),
        ):
            await harness.table_write_many(table_id, {index: word}, bank)
            answers = await harness.table_read(table_id, index, bank)
            assert len(answers) == 1 and answers[0][1] == expected, f"{table_id:#x}: {answers}"
    assert not await harness.table_read(0x1C, 0), "answered a table of another unit"


@cocotb.test()
async def reset_under_traffic(dut):
    """Reset while beats are in flight, then traffic from the first cycle."""
    num_ant, num_layer, _ = env_params()
    pattern = worked_pattern()
    harness, model = await setup(dut, pattern, layer_masks(num_layer, [0b1111]))
    rng = np.random.default_rng(6)
    alloc = [1, 1, 1]
    harness.ready_probability = 0.5
    for k in range(3):
        harness.post(make_record(rng, pattern, k, k % 2, 0b1111, alloc, num_ant))
    for _ in range(120):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    harness.queue.clear()
    harness.record_fifo.clear()
    for _ in range(3):
        await FallingEdge(dut.clk)
    harness.slot_busy = [False, False]
    harness.slot_record = [None, None]
    harness.next_slot = 0
    harness.done = [0, 0]
    harness.final = [0, 0]
    harness.beats.clear()
    dut.tfit_ffit_valid.value = 0
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    assert int(dut.ffit_eq_valid.value) == 0
    await harness.table_write_many(TBL_PATTERN, pattern_table(pattern))
    streams, _, _ = derive_streams(pattern)
    tables = make_freq_tables([p for p, _ in streams], layer_masks(num_layer, [0b1111]))
    for table_id, entries in tables.items():
        await harness.table_write_many(table_id, entries)
    records = [make_record(rng, pattern, 10 + k, k % 2, 0b1111, alloc, num_ant) for k in range(2)]
    await run_records(harness, records, pattern, model)


@cocotb.test()
async def size_decrease(dut):
    """A symbol of the largest FFT size is followed by 128-point symbols of the other bank.

    Slots are taken as soon as they are freed, as the record queue of mrx_tfit allows, so the
    slot of the large symbol is cleared and refilled while its last clusters are still sent.
    """
    num_ant, num_layer, fft_log2_max = env_params()
    pattern = two_layer_pattern() if num_layer > 1 else worked_pattern(16)
    streams, _, _ = derive_streams(pattern)
    positions = [p for p, _ in streams]
    all_layer0 = sum(1 << s for s, (_, layer) in enumerate(streams) if layer == 0)
    all_layer1 = sum(1 << s for s, (_, layer) in enumerate(streams) if layer == 1)
    masks = layer_masks(num_layer, [all_layer0], [all_layer1])
    harness, model = await setup(dut, pattern, masks)

    # second bank for the small frame
    await harness.table_write_many(TBL_PATTERN, pattern_table(pattern), bank=1)
    for table_id, entries in make_freq_tables(positions, masks).items():
        await harness.table_write_many(table_id, entries, bank=1)

    harness.record_depth = 4
    harness.cluster_gap = 2
    rng = np.random.default_rng(9)
    present = all_layer0 | all_layer1
    large = [1] * ((1 << fft_log2_max) // 16)
    small = [1] * (128 // 16)
    records = [make_record(rng, pattern, 0, 0, present, large, num_ant, cluster_size=16, first_sc=0)]
    for k in range(6):
        records.append(make_record(rng, pattern, 1 + k, (k + 1) % 2, present, small, num_ant,
                                   cluster_size=16, first_sc=0, bank=1))
    await run_records(harness, records, pattern, model, bound=40000)


@cocotb.test()
async def largest_cluster_count(dut):
    """Every cluster of the largest FFT size at the smallest cluster size, then a small symbol."""
    num_ant, num_layer, fft_log2_max = env_params()

    # 8-subcarrier clusters, pilots at 1 and 5 or 3 and 7
    pattern = [[1] * 32 for _ in range(4)]
    for row in range(4):
        for position in range(8):
            pattern[row][position] = 0
    for row in (0, 2):
        pattern[row][1] = 2
        pattern[row][5] = 2
    for row in (1, 3):
        pattern[row][3] = 2
        pattern[row][7] = 2
    harness, model = await setup(dut, pattern, layer_masks(num_layer, [0b1111]))
    harness.record_depth = 4
    harness.cluster_gap = 2
    rng = np.random.default_rng(10)
    largest = [1] * ((1 << fft_log2_max) // 8)
    records = [
        make_record(rng, pattern, 0, 0, 0b1111, largest, num_ant, cluster_size=8, first_sc=0),
        make_record(rng, pattern, 1, 1, 0b1111, [1] * 16, num_ant, cluster_size=8, first_sc=0),
    ]
    await run_records(harness, records, pattern, model, bound=40000)


def interleaved_pattern(row0, row1, cluster_size=32):
    """Layer 0 pilots of row 0 and row 1 at the given positions, period 2."""
    pattern = [[0] * 32 for _ in range(4)]
    for row in range(4):
        for position in range(cluster_size, 32):
            pattern[row][position] = 1
        for position in (row0 if row % 2 == 0 else row1):
            pattern[row][position] = 2
    return pattern


def uniform_record(rng, pattern, symbol_number, row, present, num_ant, amplitudes, cluster_size=32):
    streams, _, _ = derive_streams(pattern)
    desc = pack_desc(KIND=1, SYMBOL=symbol_number & 0xFF, BURST_SYM=row, PERIOD=1,
                     ANT_MASK=(1 << num_ant) - 1, CLUSTER_SIZE=cluster_size, FIRST_SC=0,
                     NUM_CLUSTERS=1)
    values = {}
    for ant in range(num_ant):
        amplitude = amplitudes[ant % len(amplitudes)]
        for s in range(len(streams)):
            if present >> s & 1:
                values[(ant, 0, s)] = complex(int(rng.integers(-amplitude, amplitude + 1)),
                                              int(rng.integers(-amplitude, amplitude + 1)))
    return dict(desc=desc, marker=0, erase=0, row=row, ns=len(streams), present=present, layer1=0,
                values=values, clusters=[(0, 1234)], ordinals=1, ant_mask=(1 << num_ant) - 1,
                cluster_size=cluster_size, first_sc=0, amplitudes=amplitudes)


def clamp16(value):
    return min(32767.0, max(-32768.0, value))


@cocotb.test()
async def full_range_lstsq(dut):
    """Uniform stream values up to full scale, every mask of two layouts, against lstsq.

    Each antenna takes one amplitude, so one symbol per mask covers all of them.
    """
    num_ant, num_layer, _ = env_params()
    layouts = [
        ("spread", [1, 9, 17, 25], [5, 13, 21, 29]),
        ("edge", [24, 26, 28, 30], [25, 27, 29, 31]),
    ]
    amplitudes = (8000, 16000, 32767)
    rng = np.random.default_rng(7)
    harness = FfitHarness(dut)
    await harness.start()
    harness.cluster_gap = 2
    worst = {}
    errors = []
    symbol_number = 0
    for name, row0, row1 in layouts:
        pattern = interleaved_pattern(row0, row1)
        streams, _, _ = derive_streams(pattern)
        positions = [p for p, _ in streams]
        await harness.table_write_many(TBL_PATTERN, pattern_table(pattern))
        masks = list(range(1, 1 << len(streams)))
        for start in range(0, len(masks), 60):
            batch = masks[start:start + 60]
            tables = make_freq_tables(positions, layer_masks(num_layer, batch))
            for table_id, entries in tables.items():
                await harness.table_write_many(table_id, entries)
            model = FreqFitModel(tables, num_layer)
            records = []
            for mask in batch:
                records.append(uniform_record(rng, pattern, symbol_number, symbol_number % 2, mask,
                                              num_ant, amplitudes))
                symbol_number += 1
            dog = cocotb.start_soon(harness.watchdog(200 * len(records) + 2000))
            base = len(harness.beats)
            for record in records:
                harness.post(record)
            wanted = sum(len(expected_beats(r, pattern, model, num_ant, num_layer)) for r in records)
            while len(harness.beats) - base < wanted:
                await FallingEdge(dut.clk)
            dog.cancel()
            got = harness.beats[base:]
            if len(got) != wanted:
                errors.append(f"{name}: {len(got)} beats, {wanted} expected")
                continue
            index = 0
            for record in records:
                used = [s for s in range(len(streams)) if record["present"] >> s & 1]
                data_positions = [x for x in range(32) if pattern[record["row"]][x] == 0]
                for x in data_positions:
                    beat = got[index]
                    index += 1
                    for ant in range(num_ant):
                        values = [record["values"][(ant, 0, s)] for s in used]
                        ref = lstsq_channel([positions[s] for s in used], values, x)
                        h = beat["h"][ant * num_layer]
                        every = [record["values"].get((ant, 0, s), 0j) for s in range(len(streams))]
                        a8, b8 = model.coefficients(model.weight_set(0, record["present"]), every,
                                                    len(streams))
                        if h != model.evaluate(a8, b8, x) and len(errors) < 2000:
                            errors.append(f"{name} mask {record['present']:#04x} x {x} ant {ant}: "
                                          f"{h} != bit-true {model.evaluate(a8, b8, x)}")
                        error = max(abs(h.real - clamp16(ref.real)), abs(h.imag - clamp16(ref.imag)))
                        amplitude = record["amplitudes"][ant % len(record["amplitudes"])]
                        key = (name, amplitude)
                        worst[key] = max(worst.get(key, 0.0), error)
                        if error > 1.0 and len(errors) < 2000:
                            errors.append(f"{name} mask {record['present']:#04x} amplitude "
                                          f"{amplitude} x {x} ant {ant}: {h} vs lstsq {ref}")
    for key in sorted(worst):
        cocotb.log.warning(f"largest error against lstsq, {key[0]} layout at +/-{key[1]}: "
                           f"{worst[key]:.3f} LSB")
    errors.extend(harness.errors)
    if errors:
        for line in errors[:20]:
            dut._log.error(line)
        raise AssertionError(f"{len(errors)} values off lstsq by more than 1 LSB, first: {errors[0]}")


# ----------------------------------------------------------------------------
# pytest entry
# ----------------------------------------------------------------------------
REPO = HERE.parents[2]
sys.path.insert(0, str(REPO / "dv" / "lib"))

TESTS = [
    "worked_layout",
    "absent_streams_and_erase",
    "markers_and_empty",
    "backpressure",
    "trailing_latency",
    "progress_with_link_idle",
    "idle_before_fit",
    "table_access",
    "reset_under_traffic",
    "full_range_lstsq",
    "size_decrease",
    "largest_cluster_count",
    "pattern_above_cluster",
    "ml_burst_end_marker",
]


def run_build(params, name, testcase, module=None):
    import mrx_runner

    common = [
        "rtl/common/mrx_ram_sp.v",
        "rtl/common/mrx_ram_sp_macro.v",
        "rtl/common/mrx_clock_gate.v",
        "rtl/common/mrx_clock_gate_hold.v",
        "rtl/common/mrx_mul_split.v",
    ]
    extra_env = {
        "MRX_NUM_ANT": str(params["NUM_ANT"]),
        "MRX_NUM_LAYER": str(params["NUM_LAYER"]),
        "MRX_FFT_LOG2_MAX": str(params["FFT_LOG2_MAX"]),
    }
    mrx_runner.run(
        toplevel="mrx_ffit",
        sources=common + [str(p) for p in mrx_runner.filelist("ffit/ffit.f")],
        test_module=module or sys.modules[__name__],
        build_name=name,
        parameters=params,
        checkers=["dv/sva/mrx_ffit_checker.sv"],
        testcase=testcase,
        extra_env=extra_env,
    )


@pytest.mark.parametrize("testcase", TESTS)
def test_ffit_large(testcase):
    import mrx_runner

    run_build(mrx_runner.LARGE, "ffit_large", testcase)


@pytest.mark.parametrize("testcase", ["worked_layout", "backpressure", "markers_and_empty",
                                      "idle_before_fit", "size_decrease", "largest_cluster_count",
                                      "pattern_above_cluster", "ml_burst_end_marker"])
def test_ffit_small(testcase):
    import mrx_runner

    run_build(mrx_runner.SMALL, "ffit_small", testcase)
