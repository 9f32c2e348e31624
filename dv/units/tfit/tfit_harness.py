# ============================================================================
# tfit_harness.py : drivers and models around mrx_tfit
# ============================================================================

import os
import sys
from pathlib import Path

import numpy as np
import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "lib"))
import mrx_bench  # noqa: E402

from model_tfit import (
    DESC_FIELDS,
    TBL_CLUSTER,
    TBL_PATTERN,
    KIND_DATA,
    derive_streams,
    pack_desc,
    pattern_row,
    pattern_table,
    unpack_iq,
)

HIST_LATENCY = 4
READ_LATENCY = 3
# Read runs of the stream buffer link: at most READ_RUN reads, then at least READ_GAP idle cycles
READ_RUN = 8
READ_GAP = 4
# A cluster word is read no earlier than NOISE_LAG cycles after tfit_ffit_done counts its cluster
NOISE_LAG = 16
HISTORY_SLOTS = 15


def env_params():
    num_ant = int(os.environ.get("MRX_NUM_ANT", "4"))
    fft_log2_max = int(os.environ.get("MRX_FFT_LOG2_MAX", "12"))
    return num_ant, fft_log2_max


# ----------------------------------------------------------------------------
# Patterns
# ----------------------------------------------------------------------------
def worked_pattern():
    """Pilots at positions 4 and 8 on even rows, 0 and 12 on odd rows."""
    pattern = [[0] * 32 for _ in range(4)]
    for row in range(4):
        for position in range(14, 32):
            pattern[row][position] = 1
    for row in (0, 2):
        pattern[row][4] = 2
        pattern[row][8] = 2
    for row in (1, 3):
        pattern[row][0] = 2
        pattern[row][12] = 2
    return pattern


# ----------------------------------------------------------------------------
# Stimulus
# ----------------------------------------------------------------------------
def make_symbols(bursts, lb, la, ant_mask, clusters, period=2, mode=0, floor=1000, frame=0, size=16):
    """bursts: list of lengths, or ("drop",), ("pre",), ("gap", n). Returns symbol dicts."""
    symbols = []
    number = 0
    for burst in bursts:
        if isinstance(burst, tuple):
            if burst[0] == "drop":
                symbols.append(dict(KIND=KIND_DATA, DROP=1, SYMBOL=number, FRAME=frame, BURST_SYM=0,
                                    PERIOD=period - 1, LB=lb, LA=la, ANT_MASK=ant_mask,
                                    NUM_CLUSTERS=clusters, NOISE_FLOOR=floor, CLUSTER_SIZE=size))
                number += 1
            elif burst[0] == "pre":
                symbols.append(dict(KIND=2, SYMBOL=number, FRAME=frame, BURST_SYM=0, PERIOD=period - 1,
                                    LB=lb, LA=la, ANT_MASK=ant_mask, NUM_CLUSTERS=clusters,
                                    NOISE_FLOOR=floor, CLUSTER_SIZE=size))
                number += 1
            elif burst[0] == "gap":
                number += burst[1]
            elif burst[0] == "frame":
                frame += 1
                number = 0
                if symbols:
                    symbols[-1]["FRAME_LAST"] = 1
            continue
        for k in range(burst):
            symbols.append(dict(
                KIND=KIND_DATA, SYMBOL=number, FRAME=frame, BURST_SYM=k, PERIOD=period - 1,
                BURST_START=int(k == 0), BURST_END=int(k == burst - 1), SEG_START=int(k == 0),
                LB=lb, LA=la, ANT_MASK=ant_mask, NUM_CLUSTERS=clusters, FIT_MODE=mode,
                NOISE_FLOOR=floor, CLUSTER_SIZE=size))
            number += 1
    return symbols


def make_pilots(rng, symbols, pattern, num_ant, ordinals, snr_db, amplitude=4096.0, size=32):
    """Raw pilots per (symbol, antenna): a line in time plus a bend and AWGN."""
    streams, _, row_stream = derive_streams(pattern, size)
    n_streams = len(streams)
    start = rng.normal(size=(num_ant, ordinals, n_streams, 2)) @ np.array([1, 1j])
    slope = rng.normal(size=(num_ant, ordinals, n_streams, 2)) @ np.array([1, 1j])
    start *= amplitude / np.sqrt(2)
    slope *= amplitude * 0.02
    sigma = amplitude * 10 ** (-snr_db / 20)
    pilots = {}
    for index, symbol in enumerate(symbols):
        if symbol.get("DROP", 0):
            continue
        row = pattern_row(symbol)
        for ant in range(num_ant):
            if not symbol["ANT_MASK"] >> ant & 1:
                continue
            lanes = row_stream[row] if symbol["KIND"] == KIND_DATA else []
            values = np.zeros((ordinals, max(1, len(lanes))), dtype=complex)
            for lane, stream in enumerate(lanes):
                clean = start[ant, :, stream] + slope[ant, :, stream] * index
                clean += 0.002 * amplitude * np.sin(0.3 * index + stream)
                noise = sigma / np.sqrt(2) * (rng.normal(size=ordinals) + 1j * rng.normal(size=ordinals))
                sample = clean + noise
                values[:, lane] = np.clip(np.round(sample.real), -32768, 32767) + 1j * np.clip(
                    np.round(sample.imag), -32768, 32767)
            pilots[(index, ant)] = values[:, : len(lanes)] if lanes else values[:, :0]
    return pilots


# ----------------------------------------------------------------------------
# Harness
# ----------------------------------------------------------------------------
class TfitHarness:
    def __init__(self, dut, num_ant, fft_log2_max):
        self.dut = dut
        self.num_ant = num_ant
        self.fft_log2_max = fft_log2_max
        self.cycle = 0
        self.history = {}
        self.slot_owner = {}
        self.outstanding = []
        self.history_slots = HISTORY_SLOTS
        self.next_slot = 0
        self.pending_reads = []
        self.table_responses = 0
        self.table_requests = 0
        self.table_read_data = []
        self.beats = []
        self.snr = []
        self.last_noise = {}
        self.records = []
        self.hold_cycles = 0
        self.extra_gap = 0
        self.read_early = False
        self.ready_probability = 1.0
        self.rng = np.random.default_rng(int(os.environ.get("MRX_SEED", "1")))
        self.errors = []
        self.free_pulses = 0
        self.slot_free_log = []
        self.consumer_enabled = True
        self.arrivals = []
        self.beat_cycles = []
        self.noise_errors = []
        # Pilots of an antenna frame written so far, while mrx_ls writes it
        self.written = {}
        self.stream_pilots = False
        self.pilot_gap = (0, 4)
        self.open_reads = 0
        # Cycles before the reads of a final slot and between its stream and
        # cluster reads, and the gate's open cycles in the first wait of each slot
        self.read_delay = 0
        self.delay_open = []

    async def start(self, watchdog_cycles=2000000):
        self.idle_inputs()
        await mrx_bench.start(self.dut, watchdog_cycles, reset_cycles=5)
        cocotb.start_soon(self.cycle_counter())
        cocotb.start_soon(self.count_monitor())
        cocotb.start_soon(self.history_responder())
        cocotb.start_soon(self.monitor())
        cocotb.start_soon(self.consumer())

    def idle_inputs(self):
        dut = self.dut
        dut.scan_enable.value = 0
        dut.tbl_req_valid.value = 0
        dut.tbl_req_write.value = 0
        dut.tbl_req_bank.value = 0
        dut.tbl_req_id.value = 0
        dut.tbl_req_addr.value = 0
        dut.tbl_req_wdata.value = 0
        dut.ls_tfit_valid.value = 0
        dut.ls_tfit_open.value = 0
        dut.ls_tfit_pilot.value = 0
        dut.ls_tfit_desc.value = 0
        dut.ls_tfit_ant.value = 0
        dut.ls_tfit_slot.value = 0
        dut.ls_hist_rd_data.value = 0
        dut.ffit_tfit_ready.value = 0
        dut.ffit_tfit_rd_en.value = 0
        dut.ffit_tfit_rd_slot.value = 0
        dut.ffit_tfit_rd_addr.value = 0
        dut.ffit_tfit_crd_en.value = 0
        dut.ffit_tfit_crd_slot.value = 0
        dut.ffit_tfit_crd_addr.value = 0
        dut.ffit_tfit_free.value = 0
        # The history read grant exists only where the pilot history can hold a read
        if hasattr(dut, "ls_hist_rd_ready"):
            dut.ls_hist_rd_ready.value = 1

    async def cycle_counter(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1

    async def count_monitor(self):
        """Falling edge at which tfit_ffit_done first counted each ordinal of
        each slot, forgotten when the slot is cleared."""
        self.falling = 0
        self.counted = [{}, {}]
        while True:
            await FallingEdge(self.dut.clk)
            self.falling += 1
            done = int(self.dut.tfit_ffit_done.value)
            for slot in range(2):
                count = (done >> (10 * slot)) & 0x3FF
                if count < len(self.counted[slot]):
                    self.counted[slot] = {}
                for ordinal in range(len(self.counted[slot]), count):
                    self.counted[slot][ordinal] = self.falling

    async def watchdog(self, bound):
        start = self.cycle
        while self.cycle - start < bound:
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"watchdog: no completion within {bound} cycles")

    # ------------------------------------------------------------------
    # Table bus
    # ------------------------------------------------------------------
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
            self.table_requests += 1 if table_id in (0x1C, 0x1D, 0x1E, 0x1F) else 0
        await FallingEdge(dut.clk)
        dut.tbl_req_valid.value = 0
        for _ in range(12):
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

    async def load_tables(self, pattern, tables, alloc, bank=0):
        await self.table_write_many(TBL_PATTERN, pattern_table(pattern), bank)
        await self.table_write_many(TBL_CLUSTER, {c: int(flag) for c, flag in enumerate(alloc)}, bank)
        for table_id, entries in tables.items():
            await self.table_write_many(table_id, entries, bank)

    # ------------------------------------------------------------------
    # Pilot history
    # ------------------------------------------------------------------
    async def history_responder(self):
        dut = self.dut
        queue = [None] * HIST_LATENCY
        while True:
            await FallingEdge(dut.clk)
            request = None
            if int(dut.tfit_hist_rd_en.value):
                ant = int(dut.tfit_hist_rd_ant.value)
                slot = int(dut.tfit_hist_rd_slot.value)
                ordinal = int(dut.tfit_hist_rd_cluster.value)
                if (ant, slot) not in self.history:
                    self.errors.append(f"read of empty history slot {slot} antenna {ant}")
                    request = 0
                else:
                    if slot not in self.outstanding:
                        self.errors.append(f"read of freed history slot {slot}")
                    # Four consecutive pilots from the cluster's first, as mrx_ls
                    # stores a symbol's clusters back to back
                    values = self.history[(ant, slot)]
                    flat = values.reshape(-1)
                    written = self.written.get((ant, slot), flat.size)
                    if written < flat.size:
                        self.open_reads += 1
                    first = ordinal * values.shape[1]
                    word = 0
                    for lane in range(4):
                        if first + lane < written:
                            sample = flat[first + lane]
                            lane_word = ((int(sample.imag) & 0xFFFF) << 16) | (int(sample.real) & 0xFFFF)
                        else:
                            lane_word = int(self.rng.integers(0, 1 << 32))
                        word |= lane_word << (32 * lane)
                    request = word
            queue.append(request)
            data = queue.pop(0)
            dut.ls_hist_rd_data.value = data if data is not None else int(self.rng.integers(0, 1 << 62))

    async def send_symbol(self, symbol, pilots, index, spacing):
        """Pulses ls_tfit_valid for every active antenna of one symbol."""
        dut = self.dut
        fields = {k: v for k, v in symbol.items() if k in DESC_FIELDS}
        desc = pack_desc(**fields)
        for _ in range(symbol.get("PAUSE", 0)):
            await FallingEdge(dut.clk)
        self.arrivals.append(self.cycle)
        drop = symbol.get("DROP", 0)
        if not drop:
            while len(self.outstanding) >= self.history_slots:
                await FallingEdge(dut.clk)
            slot = self.next_slot
            self.next_slot = (self.next_slot + 1) % self.history_slots
            self.outstanding.append(slot)
        ants = [a for a in range(self.num_ant) if symbol["ANT_MASK"] >> a & 1] if not drop else [0]
        for ant in ants:
            if not drop:
                self.history[(ant, slot)] = pilots[(index, ant)]
            if self.stream_pilots and not drop:
                await self.stream_frame(desc, ant, slot)
            await FallingEdge(dut.clk)
            dut.ls_tfit_valid.value = 1
            dut.ls_tfit_desc.value = desc
            dut.ls_tfit_ant.value = ant
            dut.ls_tfit_slot.value = slot if not drop else 0
            await FallingEdge(dut.clk)
            dut.ls_tfit_valid.value = 0
            for _ in range(spacing):
                await FallingEdge(dut.clk)

    async def stream_frame(self, desc, ant, slot):
        """Opens an antenna frame and writes its pilots one by one, with a
        random number of clocks from pilot_gap between them, as mrx_map and
        mrx_ls deliver a frame."""
        dut = self.dut
        total = self.history[(ant, slot)].size
        self.written[(ant, slot)] = 0
        await FallingEdge(dut.clk)
        dut.ls_tfit_open.value = 1
        dut.ls_tfit_desc.value = desc
        dut.ls_tfit_ant.value = ant
        dut.ls_tfit_slot.value = slot
        await FallingEdge(dut.clk)
        dut.ls_tfit_open.value = 0
        for count in range(1, total + 1):
            for _ in range(int(self.rng.integers(*self.pilot_gap))):
                await FallingEdge(dut.clk)
            self.written[(ant, slot)] = count
            dut.ls_tfit_pilot.value = 1
            await FallingEdge(dut.clk)
            dut.ls_tfit_pilot.value = 0
        del self.written[(ant, slot)]

    # ------------------------------------------------------------------
    # Outputs
    # ------------------------------------------------------------------
    async def monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if int(dut.tfit_ls_valid.value):
                self.beats.append((
                    int(dut.tfit_ls_ant.value),
                    complex(*unpack_iq(int(dut.tfit_ls_fit.value))),
                    complex(*unpack_iq(int(dut.tfit_ls_raw.value))),
                    int(dut.tfit_ls_last.value),
                    int(dut.tfit_ls_empty.value),
                ))
                if int(dut.tfit_ls_last.value):
                    self.beat_cycles.append(self.cycle)
            if int(dut.tfit_snr_valid.value):
                self.snr.append((int(dut.tfit_snr_ant.value), int(dut.tfit_snr_signal.value),
                                 int(dut.tfit_snr_resid.value)))
            if int(dut.tfit_hist_free.value):
                if not self.outstanding:
                    self.errors.append("history free with no slot outstanding")
                else:
                    self.outstanding.pop(0)
                self.free_pulses += 1

    async def consumer(self):
        """Takes records, reads the stream slot once final, then frees it."""
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if not self.consumer_enabled or not int(dut.tfit_ffit_valid.value):
                continue
            if self.rng.random() > self.ready_probability:
                continue
            info = int(dut.tfit_ffit_info.value)
            desc = int(dut.tfit_ffit_desc.value)
            dut.ffit_tfit_ready.value = 1
            await FallingEdge(dut.clk)
            dut.ffit_tfit_ready.value = 0
            record = dict(info=info, desc=desc, marker=info & 1, erase=info >> 1 & 1,
                          slot=info >> 2 & 1, row=info >> 3 & 3, ns=info >> 5 & 15,
                          present=info >> 9 & 255, layer1=info >> 17 & 255, cycle=self.cycle)
            if not record["marker"]:
                slot = record["slot"]
                if self.read_early:
                    await self.read_slot_early(record)
                else:
                    while not (int(dut.tfit_ffit_final.value) >> slot & 1):
                        await FallingEdge(dut.clk)
                    if self.read_delay:
                        opened = 0
                        for _ in range(self.read_delay):
                            await FallingEdge(dut.clk)
                            opened += int(dut.gate_en.value)
                        self.delay_open.append((opened, int(dut.gate_en.value)))
                    done = (int(dut.tfit_ffit_done.value) >> (10 * slot)) & 0x3FF
                    record["done"] = done
                    record["values"] = await self.read_slot(slot, done, record["ns"])
                    for _ in range(self.read_delay):
                        await FallingEdge(dut.clk)
                    record["clusters"] = await self.read_clusters(slot, done)
                waited = 0
                while waited < self.hold_cycles:
                    await FallingEdge(dut.clk)
                    waited += 1
                dut.ffit_tfit_free.value = 1
                await FallingEdge(dut.clk)
                dut.ffit_tfit_free.value = 0
            record["done_cycle"] = self.cycle
            self.records.append(record)

    def read_schedule(self, count, run):
        """Cycle steps of count reads in runs of at most run, with READ_GAP to
        READ_GAP + extra_gap idle cycles after every run."""
        steps = []
        step = 0
        for index in range(count):
            if index and index % run == 0:
                step += READ_GAP + int(self.rng.integers(0, self.extra_gap + 1))
            steps.append(step)
            step += 1
        return steps

    async def read_port(self, enable, slot_signal, addr_signal, data_signal, slot, addresses, run):
        """Issues reads at the scheduled steps and returns the word of each,
        sampled READ_LATENCY cycles after its request."""
        dut = self.dut
        steps = self.read_schedule(len(addresses), run)
        by_step = {step: index for index, step in enumerate(steps)}
        words = [None] * len(addresses)
        last = (steps[-1] if steps else -1) + READ_LATENCY
        for step in range(last + 1):
            if step in by_step:
                enable.value = 1
                slot_signal.value = slot
                addr_signal.value = addresses[by_step[step]]
            else:
                enable.value = 0
            await FallingEdge(dut.clk)
            issued = step - READ_LATENCY + 1
            if issued in by_step:
                words[by_step[issued]] = int(data_signal.value)
        enable.value = 0
        return words

    async def read_slot(self, slot, ordinals, streams):
        dut = self.dut
        values = {}
        addresses = [(o, s) for o in range(ordinals) for s in range(streams)]
        run = min(READ_RUN, max(streams, 1))
        words = await self.read_port(dut.ffit_tfit_rd_en, dut.ffit_tfit_rd_slot, dut.ffit_tfit_rd_addr,
                                     dut.tfit_ffit_rd_data, slot, [o * streams + s for o, s in addresses], run)
        for (ordinal, stream), word in zip(addresses, words):
            for ant in range(self.num_ant):
                values[(ant, ordinal, stream)] = complex(*unpack_iq((word >> (32 * ant)) & 0xFFFFFFFF))
        return values

    async def read_slot_early(self, record):
        """Reads each cluster as soon as tfit_ffit_done covers it, as mrx_ffit
        does at the equalizer's pace: the NS streams in one run, then the
        cluster word NOISE_LAG or NOISE_LAG + 1 cycles after the count, the
        earliest that the link allows, then a random gap, until the slot is
        final and fully read."""
        dut = self.dut
        slot, streams = record["slot"], record["ns"]
        values, clusters = {}, []

        async def edge():
            await FallingEdge(dut.clk)

        ordinal = 0
        while True:
            done = (int(dut.tfit_ffit_done.value) >> (10 * slot)) & 0x3FF
            final = int(dut.tfit_ffit_final.value) >> slot & 1
            if ordinal >= done:
                if final:
                    break
                await edge()
                continue
            for step in range(streams + READ_LATENCY - 1):
                dut.ffit_tfit_rd_en.value = int(step < streams)
                dut.ffit_tfit_rd_slot.value = slot
                dut.ffit_tfit_rd_addr.value = ordinal * streams + min(step, max(streams - 1, 0))
                await edge()
                issued = step - READ_LATENCY + 1
                if 0 <= issued < streams:
                    word = int(dut.tfit_ffit_rd_data.value)
                    for ant in range(self.num_ant):
                        values[(ant, ordinal, issued)] = complex(*unpack_iq((word >> (32 * ant)) & 0xFFFFFFFF))
            dut.ffit_tfit_rd_en.value = 0
            # The monitor may not have counted this edge yet, which only delays the read
            while ordinal not in self.counted[slot] or self.falling < self.counted[slot][ordinal] + NOISE_LAG:
                await edge()
            dut.ffit_tfit_crd_en.value = 1
            dut.ffit_tfit_crd_slot.value = slot
            dut.ffit_tfit_crd_addr.value = ordinal
            await edge()
            dut.ffit_tfit_crd_en.value = 0
            for _ in range(READ_LATENCY - 1):
                await edge()
            word = int(dut.tfit_ffit_crd_data.value)
            clusters.append((word >> 32, word & 0xFFFFFFFF))
            for _ in range(max(0, READ_GAP - READ_LATENCY + 1) + int(self.rng.integers(0, self.extra_gap + 1))):
                await edge()
            ordinal += 1
        record["done"] = ordinal
        record["values"] = values
        record["clusters"] = clusters

    async def read_clusters(self, slot, ordinals):
        dut = self.dut
        words = await self.read_port(dut.ffit_tfit_crd_en, dut.ffit_tfit_crd_slot, dut.ffit_tfit_crd_addr,
                                     dut.tfit_ffit_crd_data, slot, list(range(ordinals)), READ_RUN)
        return [(word >> 32, word & 0xFFFFFFFF) for word in words]
