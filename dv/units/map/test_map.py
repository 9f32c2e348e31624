# ============================================================================
# test_map.py : unit tests of mrx_map against its reference model
# ============================================================================

import os
import random
import sys
from pathlib import Path

import cocotb
import numpy as np
import pytest
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parent))

import mrx_bench  # noqa: E402
import mrx_runner  # noqa: E402
from model_map import (  # noqa: E402
    KIND_DATA,
    KIND_PREAMBLE,
    RE_DATA,
    RE_NULL,
    RE_PILOT0,
    RE_PILOT1,
    MapModel,
    Tables,
    desc_field,
    layout_ok,
    pack_desc,
    pack_iq,
)

SEED = int(os.environ.get("MRX_SEED", "1"))
TBL_CLUSTER = 0x10
TBL_PATTERN = 0x11
TBL_PILOT_SEQ = 0x12
EVT_MAP_DROP = 5
BEAT_NAMES = {0: "PILOT", 1: "START", 2: "END", 3: "MARKER"}
SLOTS = 3
IDLE = {
    "scan_enable": 0, "tbl_req_valid": 0, "tbl_req_write": 0, "tbl_req_bank": 0, "tbl_req_id": 0,
    "tbl_req_addr": 0, "tbl_req_wdata": 0, "fft_map_valid": 0, "fft_map_slot": 0, "fft_map_ant": 0,
    "fft_map_desc": 0, "fft_map_marker": 0, "fft_map_exp": 0, "fft_map_rd_data": 0, "chk_bank": 0,
    "chk_cluster_size": 8, "eq_rebuf_rd_en": 0, "eq_rebuf_rd_addr": 0, "eq_rebuf_rd_ptr": 0,
    "ls_map_hist_free": 0,
}


# ----------------------------------------------------------------------------
# Testbench
# ----------------------------------------------------------------------------
class MapBench:
    def __init__(self, dut, watchdog_cycles):
        self.dut = dut
        self.num_ant = int(dut.NUM_ANT.value)
        self.num_layer = int(dut.NUM_LAYER.value)
        self.log2_max = int(dut.FFT_LOG2_MAX.value)
        self.nmax = 1 << self.log2_max
        self.model = MapModel(self.num_ant, self.num_layer, self.log2_max, int(dut.SLOT_LIMIT.value))
        self.tables = Tables(self.log2_max)
        self.beats = []
        self.drop_events = 0
        self.frames = []
        self.memory = [[0] * self.nmax for _ in range(SLOTS)]
        self.held = []
        self.next_slot = 0
        self.left_errors = []
        self.frames_done = 0
        self.done_cycles = []
        self.agent_cycles = 0
        self.take_cycles = []
        self.read_cycles = []
        self.gate_cycles = 0
        self.cycles = 0
        self.rd_ptr = 0
        self.eq_queue = []
        self.eq_results = []
        self.in_reset = False
        self.agents_running = False
        self.reset_cycles = 0
        self.watchdog_cycles = watchdog_cycles
        self.started = False

    async def reset(self, cycles=4):
        dut = self.dut
        if not self.started:
            self.started = True
            await mrx_bench.start(dut, self.watchdog_cycles, reset_cycles=cycles, idle=IDLE)
            return
        self.in_reset = True
        dut.rst_n.value = 0
        dut.scan_enable.value = 0
        dut.tbl_req_valid.value = 0
        dut.tbl_req_write.value = 0
        dut.tbl_req_bank.value = 0
        dut.tbl_req_id.value = 0
        dut.tbl_req_addr.value = 0
        dut.tbl_req_wdata.value = 0
        dut.fft_map_valid.value = 0
        dut.fft_map_slot.value = 0
        dut.fft_map_ant.value = 0
        dut.fft_map_desc.value = 0
        dut.fft_map_marker.value = 0
        dut.fft_map_exp.value = 0
        dut.fft_map_rd_data.value = 0
        dut.chk_bank.value = 0
        dut.chk_cluster_size.value = 8
        dut.eq_rebuf_rd_en.value = 0
        dut.eq_rebuf_rd_addr.value = 0
        dut.eq_rebuf_rd_ptr.value = 0
        dut.ls_map_hist_free.value = 0
        if self.agents_running:
            # The FFT agent releases reset and presents a queued frame in the same cycle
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
        cocotb.start_soon(self.fft_agent())
        cocotb.start_soon(self.monitor())
        cocotb.start_soon(self.eq_agent())

    # FFT side: entries in order in three slots, reads answered three cycles later
    async def fft_agent(self):
        dut = self.dut
        pipe = [None, None, None]
        current = None
        expected_left = 0
        ready_before = 0
        while True:
            await FallingEdge(dut.clk)
            self.agent_cycles += 1
            # ready has no path from valid, so its value at the previous falling
            # edge is the one sampled with the entry at the last rising edge
            taken = current is not None and ready_before
            ready_before = int(dut.map_fft_ready.value)
            if taken:
                self.take_cycles.append(self.agent_cycles)
            if int(dut.map_fft_rd_en.value) and len(self.read_cycles) < len(self.take_cycles):
                self.read_cycles.append(self.agent_cycles)
            data = pipe.pop(0)
            if data is not None:
                dut.fft_map_rd_data.value = data
            if int(dut.map_fft_rd_en.value):
                read_slot = int(dut.map_fft_rd_slot.value)
                if read_slot not in self.held:
                    self.left_errors.append(f"read of slot {read_slot}, held {self.held}")
                pipe.append(self.memory[read_slot][int(dut.map_fft_rd_addr.value)])
            else:
                pipe.append(None)
            if self.in_reset:
                current = None
                taken = False
                ready_before = 0
                self.held = []
                self.next_slot = 0
                expected_left = 0
                dut.fft_map_valid.value = 0
                if self.reset_cycles > 1:
                    self.reset_cycles -= 1
                    continue
                if self.reset_cycles == 0:
                    continue
                self.reset_cycles = 0
                dut.rst_n.value = 1
                self.in_reset = False
                # nothing is held after reset, so ready is high from the first cycle
                ready_before = 1

            # read contract: the slot read now is read on every cycle up to its release
            left = int(dut.map_fft_left.value)
            if expected_left and left != expected_left:
                self.left_errors.append(f"map_fft_left {left}, expected {expected_left}")
            if left:
                if not int(dut.map_fft_rd_en.value) or int(dut.map_fft_rd_slot.value) != self.held[0]:
                    self.left_errors.append("a cycle without a read of the oldest slot while left is set")
                if (left == 1) != bool(int(dut.map_fft_done.value)):
                    self.left_errors.append(f"release and map_fft_left {left} disagree")
            expected_left = left - 1 if left > 1 else 0

            if int(dut.map_fft_done.value):
                if not self.held:
                    self.left_errors.append("release with no slot held")
                else:
                    self.held.pop(0)
                    self.frames_done += 1

            # take, then present the next entry in the following cycle
            if taken:
                if current["marker"]:
                    self.frames_done += 1
                else:
                    self.held.append(current["slot"])
                current = None
                dut.fft_map_valid.value = 0
            if current is None and self.frames:
                marker = self.frames[0]["marker"]
                if marker or self.next_slot not in self.held:
                    current = self.frames.pop(0)
                    if not marker:
                        current["slot"] = self.next_slot
                        self.next_slot = (self.next_slot + 1) % SLOTS
                        if current["bins"] is not None:
                            self.memory[current["slot"]] = list(current["bins"])
                    dut.fft_map_slot.value = current.get("slot", 0)
                    dut.fft_map_ant.value = current["ant"]
                    dut.fft_map_desc.value = current["desc"]
                    dut.fft_map_marker.value = int(current["marker"])
                    dut.fft_map_valid.value = 1

    async def monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if self.in_reset:
                continue
            self.cycles += 1
            self.gate_cycles += int(dut.gate_en.value)
            if int(dut.map_fft_done.value):
                self.done_cycles.append(self.cycles)
            assert not self.left_errors, self.left_errors[:5]
            if int(dut.events.value) >> EVT_MAP_DROP & 1:
                self.drop_events += 1
            assert int(dut.events.value) & ~(1 << EVT_MAP_DROP) == 0
            if int(dut.map_ls_valid.value):
                kind = BEAT_NAMES[int(dut.map_ls_type.value)]
                ant = int(dut.map_ls_ant.value)
                if kind == "PILOT":
                    beat = (kind, ant, int(dut.map_ls_layer.value), int(dut.map_ls_seq.value),
                            int(dut.map_ls_data.value))
                elif kind == "START":
                    beat = (kind, ant, int(dut.map_ls_desc.value), int(dut.map_ls_first.value),
                            int(dut.map_ls_slot.value), int(dut.map_ls_base.value), int(dut.map_ls_stride.value))
                else:
                    beat = (kind, ant, int(dut.map_ls_desc.value))
                self.beats.append(beat)

    # mrx_eq side: one read at most every two cycles, data three cycles later
    async def eq_agent(self):
        dut = self.dut
        pipe = [None, None, None]
        gap = 0
        while True:
            await FallingEdge(dut.clk)
            done = pipe.pop(0)
            if done is not None:
                word = int(dut.map_rebuf_rd_data.value)
                self.eq_results.append((done, [(word >> (32 * a)) & 0xFFFFFFFF for a in range(self.num_ant)]))
            dut.eq_rebuf_rd_ptr.value = self.rd_ptr
            if self.eq_queue and gap == 0 and not self.in_reset:
                address = self.eq_queue.pop(0)
                dut.eq_rebuf_rd_en.value = 1
                dut.eq_rebuf_rd_addr.value = address
                pipe.append(address)
                gap = 1
            else:
                dut.eq_rebuf_rd_en.value = 0
                pipe.append(None)
                gap = max(0, gap - 1)

    async def table(self, table_id, bank, index, data=0, write=True, immediate=False):
        dut = self.dut
        if not immediate:
            await FallingEdge(dut.clk)
        dut.tbl_req_valid.value = 1
        dut.tbl_req_write.value = int(write)
        dut.tbl_req_bank.value = bank
        dut.tbl_req_id.value = table_id
        dut.tbl_req_addr.value = index
        dut.tbl_req_wdata.value = data
        await FallingEdge(dut.clk)
        dut.tbl_req_valid.value = 0
        for wait in range(8):
            if int(dut.tbl_rsp_valid.value):
                value = int(dut.tbl_rsp_rdata.value)
                await FallingEdge(dut.clk)
                assert not int(dut.tbl_rsp_valid.value), "second response"
                return value
            await FallingEdge(dut.clk)
        assert False, f"no table response for id {table_id:#x} index {index}"

    async def load_tables(self, bank):
        for index, word in self.tables.cluster_words(bank):
            await self.table(TBL_CLUSTER, bank, index, word)
        for index, word in self.tables.pattern_words(bank):
            await self.table(TBL_PATTERN, bank, index, word)
        for index, word in self.tables.pilot_seq_words(bank, self.num_layer):
            if word:
                await self.table(TBL_PILOT_SEQ, bank, index, word)

    def queue_frame(self, desc, ant, bins=None, marker=False):
        self.frames.append({"desc": desc, "ant": ant, "bins": bins, "marker": marker})

    async def wait_frames(self, count, limit=400000):
        for _ in range(limit):
            if self.frames_done >= count and not self.frames and not self.held:
                break
            await FallingEdge(self.dut.clk)
        for _ in range(40):
            await FallingEdge(self.dut.clk)

    async def read_rebuf(self, addresses):
        self.eq_results = []
        self.eq_queue = list(addresses)
        for _ in range(4 * len(addresses) + 20):
            await FallingEdge(self.dut.clk)
        return dict(self.eq_results)


# ----------------------------------------------------------------------------
# Stimulus
# ----------------------------------------------------------------------------
def random_layout(rng, tables, bank, log2n, num_layer, allocated_fraction=1.0, size=None, period=None):
    n = 1 << log2n
    size = size or rng.choice([8, 12, 14, 16, 24, 32])
    period = period or rng.randint(1, 4)
    max_clusters = min(512, n // size)
    num_clusters = rng.randint(max(1, max_clusters // 2), max_clusters)
    first_sc = rng.randint(0, n - num_clusters * size)
    tables.cluster[bank] = 0
    for c in range(num_clusters):
        tables.cluster[bank, c] = int(rng.random() < allocated_fraction)
    if allocated_fraction < 1.0 and not tables.cluster[bank, :num_clusters].any():
        tables.cluster[bank, rng.randrange(num_clusters)] = 1
    # a few allocated bits beyond NUM_CLUSTERS must be ignored
    for c in range(num_clusters, min(512, num_clusters + 5)):
        tables.cluster[bank, c] = 1
    stream_limit = min(8, size // 2)
    row_limit = min(4, size // 4)
    layers = list(range(num_layer))
    streams = rng.sample([(p, l) for p in range(size) for l in layers], stream_limit)
    tables.pattern[bank] = RE_NULL
    tables.pattern[bank, :, :size] = RE_DATA
    for row in range(4):
        for p in rng.sample(range(size), rng.randint(0, 2)):
            tables.pattern[bank, row, p] = RE_NULL
        chosen = rng.sample(streams, rng.randint(0, row_limit))
        used = set()
        for p, l in chosen:
            if p not in used:
                tables.pattern[bank, row, p] = RE_PILOT0 + l
                used.add(p)
    tables.pilot_seq[bank] = np.array(
        [[[rng.randrange(8) for _ in range(tables.nmax)] for _ in range(2)] for _ in range(4)]
    )
    if num_layer == 1:
        tables.pilot_seq[bank, :, 1] = 0
    return {"size": size, "period": period, "num_clusters": num_clusters, "first_sc": first_sc}


def make_desc(layout, frame, symbol, log2n, bank, mask, kind=KIND_DATA, burst_sym=0, step=0, pre_layer=0):
    return pack_desc(
        FRAME=frame,
        SYMBOL=symbol,
        BANK=bank,
        FFT_LOG2=log2n,
        KIND=kind,
        PRE_LAYER=pre_layer,
        BURST_SYM=burst_sym,
        ANT_MASK=mask,
        STEP_ACC=step,
        CLUSTER_SIZE=layout["size"],
        FIRST_SC=layout["first_sc"],
        NUM_CLUSTERS=layout["num_clusters"],
        PERIOD=layout["period"] - 1,
        RBOOST0=12288,
        RBOOST1=11585,
        FIT_MODE=0,
    )


def random_bins(rng, n, scale=12000):
    return [pack_iq(rng.randint(-scale, scale), rng.randint(-scale, scale)) for _ in range(n)]


def antennas(mask):
    return [a for a in range(4) if mask >> a & 1]


def compare_beats(observed, expected):
    assert len(observed) == len(expected), f"{len(observed)} beats, model expects {len(expected)}"
    for index, (got, want) in enumerate(zip(observed, expected)):
        assert got == want, f"beat {index}: got {got}, model {want}"


async def check_rebuf(bench, touched):
    """Read back every RE address the model wrote and compare all antennas."""
    addresses = sorted(touched)
    results = await bench.read_rebuf(addresses)
    mismatches = 0
    for address in addresses:
        words = results[address]
        for ant in range(bench.num_ant):
            want = bench.model.rebuf[ant].get(address)
            if want is not None and words[ant] != want:
                mismatches += 1
                assert mismatches < 5, f"RE {address} antenna {ant}: {words[ant]:#x} != {want:#x}"
    assert mismatches == 0


async def run_symbols(bench, rng, symbols, log2n, bank, mask, frame=1, free_slots=True, follow_rd=True,
                      marker_every=0, gap=0):
    """Queue symbols, feed the model in the same order and collect beats."""
    n = 1 << log2n
    expected = []
    drops = 0
    for index, (kind, burst_sym, step, pre_layer, layout) in enumerate(symbols):
        desc = make_desc(layout, frame, index, log2n, bank, mask, kind, burst_sym, step, pre_layer)
        if marker_every and index % marker_every == marker_every - 1:
            bench.queue_frame(desc, 0, marker=True)
            beats, dropped = bench.model.frame(desc, 0, True, None, bench.tables, bench.rd_ptr)
            expected += beats
            continue
        for ant in antennas(mask):
            bins = random_bins(rng, n)
            bench.queue_frame(desc, ant, bins)
            beats, dropped = bench.model.frame(desc, ant, False, bins, bench.tables, bench.rd_ptr)
            expected += beats
            drops += int(dropped)
    return expected, drops


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
@cocotb.test()
async def map_random_layouts(dut):
    """Random layouts, rows, ramps and preambles against the model."""
    bench = MapBench(dut, 3_000_000)
    rng = random.Random(SEED)
    await bench.reset()
    bench.start_agents()
    log2n = 8
    mask = (1 << bench.num_ant) - 1
    for round_index in range(3):
        bank = round_index & 1
        layout = random_layout(rng, bench.tables, bank, log2n, bench.num_layer)
        await bench.load_tables(bank)
        symbols = []
        for s in range(5):
            kind = KIND_PREAMBLE if s == 0 and round_index == 1 else KIND_DATA
            step = rng.choice([0, 0, 1, -1, 3, -5, 7])
            symbols.append((kind, rng.randrange(256), step, rng.randrange(bench.num_layer), layout))
        bench.beats = []
        start_count = bench.frames_done
        bench.rd_ptr = bench.model.rebuf_wr
        expected, drops = await run_symbols(bench, rng, symbols, log2n, bank, mask, frame=round_index)
        await bench.wait_frames(start_count + sum(len(antennas(mask)) for _ in symbols))
        compare_beats(bench.beats, expected)
        assert drops == 0
        touched = set()
        for ant in range(bench.num_ant):
            touched |= set(bench.model.rebuf[ant])
        await check_rebuf(bench, touched)
        for ant in range(bench.num_ant):
            bench.model.rebuf[ant].clear()
        for _ in range(5):
            bench.model.free()
            dut.ls_map_hist_free.value = 1
            await FallingEdge(dut.clk)
            dut.ls_map_hist_free.value = 0
            await FallingEdge(dut.clk)
    assert bench.drop_events == 0


@cocotb.test()
async def map_rebuf_full_drop(dut):
    """Release pointer held: symbols drop whole once the RE buffer is full."""
    bench = MapBench(dut, 3_000_000)
    rng = random.Random(SEED + 1)
    await bench.reset()
    bench.start_agents()
    log2n = 11
    bank = 0
    layout = random_layout(rng, bench.tables, bank, log2n, bench.num_layer, size=16, period=2)
    await bench.load_tables(bank)
    mask = 0b10 if bench.num_ant >= 2 else 1
    bench.rd_ptr = 0
    expected = []
    total_frames = 0
    index = 0
    while bench.model.drops < 3 and index < 200:
        symbol = (KIND_DATA, index, 0, 0, layout)
        part, drops = await run_symbols(bench, rng, [symbol], log2n, bank, mask, frame=index)
        expected += part
        total_frames += len(antennas(mask))
        # history slots are freed so only the RE buffer limits
        await bench.wait_frames(total_frames)
        if bench.model.slots_used:
            bench.model.free()
            dut.ls_map_hist_free.value = 1
            await FallingEdge(dut.clk)
            dut.ls_map_hist_free.value = 0
        index += 1
    compare_beats(bench.beats, expected)
    assert bench.model.drops > 0, "the buffer never filled"
    assert bench.drop_events == bench.model.drops
    markers = [b for b in bench.beats if b[0] == "MARKER"]
    assert len(markers) == bench.model.drops
    assert all(desc_field(b[2], "DROP") for b in markers)
    # release everything, and the next symbol is admitted again
    bench.rd_ptr = bench.model.rebuf_wr
    bench.beats = []
    more, drops = await run_symbols(bench, rng, [(KIND_DATA, 0, 0, 0, layout)], log2n, bank, mask, frame=99)
    await bench.wait_frames(total_frames + len(antennas(mask)))
    compare_beats(bench.beats, more)
    assert drops == 0


async def free_slots(bench, count):
    """Release the oldest history slots, one pulse every other cycle, and wait
    until the last release is applied (four cycles per release)."""
    for _ in range(count):
        bench.model.free()
        bench.dut.ls_map_hist_free.value = 1
        await FallingEdge(bench.dut.clk)
        bench.dut.ls_map_hist_free.value = 0
        await FallingEdge(bench.dut.clk)
    await ClockCycles(bench.dut.clk, 4 * count + 5)
    await FallingEdge(bench.dut.clk)


@cocotb.test()
async def map_history_capacity_drop(dut):
    """No slot released: data symbols are admitted until the pilot history is
    full, then dropped whole, and admitted again after releases. The slot
    numbers never run out first."""
    bench = MapBench(dut, 3_000_000)
    rng = random.Random(SEED + 2)
    await bench.reset()
    bench.start_agents()
    log2n = 9
    bank = 1
    layout = random_layout(rng, bench.tables, bank, log2n, bench.num_layer, size=8, period=1)
    await bench.load_tables(bank)
    mask = 1
    frames = 0
    index = 0
    expected = []
    while bench.model.drops < 2:
        assert index < 1000, "the history never filled"
        bench.rd_ptr = bench.model.rebuf_wr
        await FallingEdge(dut.clk)
        part, drops = await run_symbols(bench, rng, [(KIND_DATA, index, 0, 0, layout)], log2n, bank, mask,
                                        frame=index)
        expected += part
        frames += 1
        index += 1
        await bench.wait_frames(frames)
    assert bench.model.slots_used < bench.model.slot_limit, "the slot numbers ran out before the history"
    assert bench.model.hist_used + (1 << log2n) // 4 > bench.model.hist_capacity
    await free_slots(bench, 3)
    bench.rd_ptr = bench.model.rebuf_wr
    part, drops = await run_symbols(bench, rng, [(KIND_DATA, 1, 0, 0, layout)], log2n, bank, mask, frame=index)
    expected += part
    await bench.wait_frames(frames + 1)
    assert drops == 0
    compare_beats(bench.beats, expected)
    assert bench.drop_events == 2


@cocotb.test()
async def map_slot_numbers_wrap(dut):
    """Slots released as symbols end: slot numbers and history bases run past
    2^SLOT_W and wrap, against the model."""
    bench = MapBench(dut, 6_000_000)
    rng = random.Random(SEED + 11)
    await bench.reset()
    bench.start_agents()
    log2n = 7
    bank = 0
    layout = random_layout(rng, bench.tables, bank, log2n, bench.num_layer, size=16, period=4)
    await bench.load_tables(bank)
    mask = 1
    expected = []
    count = bench.model.num_slots + 9
    for index in range(count):
        part, drops = await run_symbols(bench, rng, [(KIND_DATA, index, 0, 0, layout)], log2n, bank, mask,
                                        frame=index >> 8)
        expected += part
        assert drops == 0
        await bench.wait_frames(index + 1)
        bench.rd_ptr = bench.model.rebuf_wr
        if index >= 4:
            await free_slots(bench, 1)
    compare_beats(bench.beats, expected)
    starts = [b[4] for b in bench.beats if b[0] == "START"]
    assert starts[-1] == (count - 1) % bench.model.num_slots and max(starts) == bench.model.num_slots - 1
    assert bench.drop_events == 0


@cocotb.test(skip=os.environ.get("MRX_SLOT_LIMIT_CASE") != "1")
async def map_slot_limit_drop(dut):
    """Built with a small SLOT_LIMIT and no slot released: the symbol after the
    limit is dropped whole, then admitted after one release."""
    bench = MapBench(dut, 3_000_000)
    rng = random.Random(SEED + 12)
    await bench.reset()
    bench.start_agents()
    log2n = 7
    bank = 1
    layout = random_layout(rng, bench.tables, bank, log2n, bench.num_layer, size=8, period=1)
    await bench.load_tables(bank)
    mask = 1
    limit = bench.model.slot_limit
    assert limit < bench.model.num_slots
    expected = []
    for index in range(limit + 2):
        bench.rd_ptr = bench.model.rebuf_wr
        await FallingEdge(dut.clk)
        part, drops = await run_symbols(bench, rng, [(KIND_DATA, index, 0, 0, layout)], log2n, bank, mask,
                                        frame=index)
        expected += part
        await bench.wait_frames(index + 1)
    assert bench.model.drops == 2, f"model dropped {bench.model.drops}"
    await free_slots(bench, 1)
    bench.rd_ptr = bench.model.rebuf_wr
    part, drops = await run_symbols(bench, rng, [(KIND_DATA, 1, 0, 0, layout)], log2n, bank, mask, frame=50)
    expected += part
    await bench.wait_frames(limit + 3)
    assert drops == 0
    compare_beats(bench.beats, expected)
    assert bench.drop_events == 2


@cocotb.test()
async def map_count_after_idle(dut):
    """From idle, two N_max frames of 8-subcarrier clusters back to back, in
    banks with different allocations: the RE count of the first frame takes
    many cycles, and the second frame must not be taken until the run stage
    has it. Every beat and map_fft_left match the model."""
    bench = MapBench(dut, 3_000_000)
    rng = random.Random(SEED + 13)
    await bench.reset()
    bench.start_agents()
    log2n = bench.log2_max
    layouts = []
    for bank, fraction in ((0, 1.0), (1, 0.3)):
        layouts.append(random_layout(rng, bench.tables, bank, log2n, bench.num_layer, allocated_fraction=fraction,
                                     size=8, period=1))
        await bench.load_tables(bank)
    mask = 1
    expected = []
    frames = 0
    for pair in range(3):
        order = (0, 1) if pair % 2 == 0 else (1, 0)
        bench.rd_ptr = bench.model.rebuf_wr
        for position, bank in enumerate(order):
            part, drops = await run_symbols(bench, rng, [(KIND_DATA, position, 0, 0, layouts[bank])], log2n, bank,
                                            mask, frame=2 * pair + position)
            expected += part
            assert drops == 0
        frames += 2
        await bench.wait_frames(frames)
        await free_slots(bench, 2)
    compare_beats(bench.beats, expected)
    assert bench.drop_events == 0


@cocotb.test()
async def map_markers_in_order(dut):
    """FFT markers and map drops leave in order with the frames around them."""
    bench = MapBench(dut, 3_000_000)
    rng = random.Random(SEED + 3)
    await bench.reset()
    bench.start_agents()
    log2n = 7
    bank = 0
    layout = random_layout(rng, bench.tables, bank, log2n, bench.num_layer, size=16, period=4)
    await bench.load_tables(bank)
    mask = (1 << bench.num_ant) - 1
    bench.rd_ptr = 0
    symbols = [(KIND_DATA, s, 0, 0, layout) for s in range(9)]
    expected, drops = await run_symbols(bench, rng, symbols, log2n, bank, mask, marker_every=3)
    frames = sum(1 if i % 3 == 2 else len(antennas(mask)) for i in range(9))
    await bench.wait_frames(frames)
    compare_beats(bench.beats, expected)


@cocotb.test()
async def map_gate_activity(dut):
    """10% of clusters allocated, frames at the symbol rate: gate enable duty."""
    bench = MapBench(dut, 3_000_000)
    rng = random.Random(SEED + 4)
    await bench.reset()
    bench.start_agents()
    log2n = 9
    n = 1 << log2n
    guard = n // 8
    bank = 0
    layout = random_layout(rng, bench.tables, bank, log2n, bench.num_layer, allocated_fraction=0.1, size=16,
                           period=2)
    layout["num_clusters"] = n // 16
    layout["first_sc"] = 0
    for c in range(512):
        bench.tables.cluster[bank, c] = 1 if (c < n // 16 and c % 10 == 3) else 0
    await bench.load_tables(bank)
    mask = (1 << bench.num_ant) - 1
    symbol_period = 4 * (n + guard)
    frame_spacing = symbol_period // bench.num_ant
    await ClockCycles(dut.clk, 50)
    bench.gate_cycles = 0
    bench.cycles = 0
    frames = 0
    expected = []
    for index in range(6):
        bench.rd_ptr = bench.model.rebuf_wr
        for ant in antennas(mask):
            desc = make_desc(layout, 0, index, log2n, bank, mask, KIND_DATA, index, 0)
            bins = random_bins(rng, n)
            bench.queue_frame(desc, ant, bins)
            beats, dropped = bench.model.frame(desc, ant, False, bins, bench.tables, bench.rd_ptr)
            expected += beats
            frames += 1
            await ClockCycles(dut.clk, frame_spacing)
        bench.model.free()
        dut.ls_map_hist_free.value = 1
        await FallingEdge(dut.clk)
        dut.ls_map_hist_free.value = 0
    duty = bench.gate_cycles / bench.cycles
    dut._log.info(f"MAP gate duty at 10% allocation, N={n}, G=N/8: {100 * duty:.2f}%")
    compare_beats(bench.beats, expected)
    assert duty <= 0.15, f"gate enabled on {100 * duty:.2f}% of cycles, target 15%"


@cocotb.test()
async def map_tables_and_check(dut):
    """Table read-back, out-of-range indices and the layout check."""
    bench = MapBench(dut, 2_000_000)
    rng = random.Random(SEED + 5)
    await bench.reset()
    bench.start_agents()
    # first cycle after reset: a table write
    await bench.reset()
    await bench.table(TBL_CLUSTER, 0, 7, 1, immediate=True)
    assert await bench.table(TBL_CLUSTER, 0, 7, write=False) == 1
    assert await bench.table(TBL_CLUSTER, 1, 7, write=False) == 0
    assert await bench.table(TBL_CLUSTER, 0, 600, write=False) == 0
    for _ in range(20):
        bank = rng.randrange(2)
        index = rng.randrange(128)
        word = rng.getrandbits(32)
        await bench.table(TBL_PATTERN, bank, index, word)
        assert await bench.table(TBL_PATTERN, bank, index, write=False) == word & 3
    assert await bench.table(TBL_PATTERN, 0, 128, write=False) == 0
    for _ in range(20):
        bank = rng.randrange(2)
        row = rng.randrange(4)
        layer = rng.randrange(bench.num_layer)
        w = rng.randrange(bench.nmax // 8)
        index = 1024 * row + 512 * layer + w
        word = rng.getrandbits(32)
        await bench.table(TBL_PILOT_SEQ, bank, index, word)
        assert await bench.table(TBL_PILOT_SEQ, bank, index, write=False) == word & 0xFFFFFF
    assert await bench.table(TBL_PILOT_SEQ, 0, 4096, write=False) == 0
    if bench.num_layer == 1:
        assert await bench.table(TBL_PILOT_SEQ, 0, 512, write=False) == 0
    # layout check over random patterns
    for trial in range(60):
        bank = rng.randrange(2)
        size = rng.randint(8, 32)
        pattern = np.full((4, 32), RE_DATA)
        for row in range(4):
            for p in rng.sample(range(32), rng.randint(0, 6)):
                pattern[row, p] = rng.choice([RE_NULL, RE_PILOT0, RE_PILOT0, RE_PILOT1])
        bench.tables.pattern[bank] = pattern
        for index, word in bench.tables.pattern_words(bank):
            await bench.table(TBL_PATTERN, bank, index, word)
        dut.chk_bank.value = bank
        dut.chk_cluster_size.value = size
        await FallingEdge(dut.clk)
        await FallingEdge(dut.clk)
        want = layout_ok(pattern, size, bench.num_layer)
        assert int(dut.map_chk_ok.value) == int(want), f"trial {trial}: size {size}, model {want}"


@cocotb.test()
async def map_reset_under_traffic(dut):
    """Reset in mid-frame, then a frame in the first cycle after reset."""
    bench = MapBench(dut, 2_000_000)
    rng = random.Random(SEED + 6)
    await bench.reset()
    bench.start_agents()
    log2n = 8
    bank = 0
    layout = random_layout(rng, bench.tables, bank, log2n, bench.num_layer, size=12, period=3)
    await bench.load_tables(bank)
    mask = (1 << bench.num_ant) - 1
    await run_symbols(bench, rng, [(KIND_DATA, 1, 2, 0, layout)] * 2, log2n, bank, mask)
    await ClockCycles(dut.clk, 300)
    await FallingEdge(dut.clk)
    # The reset clears the cluster and pattern flops, so the frame presented in
    # the first cycle after it maps no cluster
    bench.frames = []
    bench.model.reset()
    saved_cluster = bench.tables.cluster.copy()
    saved_pattern = bench.tables.pattern.copy()
    bench.tables.cluster[:] = 0
    bench.tables.pattern[:] = 0
    bench.rd_ptr = 0
    first_desc = make_desc(layout, 7, 0, log2n, bank, mask, KIND_DATA, 0, 0)
    first_bins = random_bins(rng, 1 << log2n)
    bench.queue_frame(first_desc, antennas(mask)[0], first_bins)
    expected, _ = bench.model.frame(first_desc, antennas(mask)[0], False, first_bins, bench.tables, 0)
    bench.beats = []
    bench.frames_done = 0
    bench.drop_events = 0
    await bench.reset(cycles=3)
    await bench.wait_frames(1)
    bench.tables.cluster[:] = saved_cluster
    bench.tables.pattern[:] = saved_pattern
    await bench.load_tables(bank)
    more, drops = await run_symbols(bench, rng, [(KIND_DATA, 2, -3, 0, layout)] * 2, log2n, bank, mask)
    expected += more
    await bench.wait_frames(1 + 2 * len(antennas(mask)))
    compare_beats(bench.beats, expected)
    touched = set()
    for ant in range(bench.num_ant):
        touched |= set(bench.model.rebuf[ant])
    await check_rebuf(bench, touched)


@cocotb.test()
async def map_eq_reads_during_mapping(dut):
    """mrx_eq reads at full rate while frames are written, and table reads stall the issue."""
    bench = MapBench(dut, 3_000_000)
    rng = random.Random(SEED + 7)
    await bench.reset()
    bench.start_agents()
    log2n = 8
    bank = 1
    layout = random_layout(rng, bench.tables, bank, log2n, bench.num_layer, size=8, period=1)
    await bench.load_tables(bank)
    mask = (1 << bench.num_ant) - 1
    expected, drops = await run_symbols(bench, rng, [(KIND_DATA, 0, 0, 0, layout)] * 4, log2n, bank, mask)
    # reads of addresses far from the frames being written
    bench.eq_queue = [bench.nmax * 4 + i for i in range(2000)]
    for _ in range(30):
        await ClockCycles(dut.clk, rng.randint(20, 80))
        row = 0
        w = rng.randrange(bench.nmax // 8)
        word = await bench.table(TBL_PILOT_SEQ, bank, w, write=False)
        want = 0
        for j in range(8):
            want |= int(bench.tables.pilot_seq[bank, row, 0, 8 * w + j]) << (3 * j)
        assert word == want
    await bench.wait_frames(4 * len(antennas(mask)))
    compare_beats(bench.beats, expected)
    bench.eq_queue = []
    await ClockCycles(dut.clk, 20)
    touched = set()
    for ant in range(bench.num_ant):
        touched |= set(bench.model.rebuf[ant])
    await check_rebuf(bench, touched)


@cocotb.test()
async def map_steps_unrotated(dut):
    """Symbols with nonzero STEP_ACC and full-scale REs: every RE leaves
    unchanged, as the model gives it."""
    bench = MapBench(dut, 1_000_000)
    rng = random.Random(SEED + 9)
    await bench.reset()
    bench.start_agents()
    log2n = 8
    n = 1 << log2n
    bank = 0
    layout = random_layout(rng, bench.tables, bank, log2n, bench.num_layer, size=16, period=1)
    await bench.load_tables(bank)
    mask = 1
    bench.rd_ptr = 0
    expected = []
    for index, step in enumerate([1, -1, 3, 5]):
        desc = make_desc(layout, 0, index, log2n, bank, mask, KIND_DATA, 0, step)
        bins = [pack_iq(rng.choice([32767, -32768, 1, 0]), rng.choice([32767, -32768, -1, 0])) for _ in range(n)]
        bench.queue_frame(desc, 0, bins)
        beats, _ = bench.model.frame(desc, 0, False, bins, bench.tables, bench.rd_ptr)
        expected += beats
        bench.model.free()
    await bench.wait_frames(4)
    for _ in range(4):
        dut.ls_map_hist_free.value = 1
        await FallingEdge(dut.clk)
        dut.ls_map_hist_free.value = 0
        await FallingEdge(dut.clk)
    compare_beats(bench.beats, expected)
    touched = set(bench.model.rebuf[0])
    await check_rebuf(bench, touched)


@cocotb.test()
async def map_size_change(dut):
    """N_max frames, then 128-point frames, then N_max/2 frames, back to back: every beat
    and data RE matches the model."""
    bench = MapBench(dut, 3_000_000)
    rng = random.Random(SEED + 10)
    await bench.reset()
    bench.start_agents()
    bank = 0
    layout = random_layout(rng, bench.tables, bank, 7, bench.num_layer, size=16, period=2)
    await bench.load_tables(bank)
    mask = (1 << bench.num_ant) - 1
    expected = []
    frames = 0
    for index, log2n in enumerate([bench.log2_max, 7, bench.log2_max - 1]):
        bench.rd_ptr = bench.model.rebuf_wr
        symbols = [(KIND_DATA, s, 0, 0, layout) for s in range(2 if log2n > 7 else 6)]
        part, drops = await run_symbols(bench, rng, symbols, log2n, bank, mask, frame=index)
        expected += part
        assert drops == 0
        frames += len(symbols) * len(antennas(mask))
        await bench.wait_frames(frames)
        for _ in range(len(symbols)):
            bench.model.free()
            dut.ls_map_hist_free.value = 1
            await FallingEdge(dut.clk)
            dut.ls_map_hist_free.value = 0
            await FallingEdge(dut.clk)
    compare_beats(bench.beats, expected)
    touched = set()
    for ant in range(bench.num_ant):
        touched |= set(bench.model.rebuf[ant])
    await check_rebuf(bench, touched)
    assert bench.drop_events == 0


# ----------------------------------------------------------------------------
# pytest entry points
# ----------------------------------------------------------------------------
SOURCES = [
    "rtl/common/mrx_clock_gate.v",
    "rtl/common/mrx_clock_gate_hold.v",
    "rtl/common/mrx_fifo.v",
    "rtl/common/mrx_ram_1r1w.v",
    "rtl/common/mrx_ram_1r1w_macro.v",
    "rtl/common/mrx_ram_sp.v",
    "rtl/common/mrx_ram_sp_macro.v",
] + [str(p) for p in mrx_runner.filelist("map/map.f")]
CHECKERS = ["dv/sva/mrx_map_checker.sv"]


@pytest.mark.parametrize("build", ["large", "small"])
def test_map(build):
    parameters = mrx_runner.LARGE if build == "large" else mrx_runner.SMALL
    mrx_runner.run(
        toplevel="mrx_map",
        sources=SOURCES,
        test_module=sys.modules[__name__],
        build_name=f"map_{build}",
        parameters=parameters,
        checkers=CHECKERS,
    )


def test_map_slot_limit():
    mrx_runner.run(
        toplevel="mrx_map",
        sources=SOURCES,
        test_module=sys.modules[__name__],
        build_name="map_slot_limit",
        parameters={**mrx_runner.LARGE, "SLOT_LIMIT": 15},
        checkers=CHECKERS,
        testcase="map_slot_limit_drop",
        extra_env={"MRX_SLOT_LIMIT_CASE": "1"},
    )
