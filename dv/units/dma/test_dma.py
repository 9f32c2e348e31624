# ============================================================================
# test_dma.py : report DMA against the record and ring model
# ============================================================================

import itertools
import os
import random
import sys
import zlib
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, Lock, ReadOnly, RisingEdge

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
import model_dma as model  # noqa: E402
from model_dma import Cluster, Symbol  # noqa: E402

import mrx_bench  # noqa: E402

DESC_FIELDS = {
    "FRAME": (0, 8), "SYMBOL": (8, 8), "USER": (48, 4), "REPORT": (69, 3), "FFT_LOG2": (17, 4),
    "NUM_CLUSTERS": (95, 10), "CLUSTER_SIZE": (77, 6),
}
DESC_W = 176
POISON = 0xA5
MEM_SIZE = 1 << 21
WATCHDOG = 400000


def params():
    return int(os.environ["MRX_NUM_ANT"]), int(os.environ["MRX_NUM_LAYER"])


def pack_desc(rng, **fields):
    value = rng.getrandbits(DESC_W)
    for name, (lsb, width) in DESC_FIELDS.items():
        value &= ~(((1 << width) - 1) << lsb)
        value |= (fields.get(name, 0) & ((1 << width) - 1)) << lsb
    return value


def pause(rng, busy):
    """Pause generator: True stalls the channel for a cycle."""
    while True:
        yield rng.random() < busy


# ----------------------------------------------------------------------------
# Stimulus
# ----------------------------------------------------------------------------
def make_symbol(rng, num_ant, num_layer, number, report=None, fft_log2=None, marker=False,
                max_clusters=None, sizes=(1, 16), used=None):
    fft_log2 = fft_log2 or rng.choice([7, 8, 9])
    size = 16
    num_clusters = rng.randint(used or 1, min((1 << fft_log2) // size, max_clusters or 512))
    chosen = sorted(rng.sample(range(num_clusters), used or rng.randint(1, min(num_clusters, 12))))
    clusters = []
    for index in chosen:
        res = []
        for _ in range(rng.randint(*sizes)):
            res.append({
                "h": [rng.getrandbits(32) for _ in range(num_ant * num_layer)],
                "sinr": [(rng.randint(0, 15) << 12) | rng.getrandbits(12) for _ in range(num_layer)],
            })
        clusters.append(Cluster(index, rng.getrandbits(32), rng.getrandbits(1), res))
    if report is None:
        report = rng.getrandbits(3)
    sym = Symbol(frame=(number >> 8) & 0xFF, symbol=number & 0xFF, user=rng.getrandbits(4), report=report,
                 num_clusters=num_clusters, fft_log2=fft_log2, clusters=clusters, marker=marker)
    sym.number = number
    return sym


def ffit_beats(rng, sym, num_ant, num_layer):
    desc = pack_desc(rng, FRAME=sym.frame, SYMBOL=sym.symbol, USER=sym.user, REPORT=sym.report,
                     FFT_LOG2=sym.fft_log2, NUM_CLUSTERS=sym.num_clusters, CLUSTER_SIZE=16)
    if sym.marker:
        return [dict(sos=1, eos=1, marker=1, desc=desc, cluster=0, soc=0, eoc=0, erase=0, noise=0, h=0,
                     number=sym.number)]
    beats = []
    res = [(c, i, re) for c in sym.clusters for i, re in enumerate(c.res)]
    for n, (c, i, re) in enumerate(res):
        first = i == 0
        h = sum(word << (32 * k) for k, word in enumerate(re["h"]))
        beats.append(dict(
            sos=int(n == 0), eos=int(n == len(res) - 1), marker=0,
            desc=desc if n == 0 else rng.getrandbits(DESC_W), cluster=c.index,
            soc=int(first), eoc=int(i == len(c.res) - 1),
            erase=c.erase if first else rng.getrandbits(1),
            noise=c.noise if first else rng.getrandbits(32), h=h, number=sym.number))
    return beats


def eq_beats(rng, sym, num_layer):
    desc = pack_desc(rng, FRAME=sym.frame, SYMBOL=sym.symbol, USER=sym.user, REPORT=sym.report,
                     FFT_LOG2=sym.fft_log2, NUM_CLUSTERS=sym.num_clusters, CLUSTER_SIZE=16)
    if sym.marker:
        return [dict(sos=1, eos=1, marker=1, desc=desc, cluster=0, soc=0, eoc=0, erase=0, sinr=0,
                     number=sym.number)]
    beats = []
    res = [(c, i, re) for c in sym.clusters for i, re in enumerate(c.res)]
    for n, (c, i, re) in enumerate(res):
        first = i == 0
        sinr = sum(word << (16 * k) for k, word in enumerate(re["sinr"]))
        beats.append(dict(
            sos=int(n == 0), eos=int(n == len(res) - 1), marker=0,
            desc=desc if n == 0 else rng.getrandbits(DESC_W), cluster=c.index,
            soc=int(first), eoc=int(i == len(c.res) - 1),
            erase=c.erase if first else rng.getrandbits(1), sinr=sinr, number=sym.number))
    return beats


# ----------------------------------------------------------------------------
# Bench
# ----------------------------------------------------------------------------
class Bench:
    def __init__(self, dut, name):
        self.dut = dut
        self.num_ant, self.num_layer = params()
        seed = int(os.environ.get("MRX_SEED", "1")) ^ zlib.crc32(name.encode())
        self.rng = random.Random(seed)
        self.events = {"drop": 0, "error": 0}
        self.records = []
        self.base = 0
        self.size = 0
        self.rd = 0
        self.b_count = 0
        self.error_at = set()
        self.ram = None
        self.in_reset = False
        self.cycle = 0
        self.error_edges = []
        self.sos_edges = {}
        self.consume_lock = Lock()
        self.bus_lock = Lock()

    async def start(self, busy=0.3):
        from cocotbext.axi import AxiBus, AxiRam

        dut = self.dut
        idle = {name: 0 for name in (
            "scan_enable", "wr_en", "wr_addr", "wr_data", "rd_addr", "ffit_eq_valid", "eq_ffit_ready",
            "ffit_eq_sos", "ffit_eq_eos", "ffit_eq_marker", "ffit_eq_desc", "ffit_eq_cluster",
            "ffit_eq_soc", "ffit_eq_erase", "ffit_eq_noise", "ffit_eq_h", "eq_llr_valid", "llr_eq_ready",
            "eq_llr_sos", "eq_llr_eos", "eq_llr_marker", "eq_llr_desc", "eq_llr_cluster", "eq_llr_soc",
            "eq_llr_eoc", "eq_llr_erase", "eq_llr_sinr", "m_axi_arready", "m_axi_rid", "m_axi_rdata",
            "m_axi_rresp", "m_axi_rlast", "m_axi_rvalid", "eq_dma_sinr_pending", "ffit_dma_first")}
        self.ram = AxiRam(AxiBus.from_prefix(dut, "m_axi"), dut.clk, dut.rst_n, reset_active_level=False,
                          size=MEM_SIZE)
        self.ram.write(0, bytes([POISON]) * MEM_SIZE)
        self.set_pause(busy)
        send = self.ram.write_if.b_channel.send

        async def send_with_error(b):
            self.b_count += 1
            if self.b_count in self.error_at:
                b.bresp = 2
            await send(b)

        self.ram.write_if.b_channel.send = send_with_error
        await mrx_bench.start(dut, WATCHDOG, idle=idle)
        cocotb.start_soon(self.monitor())

    def set_pause(self, busy):
        write_if = self.ram.write_if
        for channel in (write_if.aw_channel, write_if.w_channel, write_if.b_channel):
            if busy:
                channel.set_pause_generator(pause(random.Random(self.rng.getrandbits(32)), busy))
            else:
                channel.clear_pause_generator()
                channel.pause = False

    async def monitor(self):
        """Sample in the second half of each cycle, when the inputs for the next
        edge are settled."""
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            self.cycle += 1
            if not int(dut.rst_n.value):
                assert int(dut.m_axi_awvalid.value) == 0, "awvalid in reset"
                assert int(dut.m_axi_wvalid.value) == 0, "wvalid in reset"
                assert int(dut.m_axi_bready.value) == 0, "bready in reset"
                continue
            assert int(dut.m_axi_arvalid.value) == 0 and int(dut.m_axi_rready.value) == 0
            if int(dut.evt_axi_error.value):
                self.error_edges.append(self.cycle)
            self.events["drop"] += int(dut.evt_report_drop.value)
            self.events["error"] += int(dut.evt_axi_error.value)

    # Register bus, one access at a time
    async def write(self, addr, data):
        dut = self.dut
        async with self.bus_lock:
            await FallingEdge(dut.clk)
            dut.wr_en.value = 1
            dut.wr_addr.value = addr
            dut.wr_data.value = data
            await FallingEdge(dut.clk)
            dut.wr_en.value = 0

    async def read(self, addr):
        dut = self.dut
        async with self.bus_lock:
            await FallingEdge(dut.clk)
            dut.rd_addr.value = addr
            await ReadOnly()
            assert int(dut.rd_hit.value) == 1, f"register 0x{addr:x} not mapped"
            return int(dut.rd_data.value)

    async def ring(self, base, size, enable=True, ant=0, layer=0):
        self.base, self.size, self.rd = base, size, 0
        self.ram.write(base, bytes([POISON]) * size)
        await self.write(model.DMA_BASE, base)
        await self.write(model.DMA_SIZE, size)
        await self.write(model.DMA_SNAP, ant | (layer << 8))
        self.ant, self.layer = ant, layer
        assert await self.read(model.DMA_BASE) == base
        assert await self.read(model.DMA_SIZE) == size
        assert await self.read(model.DMA_WR_PTR) == 0
        assert await self.read(model.DMA_RD_PTR) == 0
        if enable:
            await self.write(model.DMA_CTRL, 1)

    # Firmware: take every committed record and poison its space again
    async def consume(self):
        async with self.consume_lock:
            return await self.consume_locked()

    async def consume_locked(self):
        wr = await self.read(model.DMA_WR_PTR)
        if wr == self.rd:
            return 0
        records = model.read_ring(self.ram, self.base, self.size, self.rd, wr)
        for record in records:
            span = record["length"] * model.BEAT
            offset = record["offset"]
            while span:
                chunk = min(span, self.size - offset)
                self.ram.write(self.base + offset, bytes([POISON]) * chunk)
                span -= chunk
                offset = (offset + chunk) % self.size
        self.records += records
        self.rd = wr
        await self.write(model.DMA_RD_PTR, wr)
        return len(records)

    async def firmware(self, period, stop):
        while not stop():
            await ClockCycles(self.dut.clk, period)
            await self.consume()

    async def drive(self, link, beats, gap=0.3, spacing=2, idle_between=(0, 0), ready_rate=0.8):
        """Drive one link; ffit beats are taken at most every second clock."""
        dut = self.dut
        if link == "ffit":
            valid, ready = dut.ffit_eq_valid, dut.eq_ffit_ready
            names = {"sos": dut.ffit_eq_sos, "eos": dut.ffit_eq_eos, "marker": dut.ffit_eq_marker,
                     "desc": dut.ffit_eq_desc, "cluster": dut.ffit_eq_cluster, "soc": dut.ffit_eq_soc,
                     "erase": dut.ffit_eq_erase, "noise": dut.ffit_eq_noise, "h": dut.ffit_eq_h}
        else:
            valid, ready = dut.eq_llr_valid, dut.llr_eq_ready
            names = {"sos": dut.eq_llr_sos, "eos": dut.eq_llr_eos, "marker": dut.eq_llr_marker,
                     "desc": dut.eq_llr_desc, "cluster": dut.eq_llr_cluster, "soc": dut.eq_llr_soc,
                     "eoc": dut.eq_llr_eoc, "erase": dut.eq_llr_erase, "sinr": dut.eq_llr_sinr}
        # The wake flags of mrx_ffit and mrx_eq, raised here as late as their
        # contracts allow, one cycle ahead of the first offer
        if link == "eq":
            wake = dut.eq_dma_sinr_pending

            def wakes(beat):
                return not beat["marker"] and (beat["desc"] >> (DESC_FIELDS["REPORT"][0] + 1)) & 1
        else:
            wake = dut.ffit_dma_first

            def wakes(beat):
                return not beat["marker"]
        index = 0
        since = spacing
        holding = False
        while index < len(beats):
            await FallingEdge(dut.clk)
            if self.in_reset:
                valid.value = 0
                ready.value = 0
                wake.value = 0
                return index
            beat = beats[index]
            if not holding:
                holding = self.rng.random() >= gap
                if beat["sos"] and holding and idle_between[1]:
                    holding = False
                    valid.value = 0
                    ready.value = 0
                    wake.value = 0
                    await ClockCycles(dut.clk, self.rng.randint(*idle_between))
                    await FallingEdge(dut.clk)
                    holding = True
                if holding and beat["sos"] and wakes(beat) and not int(wake.value):
                    valid.value = 0
                    ready.value = 0
                    wake.value = 1
                    await FallingEdge(dut.clk)
                    if self.in_reset:
                        wake.value = 0
                        return index
            for key, signal in names.items():
                signal.value = beat.get(key, 0)
            wake.value = int(holding and beat["sos"] and wakes(beat))
            take_ready = since >= spacing and self.rng.random() < ready_rate
            valid.value = int(holding)
            ready.value = int(take_ready)
            since += 1
            if holding and take_ready:
                if beat["sos"] and not beat["marker"]:
                    self.sos_edges[(link, beat["number"])] = self.cycle + 1
                index += 1
                since = 1
                holding = False
        await FallingEdge(dut.clk)
        valid.value = 0
        ready.value = 0
        wake.value = 0
        return index

    async def send(self, symbols, gap=0.3, idle_between=(0, 0), ready_rate=0.8):
        ffit = []
        eq = []
        for sym in symbols:
            ffit += ffit_beats(self.rng, sym, self.num_ant, self.num_layer)
            eq += eq_beats(self.rng, sym, self.num_layer)
        first = cocotb.start_soon(self.drive("ffit", ffit, gap, 2, idle_between, ready_rate))
        second = cocotb.start_soon(self.drive("eq", eq, gap, 1, idle_between, ready_rate))
        await first
        await second

    async def settle(self, cycles=20000):
        for _ in range(cycles // 16):
            await ClockCycles(self.dut.clk, 16)
            if not await self.read(model.DMA_STATUS) & model.STATUS_BUSY:
                return
        ring = self.dut.u_ring
        state = []
        for i in range(6):
            state.append(dict(valid=int(ring.valid_reg[i].value), state=int(ring.state_reg[i].value),
                              end=int(ring.end_req_reg[i].value), cut=int(ring.cut_reg[i].value),
                              acked=int(ring.acked_reg[i].value), sent=int(ring.sent_reg[i].value),
                              pushed=int(ring.pushed_reg[i].value)))
        self.dut._log.info("records %s", state)
        self.dut._log.info("issued %s started %s engine %s outstanding %s staged %s live %s",
                           [int(ring.issued_reg[k].value) for k in range(3)], int(ring.started_reg.value),
                           int(ring.engine_slot_reg.value), [int(ring.outstanding_reg[k].value) for k in range(3)],
                           int(self.dut.staged.value), int(self.dut.live_reg.value))
        raise AssertionError("DMA still busy")

    # Check the records received against the model
    def check(self, symbols, exact=True, allow_missing=False):
        expected = {kind: [] for kind in (model.KIND_NOISE, model.KIND_SINR, model.KIND_SNAP)}
        for sym in symbols:
            for kind in model.kinds_of(sym):
                expected[kind].append(sym)
        received = {kind: [r for r in self.records if r["kind"] == kind] for kind in expected}
        dropped = missing = 0
        for kind, syms in expected.items():
            position = 0
            for record in received[kind]:
                while position < len(syms) and ((syms[position].frame, syms[position].symbol) !=
                                                (record["frame"], record["symbol"])):
                    position += 1
                    missing += 1
                assert position < len(syms), f"record {kind} {record['symbol']} at 0x{record['offset']:x} " \
                    f"not expected or out of order, records {[(r['kind'], r['symbol'], hex(r['offset']), r['length']) for r in self.records[-8:]]}"
                sym = syms[position]
                position += 1
                ant, layer = (self.ant, self.layer) if kind == model.KIND_SNAP else (0, 0)
                head, data, length = model.expected_record(kind, sym, self.num_ant, self.num_layer, ant, layer)
                if record["dropped"]:
                    dropped += 1
                    assert record["header"] == model.header(kind, sym, length, 0, True, ant, layer), \
                        f"dropped header {record['header'].hex()}"
                    continue
                assert record["header"] == head, f"header {record['header'].hex()} != {head.hex()}"
                body = record["body"]
                assert body[:len(data)] == data, f"kind {kind} symbol {sym.symbol}: payload differs"
                assert body[len(data):] == bytes([POISON]) * (len(body) - len(data)), \
                    f"kind {kind} symbol {sym.symbol}: bytes past the entries were written"
            missing += len(syms) - position
        if exact:
            assert dropped == 0 and missing == 0, f"{dropped} dropped and {missing} missing records, " \
                f"drop events {self.events['drop']}"
        elif not allow_missing:
            assert missing == 0
        return dropped, missing


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_records(dut):
    """Every kind, markers and random AXI stalls, with a ring far from full."""
    bench = Bench(dut, "records")
    await bench.start(busy=0.4)
    await bench.ring(0x10000, 0x40000, ant=bench.num_ant - 1, layer=bench.num_layer - 1)
    symbols = []
    for number in range(40):
        symbols.append(make_symbol(bench.rng, bench.num_ant, bench.num_layer, 300 + number,
                                   marker=bench.rng.random() < 0.15))
    done = False
    fw = cocotb.start_soon(bench.firmware(500, lambda: done))
    await bench.send(symbols, idle_between=(150, 300))
    await bench.settle()
    done = True
    await fw
    await bench.consume()
    bench.check(symbols)
    committed = sum(len(model.kinds_of(s)) for s in symbols)
    assert await bench.read(model.DMA_RECORDS) == committed
    assert await bench.read(model.DMA_DROPS) == 0
    assert bench.events["drop"] == 0 and bench.events["error"] == 0


@cocotb.test()
async def test_stream_rate(dut):
    """Full bursts leave at one W beat per clock with WREADY always high."""
    bench = Bench(dut, "stream_rate")
    await bench.start(busy=0.0)
    await bench.ring(0x10000, 0x40000)
    symbols = [make_symbol(bench.rng, bench.num_ant, bench.num_layer, 500 + number, report=4, fft_log2=9,
                           used=16, sizes=(16, 16)) for number in range(6)]

    # Cycles of every W handshake, split into bursts at WLAST
    bursts = []
    current = []

    async def watch_w():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.m_axi_wvalid.value) and int(dut.m_axi_wready.value):
                current.append(bench.cycle)
                if int(dut.m_axi_wlast.value):
                    bursts.append(list(current))
                    current.clear()

    watcher = cocotb.start_soon(watch_w())
    done = False
    fw = cocotb.start_soon(bench.firmware(500, lambda: done))
    await bench.send(symbols, gap=0.0, idle_between=(20, 40))
    await bench.settle()
    done = True
    await fw
    watcher.cancel()
    await bench.consume()
    bench.check(symbols)

    full = [burst for burst in bursts if len(burst) == 16]
    assert len(full) >= 2 * len(symbols), f"only {len(full)} bursts of 16 beats"
    beats = 16 * len(full)
    cycles = sum(burst[-1] - burst[0] + 1 for burst in full)
    dut._log.info("%d full bursts, %d beats in %d clocks (%.3f beats per clock)", len(full), beats, cycles,
                  beats / cycles)
    slow = [burst[-1] - burst[0] + 1 for burst in full if burst[-1] - burst[0] != 15]
    assert not slow, f"bursts of 16 beats took {slow} clocks"


@cocotb.test()
async def test_sinr_extremes(dut):
    """Mean SINR at every RE count from 1 to 32, with full-scale and zero words."""
    bench = Bench(dut, "sinr")
    await bench.start(busy=0.2)
    await bench.ring(0x90000, 0x20000)
    symbols = []
    for n in range(32):
        sym = make_symbol(bench.rng, bench.num_ant, bench.num_layer, 500 + n, report=2, fft_log2=9,
                          sizes=(n + 1, n + 1), used=4)
        for index, cluster in enumerate(sym.clusters):
            for re in cluster.res:
                if index == 0:
                    re["sinr"] = [0xFFFF] * bench.num_layer
                elif index == 1:
                    re["sinr"] = [0] * bench.num_layer
        symbols.append(sym)
    await bench.send(symbols, idle_between=(100, 200))
    await bench.settle()
    await bench.consume()
    bench.check(symbols)


@cocotb.test()
async def test_snapshot_select(dut):
    """Each antenna and layer of the snapshot, and selections outside the build."""
    bench = Bench(dut, "select")
    await bench.start(busy=0.2)
    symbols = []
    for ant in range(4):
        for layer in range(2):
            await bench.ring(0x20000, 0x10000, ant=ant, layer=layer)
            batch = [make_symbol(bench.rng, bench.num_ant, bench.num_layer, 16 * ant + 2 * layer + n, report=4)
                     for n in range(2)]
            await bench.send(batch)
            await bench.settle()
            bench.records = []
            await bench.consume()
            bench.check(batch)
            await bench.write(model.DMA_CTRL, 0)
            symbols += batch


@cocotb.test()
async def test_ring_wrap(dut):
    """A small ring wrapped many times, records crossing its end and 4 KB pages."""
    bench = Bench(dut, "wrap")
    await bench.start(busy=0.3)
    await bench.ring(0x33000, 0x3000)
    done = False
    fw = cocotb.start_soon(bench.firmware(150, lambda: done))
    symbols = []
    for batch in range(8):
        more = [make_symbol(bench.rng, bench.num_ant, bench.num_layer, len(symbols) + n,
                            report=bench.rng.choice([1, 2, 3, 5, 7]), fft_log2=7) for n in range(20)]
        symbols += more
        await bench.send(more, idle_between=(300, 600))
        await bench.settle()
        await bench.consume()
        if any(r["offset"] + r["length"] * model.BEAT > bench.size for r in bench.records) and batch >= 2:
            break
    done = True
    await fw
    bench.check(symbols)
    assert any(r["offset"] + r["length"] * model.BEAT > bench.size for r in bench.records), \
        "no record wrapped the ring end"


@cocotb.test()
async def test_ring_full(dut):
    """Records refused for space are dropped whole and counted, then the ring drains."""
    bench = Bench(dut, "full")
    await bench.start(busy=0.2)
    await bench.ring(0x40000, 0x1000)
    symbols = [make_symbol(bench.rng, bench.num_ant, bench.num_layer, n, report=bench.rng.choice([4, 5]),
                           fft_log2=7) for n in range(16)]
    ring = model.Ring(0x1000)
    accepted = []
    for sym in symbols:
        for kind in (model.KIND_NOISE, model.KIND_SNAP):
            if kind in model.kinds_of(sym):
                accepted.append(ring.give(model.length_of(kind, sym)) is not None)
    await bench.send(symbols, idle_between=(400, 500))
    await bench.settle()
    drops = accepted.count(False)
    assert drops > 0
    assert await bench.read(model.DMA_DROPS) == drops
    assert bench.events["drop"] == drops
    await bench.consume()
    dropped, missing = bench.check(symbols, exact=False, allow_missing=True)
    assert dropped == 0 and missing == drops

    # Space again after firmware has read the ring
    more = [make_symbol(bench.rng, bench.num_ant, bench.num_layer, 100 + n, report=5, fft_log2=7) for n in range(2)]
    bench.records = []
    await bench.send(more, idle_between=(400, 500))
    await bench.settle()
    await bench.consume()
    bench.check(more)


@cocotb.test()
async def test_fifo_cut(dut):
    """AXI stalled long enough to fill the record FIFO: records cut and marked."""
    bench = Bench(dut, "cut")
    await bench.start(busy=0)
    await bench.ring(0x50000, 0x20000)
    write_if = bench.ram.write_if
    write_if.aw_channel.set_pause_generator(itertools.repeat(True))
    symbols = [make_symbol(bench.rng, bench.num_ant, bench.num_layer, n, report=7, fft_log2=9,
                           sizes=(16, 16), used=12) for n in range(3)]
    await bench.send(symbols, gap=0.0)
    await ClockCycles(dut.clk, 200)
    write_if.aw_channel.clear_pause_generator()
    write_if.aw_channel.pause = False
    await bench.settle()
    await bench.consume()
    dropped, missing = bench.check(symbols, exact=False, allow_missing=True)
    assert dropped > 0, "no record was cut"
    assert await bench.read(model.DMA_DROPS) == dropped + missing

    # Normal operation afterwards
    bench.records = []
    more = [make_symbol(bench.rng, bench.num_ant, bench.num_layer, 50 + n, report=7) for n in range(4)]
    await bench.send(more, idle_between=(100, 200))
    await bench.settle()
    await bench.consume()
    bench.check(more)


@cocotb.test()
async def test_write_error(dut):
    """SLVERR stops the DMA, records are refused until ERROR is cleared, and
    writing resumes at DMA_WR_PTR."""
    bench = Bench(dut, "error")
    await bench.start(busy=0.2)
    await bench.ring(0x60000, 0x8000)
    first = [make_symbol(bench.rng, bench.num_ant, bench.num_layer, n, report=7, fft_log2=7) for n in range(3)]
    await bench.send(first, idle_between=(300, 400))
    await bench.settle()
    await bench.consume()
    bench.check(first)

    bench.error_at = {bench.b_count + 3}
    second = [make_symbol(bench.rng, bench.num_ant, bench.num_layer, 10 + n, report=7, fft_log2=7) for n in range(3)]
    await bench.send(second, idle_between=(300, 400))
    await bench.settle()
    status = await bench.read(model.DMA_STATUS)
    assert status & model.STATUS_ERROR and status & model.STATUS_STOPPED, hex(status)
    assert (status >> 4) & 3 == 2, "BRESP not kept"
    assert bench.events["error"] == 1
    wr = await bench.read(model.DMA_WR_PTR)
    bench.records = []
    await bench.consume()
    dropped, missing = bench.check(second, exact=False, allow_missing=True)
    # Abandoned beats past DMA_WR_PTR are allowed, so poison the ring again
    bench.ram.write(bench.base, bytes([POISON]) * bench.size)

    # Records that started after the error response are refused, and records
    # in flight at it are abandoned. Both are counted, so every requested
    # record is either in the ring or in DMA_DROPS.
    error_edge = bench.error_edges[0]
    refused = 0
    for sym in second:
        for link, kinds in (("ffit", 2), ("eq", 1)):
            refused += kinds * int(bench.sos_edges[(link, sym.number)] > error_edge)
    assert dropped == 0 and missing > refused and refused > 0
    assert await bench.read(model.DMA_DROPS) == missing
    third = [make_symbol(bench.rng, bench.num_ant, bench.num_layer, 20, report=7, fft_log2=7)]
    await bench.send(third)
    await bench.settle()
    assert await bench.read(model.DMA_DROPS) == missing + 3
    assert await bench.read(model.DMA_WR_PTR) == bench.rd

    # Clear and resume at the record boundary
    await bench.write(model.DMA_STATUS, model.STATUS_ERROR)
    status = await bench.read(model.DMA_STATUS)
    assert not status & (model.STATUS_ERROR | model.STATUS_STOPPED), hex(status)
    bench.records = []
    fourth = [make_symbol(bench.rng, bench.num_ant, bench.num_layer, 30 + n, report=7, fft_log2=7) for n in range(3)]
    await bench.send(fourth, idle_between=(300, 400))
    await bench.settle()
    await bench.consume()
    assert bench.records and bench.records[0]["offset"] == wr
    bench.check(fourth)


@cocotb.test()
async def test_error_counts(dut):
    """Write errors at several points of the record flow. After each clear,
    the requested records equal the whole records in the ring plus the
    records counted in DMA_DROPS."""
    bench = Bench(dut, "counts")
    await bench.start(busy=0.3)
    await bench.ring(0x20000, 0x10000)
    number = 0
    drops_before = 0
    for round_index, error_after in enumerate((1, 2, 4, 6, 9, 13)):
        symbols = [make_symbol(bench.rng, bench.num_ant, bench.num_layer, number + n, report=7, fft_log2=8)
                   for n in range(5)]
        number += len(symbols)
        requested = sum(len(model.kinds_of(sym)) for sym in symbols)
        bench.error_at = {bench.b_count + error_after}
        bench.records = []
        await bench.send(symbols, idle_between=(20, 120))
        await bench.settle()
        await bench.consume()
        dropped, missing = bench.check(symbols, exact=False, allow_missing=True)
        assert len(bench.error_edges) == round_index + 1, "the error response did not reach the DMA"
        status = await bench.read(model.DMA_STATUS)
        assert status & model.STATUS_ERROR and status & model.STATUS_STOPPED, hex(status)
        await bench.write(model.DMA_STATUS, model.STATUS_ERROR)
        status = await bench.read(model.DMA_STATUS)
        assert not status & (model.STATUS_ERROR | model.STATUS_STOPPED), hex(status)
        drops = await bench.read(model.DMA_DROPS) - drops_before
        drops_before += drops
        whole = requested - dropped - missing
        dut._log.info("error at response %d: %d of %d records whole, %d cut, %d missing, %d counted",
                      error_after, whole, requested, dropped, missing, drops)
        assert drops == dropped + missing, f"DMA_DROPS grew by {drops}, {dropped} cut and {missing} missing"
        # Memory past DMA_WR_PTR may hold abandoned beats
        bench.ram.write(bench.base, bytes([POISON]) * bench.size)

    # Normal records afterwards
    bench.records = []
    more = [make_symbol(bench.rng, bench.num_ant, bench.num_layer, number + n, report=7, fft_log2=8)
            for n in range(3)]
    await bench.send(more, idle_between=(100, 200))
    await bench.settle()
    await bench.consume()
    bench.check(more)


@cocotb.test()
async def test_sinr_cut(dut):
    """A long run of one-RE clusters at one eq beat per clock while AW is held:
    the SINR record is cut, written with DROPPED and counted once, and the
    next SINR record is whole."""
    bench = Bench(dut, "sinr_cut")
    await bench.start(busy=0)
    await bench.ring(0x80000, 0x20000)
    write_if = bench.ram.write_if
    write_if.aw_channel.set_pause_generator(itertools.repeat(True))
    long_run = make_symbol(bench.rng, bench.num_ant, bench.num_layer, 700, report=2, fft_log2=12,
                           sizes=(1, 1), used=200)
    await bench.send([long_run], gap=0.0, ready_rate=1.0)
    await ClockCycles(dut.clk, 100)
    write_if.aw_channel.clear_pause_generator()
    write_if.aw_channel.pause = False
    await bench.settle()
    await bench.consume()
    dropped, missing = bench.check([long_run], exact=False, allow_missing=True)
    assert dropped == 1 and missing == 0, f"{dropped} dropped and {missing} missing, expected one cut record"
    assert await bench.read(model.DMA_DROPS) == 1
    assert await bench.read(model.DMA_RECORDS) == 1
    assert bench.events["drop"] == 1

    # The same run with the master ready keeps up and arrives whole
    bench.records = []
    whole = make_symbol(bench.rng, bench.num_ant, bench.num_layer, 701, report=2, fft_log2=12,
                        sizes=(1, 1), used=200)
    await bench.send([whole], gap=0.0, ready_rate=1.0)
    await bench.settle()
    await bench.consume()
    bench.check([whole])
    assert await bench.read(model.DMA_DROPS) == 1


@cocotb.test()
async def test_cut_refused(dut):
    """A SINR record cut before its ring check and then refused at the check
    is counted once."""
    bench = Bench(dut, "cut_refused")
    await bench.start(busy=0)
    await bench.ring(0x60000, 0x1000)
    write_if = bench.ram.write_if
    write_if.aw_channel.set_pause_generator(itertools.repeat(True))

    # A long run of one-RE clusters is cut and leaves the FIFO and staging
    # beats of the SINR kind full
    first = make_symbol(bench.rng, bench.num_ant, bench.num_layer, 800, report=2, fft_log2=11,
                        sizes=(1, 1), used=120)
    # Its successor has no room in the ring, starts on both links in one
    # cycle, and its noise and snapshot checks go first
    second = make_symbol(bench.rng, bench.num_ant, bench.num_layer, 801, report=7, fft_log2=12,
                         sizes=(1, 1), used=40, max_clusters=256)
    second.num_clusters = 250
    events = []

    async def watch():
        ring = dut.u_ring
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.cut.value) >> 1 & 1:
                events.append(("cut", bench.cycle))
            if int(ring.check_state_reg.value) == 3 and int(ring.check_kind_reg.value) == 1:
                events.append(("check", bench.cycle))

    watcher = cocotb.start_soon(watch())
    await bench.send([first], gap=0.0, ready_rate=1.0)
    await bench.send([second], gap=0.0, ready_rate=1.0)
    await ClockCycles(dut.clk, 100)
    write_if.aw_channel.clear_pause_generator()
    write_if.aw_channel.pause = False
    await bench.settle()
    watcher.cancel()
    await bench.consume()
    dropped, missing = bench.check([first, second], exact=False, allow_missing=True)
    start = bench.sos_edges[("eq", second.number)]
    checks = [cycle for name, cycle in events if name == "check" and cycle >= start]
    cuts = [cycle for name, cycle in events if name == "cut" and cycle >= start]
    assert checks and cuts and cuts[0] < checks[0], \
        f"the second SINR record was not cut before its check: sos at {start}, events {events[-6:]}"
    sinr = [r for r in bench.records if r["kind"] == model.KIND_SINR and r["symbol"] == second.symbol]
    assert not sinr, "the refused SINR record reached the ring"
    drops = await bench.read(model.DMA_DROPS)
    dut._log.info("%d records cut in the ring, %d missing, DMA_DROPS %d", dropped, missing, drops)
    assert drops == dropped + missing


@cocotb.test()
async def test_core_reset(dut):
    """rst_n in the middle of a burst, then a register write in the first cycle
    after it and normal operation from an empty ring."""
    bench = Bench(dut, "reset")
    await bench.start(busy=0.5)
    await bench.ring(0x70000, 0x10000)
    symbols = [make_symbol(bench.rng, bench.num_ant, bench.num_layer, n, report=7, fft_log2=9, sizes=(10, 16))
               for n in range(4)]
    traffic = cocotb.start_soon(bench.send(symbols, gap=0.0))
    for _ in range(20000):
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.m_axi_wvalid.value) and not int(dut.m_axi_wlast.value):
            break
    else:
        raise AssertionError("no burst in progress")
    await FallingEdge(dut.clk)
    bench.in_reset = True
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 5)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    bench.in_reset = False
    # Register write in the first cycle after reset
    dut.wr_en.value = 1
    dut.wr_addr.value = model.DMA_BASE
    dut.wr_data.value = 0x74000
    await FallingEdge(dut.clk)
    dut.wr_en.value = 0
    await traffic
    assert await bench.read(model.DMA_BASE) == 0x74000
    assert await bench.read(model.DMA_WR_PTR) == 0
    assert await bench.read(model.DMA_STATUS) == 0
    await bench.ring(0x74000, 0x8000)
    bench.records = []
    more = [make_symbol(bench.rng, bench.num_ant, bench.num_layer, 40 + n, report=7) for n in range(4)]
    await bench.send(more, idle_between=(100, 300))
    await bench.settle()
    await bench.consume()
    bench.check(more)
    assert await bench.read(model.DMA_RECORDS) == 12


@cocotb.test()
async def test_register_rules(dut):
    """Register rules, requests ignored while disabled, and a shut gate when idle."""
    bench = Bench(dut, "registers")
    await bench.start(busy=0.2)
    for addr in (model.DMA_CTRL, model.DMA_STATUS, model.DMA_BASE, model.DMA_SIZE, model.DMA_WR_PTR,
                 model.DMA_RD_PTR, model.DMA_SNAP, model.DMA_DROPS, model.DMA_RECORDS):
        assert await bench.read(addr) == 0, f"reset value of 0x{addr:x}"

    # Field masks
    await bench.write(model.DMA_BASE, 0xFFFFFFFF)
    await bench.write(model.DMA_SIZE, 0xFFFFFFFF)
    await bench.write(model.DMA_RD_PTR, 0xFFFFFFFF)
    await bench.write(model.DMA_SNAP, 0xFFFFFFFF)
    assert await bench.read(model.DMA_BASE) == 0xFFFFF000
    assert await bench.read(model.DMA_SIZE) == 0x00FFF000
    assert await bench.read(model.DMA_RD_PTR) == 0x00FFFFF0
    assert await bench.read(model.DMA_SNAP) == 0x103

    # A performed DMA_SIZE write clears both pointers
    await bench.write(model.DMA_SIZE, 0x2000)
    assert await bench.read(model.DMA_RD_PTR) == 0
    assert await bench.read(model.DMA_WR_PTR) == 0

    # Geometry writes are ignored while enabled
    await bench.write(model.DMA_CTRL, 1)
    await bench.write(model.DMA_BASE, 0x5000)
    await bench.write(model.DMA_SIZE, 0x1000)
    assert await bench.read(model.DMA_BASE) == 0xFFFFF000
    assert await bench.read(model.DMA_SIZE) == 0x2000
    await bench.write(model.DMA_CTRL, 0)

    # Requests while disabled are ignored, not counted, and leave the gate shut
    await bench.ring(0x8000, 0x4000, enable=False)
    opened = 0

    async def watch_gate():
        nonlocal opened
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            opened += int(dut.gate_en.value)

    watcher = cocotb.start_soon(watch_gate())
    symbols = [make_symbol(bench.rng, bench.num_ant, bench.num_layer, n, report=7) for n in range(3)]
    await bench.send(symbols, idle_between=(50, 100))
    await ClockCycles(dut.clk, 50)
    watcher.cancel()
    assert opened == 0, f"gate open for {opened} cycles while disabled"
    assert await bench.read(model.DMA_DROPS) == 0
    assert await bench.read(model.DMA_WR_PTR) == 0
    assert bench.events["drop"] == 0

    # A DMA_SIZE of zero refuses every record at its check
    await bench.write(model.DMA_SIZE, 0)
    await bench.write(model.DMA_CTRL, 1)
    await bench.send(symbols[:1], idle_between=(50, 100))
    await bench.settle()
    assert await bench.read(model.DMA_DROPS) == 3
    assert await bench.read(model.DMA_WR_PTR) == 0


@cocotb.test()
async def test_gate_wake(dut):
    """Each record starts at a closed gate: the first beat is offered after a long idle
    time and taken after a random wait on the receiver's ready. Every record is whole."""
    bench = Bench(dut, "gate_wake")
    await bench.start(busy=0.2)
    await bench.ring(0x10000, 0x40000)
    trace = []

    async def watch():
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            trace.append(dict(
                gate=int(dut.gate_en.value),
                ffit_offer=int(dut.ffit_eq_valid.value) & int(dut.ffit_eq_sos.value),
                eq_offer=int(dut.eq_llr_valid.value) & int(dut.eq_llr_sos.value),
                eq_ready=int(dut.llr_eq_ready.value), ffit_ready=int(dut.eq_ffit_ready.value)))

    watcher = cocotb.start_soon(watch())

    # SINR records on the mrx_eq link alone, then noise and snapshot records on the mrx_ffit link alone
    count = 5
    sinr_symbols = [make_symbol(bench.rng, bench.num_ant, bench.num_layer, 700 + number, report=2)
                    for number in range(count)]
    ffit_symbols = [make_symbol(bench.rng, bench.num_ant, bench.num_layer, 720 + number, report=5)
                    for number in range(count)]
    eq_list = [beat for sym in sinr_symbols for beat in eq_beats(bench.rng, sym, bench.num_layer)]
    ffit_list = [beat for sym in ffit_symbols
                 for beat in ffit_beats(bench.rng, sym, bench.num_ant, bench.num_layer)]
    await bench.drive("eq", eq_list, gap=0.0, spacing=1, idle_between=(200, 300), ready_rate=0.3)
    await bench.settle()
    await bench.drive("ffit", ffit_list, gap=0.0, spacing=2, idle_between=(200, 300), ready_rate=0.3)
    await bench.settle()
    watcher.cancel()
    await bench.consume()
    bench.check(sinr_symbols + ffit_symbols)

    # An offer that found the gate closed in the cycle before it, and waited on ready
    for link in ("ffit", "eq"):
        woken = waited = 0
        for before, now in zip(trace, trace[1:]):
            if now[f"{link}_offer"] and not before[f"{link}_offer"] and not before["gate"]:
                woken += 1
                waited += int(not now[f"{link}_ready"])
        assert woken >= count - 1, f"{link}: {woken} of {count} first offers reached a closed gate"
        assert waited > 0, f"{link}: no first offer waited on ready"
    assert await bench.read(model.DMA_DROPS) == 0


# ----------------------------------------------------------------------------
# pytest entries
# ----------------------------------------------------------------------------
SOURCES = ["rtl/common/mrx_clock_gate.v", "rtl/common/mrx_clock_gate_hold.v", "rtl/common/mrx_fifo.v", "rtl/common/mrx_ram_1r1w.v",
           "rtl/common/mrx_ram_1r1w_macro.v", "rtl/ctl/mrx_ctl_dma_regs.v", "rtl/ctl/mrx_ctl_dma_pack.v",
           "rtl/ctl/mrx_ctl_dma_sinr.v", "rtl/ctl/mrx_ctl_dma_ring.v", "rtl/ctl/mrx_ctl_dma_axi.v",
           "rtl/ctl/mrx_ctl_dma.v"]
CHECKERS = ["dv/sva/mrx_axi4_wr_checker.sv", "dv/sva/mrx_ctl_dma_checker.sv"]


def _run(build, values):
    import mrx_runner

    mrx_runner.run(
        toplevel="mrx_ctl_dma",
        sources=SOURCES,
        test_module=sys.modules[__name__],
        build_name=build,
        parameters={"NUM_ANT": values["NUM_ANT"], "NUM_LAYER": values["NUM_LAYER"]},
        checkers=CHECKERS,
        extra_env={"MRX_NUM_ANT": str(values["NUM_ANT"]), "MRX_NUM_LAYER": str(values["NUM_LAYER"])},
    )


def test_dma_large():
    import mrx_runner

    _run("dma_large", mrx_runner.LARGE)


def test_dma_small():
    import mrx_runner

    _run("dma_small", mrx_runner.SMALL)
