# ============================================================================
# test_ls_hist.py : pilot history writes and reads against a model
# ============================================================================

import os
import random
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import ClockCycles, FallingEdge

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "lib"))

import mrx_bench  # noqa: E402
import mrx_runner  # noqa: E402

SEED = int(os.environ.get("MRX_SEED", "1"))
READ_LATENCY = 4
# A pilot may be read two cycles after its write (the cycle after ls_tfit_pilot)
READ_AFTER = 2
# mrx_map holds at most 127 slots in use
LIVE_SLOTS = 127


# ----------------------------------------------------------------------------
# Model
# ----------------------------------------------------------------------------
class TimedHistory:
    """Pilot values per antenna and address with their write cycle. A slot
    region that an antenna has not written in the current lap is unknown."""

    def __init__(self, num_ant, log2_max, slot_w):
        self.capacity = 4 << log2_max
        self.slot_count = 1 << slot_w
        self.store = [dict() for _ in range(num_ant)]
        self.slots = {}

    def allocate(self, slot, base, count, stride, preamble):
        for store in self.store:
            for offset in range(count):
                store.pop((base + offset) % self.capacity, None)
        self.slots[slot] = (base, count, 4 if preamble or stride > 4 else stride)

    def write(self, ant, address, value, cycle):
        self.store[ant][address % self.capacity] = (value, cycle)

    def first(self, slot, cluster):
        base, _, step = self.slots[slot]
        return base + cluster * step

    def expect(self, ant, slot, cluster, cycle):
        """Lanes of a read issued in cycle, None where any value is allowed."""
        first = self.first(slot, cluster)
        lanes = []
        for lane in range(4):
            entry = self.store[ant].get((first + lane) % self.capacity)
            lanes.append(entry[0] if entry is not None and entry[1] <= cycle - READ_AFTER else None)
        return lanes


# ----------------------------------------------------------------------------
# Testbench
# ----------------------------------------------------------------------------
class HistBench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.num_ant = int(dut.NUM_ANT.value)
        self.log2_max = int(dut.FFT_LOG2_MAX.value)
        self.slot_w = int(dut.SLOT_W.value)
        self.model = TimedHistory(self.num_ant, self.log2_max, self.slot_w)
        self.cycle = 0
        self.beats = []
        self.read_rate = 0.9
        self.pending = [None] * READ_LATENCY
        self.checked_lanes = 0
        self.recent_reads = 0
        self.blocked_cycles = 0
        self.ready_last = 0
        self.reads_done = 0
        self.errors = []
        self.open = None
        self.live = []
        self.described = {}
        self.read_queue = []
        self.random_reads = True

    async def run(self):
        """Drives one write beat and at most one read per cycle."""
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            self.collect()
            self.drive_write()
            self.drive_read()

    def collect(self):
        done = self.pending.pop(0)
        if done is None:
            return
        request, expected = done
        word = int(self.dut.rd_data.value)
        for lane, value in enumerate(expected):
            if value is None:
                continue
            seen = (word >> (32 * lane)) & 0xFFFFFFFF
            self.checked_lanes += 1
            if seen != value:
                self.errors.append(f"read {request} lane {lane}: {seen:#010x} != {value:#010x}")
        self.reads_done += 1

    def drive_write(self):
        dut = self.dut
        dut.wr_valid.value = 0
        dut.wr_close.value = 0
        dut.meta_write.value = 0
        if not self.beats:
            return
        beat = self.beats[0]
        if beat[0] == "gap":
            if beat[1] <= 1:
                self.beats.pop(0)
            else:
                self.beats[0] = ("gap", beat[1] - 1)
            return
        self.beats.pop(0)
        kind = beat[0]
        if kind == "start":
            _, ant, slot, base, count, stride, preamble, first = beat
            dut.wr_close.value = 1
            if first:
                dut.meta_write.value = 1
                dut.meta_slot.value = slot
                dut.meta_base.value = base % self.model.capacity
                dut.meta_stride.value = stride
                dut.meta_preamble.value = int(preamble)
                self.model.allocate(slot, base, count, stride, preamble)
                self.described[slot] = self.cycle
                self.live.append(slot)
                if len(self.live) > LIVE_SLOTS:
                    self.live.pop(0)
            self.open = (ant, slot, 0)
        elif kind == "pilot":
            _, ant, address, value = beat
            dut.wr_valid.value = 1
            dut.wr_ant.value = ant
            dut.wr_addr.value = address % self.model.capacity
            dut.wr_data.value = value
            self.model.write(ant, address, value, self.cycle)
            ant_open, slot_open, written = self.open
            self.open = (ant_open, slot_open, written + 1)
        else:
            dut.wr_close.value = 1

    def pick_read(self):
        if self.read_queue:
            return self.read_queue.pop(0)
        if not self.random_reads or not self.live:
            return None
        if self.open is not None and self.rng.random() < 0.6:
            # Near the write frontier of the open frame, to meet queued words
            ant, slot, written = self.open
            base, _, step = self.model.slots[slot]
            cluster = max(0, (written - self.rng.randrange(12)) // step)
            return (ant, slot, min(cluster, 511))
        slot = self.rng.choice(self.live)
        base, count, step = self.model.slots[slot]
        return (self.rng.randrange(self.num_ant), slot, min(self.rng.randrange(count // step + 2), 511))

    def drive_read(self):
        dut = self.dut
        dut.rd_en.value = 0
        self.pending.append(None)
        # rd_ready grants the request of the cycle after it
        granted = self.ready_last
        self.ready_last = int(dut.rd_ready.value)
        if not granted:
            self.blocked_cycles += 1
            return
        if self.rng.random() >= self.read_rate:
            return
        request = self.pick_read()
        if request is None:
            return
        ant, slot, cluster = request
        # mrx_tfit learns of a slot only after its START
        if self.described.get(slot, self.cycle) >= self.cycle:
            return
        dut.rd_en.value = 1
        dut.rd_ant.value = ant
        dut.rd_slot.value = slot
        dut.rd_cluster.value = cluster
        expected = self.model.expect(ant, slot, cluster, self.cycle)
        first = self.model.first(slot, cluster)
        for lane in range(4):
            entry = self.model.store[ant].get((first + lane) % self.model.capacity)
            if entry is not None and entry[1] >= self.cycle - 12:
                self.recent_reads += 1
                break
        self.pending[-1] = (request, expected)

    # ------------------------------------------------------------------
    # Stimulus
    # ------------------------------------------------------------------
    def symbols(self, count, head, slot, tiny=0.3, gap_rate=0.5):
        """Contiguous slots as mrx_map allocates them, frames in antenna order."""
        rng = self.rng
        for _ in range(count):
            mask = rng.randrange(1, 1 << self.num_ant)
            roll = rng.random()
            if roll < tiny:
                pilots = rng.randrange(0, 4)
            elif roll < 0.85:
                pilots = rng.randrange(4, 64)
            else:
                pilots = rng.randrange(64, 300)
            preamble = rng.random() < 0.1
            stride = rng.randrange(1, 5)
            first = True
            for ant in range(self.num_ant):
                if not mask >> ant & 1:
                    continue
                self.beats.append(("start", ant, slot, head, pilots, stride, preamble, first))
                first = False
                for index in range(pilots):
                    while rng.random() < gap_rate:
                        self.beats.append(("gap", rng.randrange(1, 4)))
                    self.beats.append(("pilot", ant, head + index, rng.getrandbits(32)))
                self.beats.append(("end",))
                if rng.random() < 0.5:
                    self.beats.append(("gap", rng.randrange(1, 6)))
            if rng.random() < 0.05:
                self.beats.append(("end",))
            head += pilots
            slot = (slot + 1) % self.model.slot_count
        return head, slot

    def readback_all(self):
        """One read per four pilots of every live slot and antenna."""
        for slot in self.live:
            base, count, step = self.model.slots[slot]
            for ant in range(self.num_ant):
                for offset in range(0, count, 4):
                    # The cluster field counts steps, so a read lands on any step
                    cluster = offset // step
                    if cluster < 512:
                        self.read_queue.append((ant, slot, cluster))

    async def drain(self, limit=400000):
        for _ in range(limit):
            if not self.beats and not self.read_queue:
                break
            await FallingEdge(self.dut.clk)
        await ClockCycles(self.dut.clk, READ_LATENCY + 20)


async def start_bench(dut):
    idle = {name: 0 for name in ("meta_write", "meta_slot", "meta_base", "meta_stride", "meta_preamble", "wr_valid",
                                 "wr_ant", "wr_addr", "wr_data", "wr_close", "rd_en", "rd_ant", "rd_slot",
                                 "rd_cluster")}
    # The request registers run on the ungated clock, in phase with clk
    free_clock = ((dut.free_clk, mrx_bench.CLK_PERIOD_NS, "ns"),)
    await mrx_bench.start(dut, watchdog_cycles=1_500_000, idle=idle, clocks=free_clock)
    bench = HistBench(dut, random.Random(SEED))
    cocotb.start_soon(bench.run())
    return bench


def report(dut, bench):
    dut._log.info("%d reads, %d lanes checked, %d reads near fresh writes, %d cycles with reads blocked",
                  bench.reads_done, bench.checked_lanes, bench.recent_reads, bench.blocked_cycles)
    assert not bench.errors, "\n".join(bench.errors[:20])


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
@cocotb.test()
async def hist_random_interleave(dut):
    """Random frames and reads at the write frontier, then every pilot read back."""
    bench = await start_bench(dut)
    # Start near the end of the ring so the slots wrap
    head = bench.model.capacity - 700
    head, slot = bench.symbols(120, head, bench.model.slot_count - 20)
    await bench.drain()
    bench.random_reads = False
    bench.readback_all()
    await bench.drain()
    report(dut, bench)
    assert bench.checked_lanes > 10000
    assert bench.recent_reads > 500


@cocotb.test()
async def hist_tiny_frames(dut):
    """Frames of zero to three pilots back to back fill both write queues while
    every read needs both banks."""
    bench = await start_bench(dut)
    bench.read_rate = 1.0
    head, slot = bench.symbols(300, 3, 0, tiny=1.0, gap_rate=0.0)
    await bench.drain()
    bench.random_reads = False
    bench.readback_all()
    await bench.drain()
    report(dut, bench)
    assert bench.blocked_cycles > 0
    assert bench.checked_lanes > 1000


@cocotb.test()
async def hist_sparse_reads(dut):
    """Dense pilot runs with reads on a third of the cycles."""
    bench = await start_bench(dut)
    bench.read_rate = 0.3
    head, slot = bench.symbols(60, 5, 7, tiny=0.0, gap_rate=0.0)
    await bench.drain()
    bench.random_reads = False
    bench.read_rate = 1.0
    bench.readback_all()
    await bench.drain()
    report(dut, bench)
    assert bench.checked_lanes > 5000


# ----------------------------------------------------------------------------
# Runner
# ----------------------------------------------------------------------------
SOURCES = [
    "rtl/common/mrx_ram_sp.v",
    "rtl/common/mrx_ram_sp_macro.v",
    "rtl/ls/mrx_ls_hist.v",
]
CHECKERS = ["dv/sva/mrx_ls_hist_checker.sv"]


@pytest.mark.parametrize("build", ["large", "small"])
def test_ls_hist(build):
    source = mrx_runner.LARGE if build == "large" else mrx_runner.SMALL
    parameters = {"NUM_ANT": source["NUM_ANT"], "FFT_LOG2_MAX": source["FFT_LOG2_MAX"]}
    mrx_runner.run(
        toplevel="mrx_ls_hist",
        sources=SOURCES,
        test_module=sys.modules[__name__],
        build_name=f"ls_hist_{build}",
        parameters=parameters,
        checkers=CHECKERS,
    )
