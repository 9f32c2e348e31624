# ============================================================================
# test_llr.py : mrx_llr against the max-log and packet models
# ============================================================================

import os
import sys
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import ReadOnly, RisingEdge

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parent / "eq"))
import mrx_bench  # noqa: E402
import mrx_desc  # noqa: E402
import model_llr  # noqa: E402

EVT_LLR_SAT = 19
IDLE = {"scan_enable": 0, "eq_llr_valid": 0, "m_axis_llr_tready": 0}


# ----------------------------------------------------------------------------
# Stimulus and expected output
# ----------------------------------------------------------------------------
class Stream:
    def __init__(self, layers):
        self.layers = layers
        self.beats = []
        self.packets = []
        self.saturations = 0
        self.symbol_banks = []
        self.marker_banks = []
        self.symbols = 0

    def add_marker(self, bank=0, kind=mrx_desc.KIND_DATA):
        desc = mrx_desc.pack(SYMBOL=self.symbols % 256, KIND=kind, DROP=1, BANK=bank)
        self.symbols += 1
        self.beats.append(dict(sos=1, eos=1, marker=1, desc=desc, cluster=0, soc=0, eoc=0, erase=0,
                               symbol=[(0, 0)] * self.layers, sinr=[0] * self.layers))
        self.marker_banks.append(bank)

    def add_symbol(self, rng, clusters, mods, shift, frame=0, user=0, bank=0, erase=(), symbol_scale=1.0,
                   sinr_range=(0, 16), sizes=None, erase_positions=()):
        number = self.symbols % 256
        self.symbols += 1
        desc = mrx_desc.pack(FRAME=frame, SYMBOL=number, USER=user, BANK=bank, KIND=mrx_desc.KIND_DATA,
                             MOD0=mods[0], MOD1=mods[-1], LLR_SHIFT=shift)
        cluster_ids = sorted(rng.choice(np.arange(512), clusters, replace=False))
        first = True
        for position, cluster in enumerate(cluster_ids):
            erased = cluster in erase or position in erase_positions
            size = int(sizes[position]) if sizes is not None else int(rng.integers(1, 33))
            res = []
            for index in range(size):
                symbols = []
                sinrs = []
                for layer in range(self.layers):
                    bits = mods[layer] + 1
                    levels = np.arange(-(2**bits) + 1, 2**bits, 2) / np.sqrt(2 * (4**bits - 1) / 3)
                    point = (rng.choice(levels) + 1j * rng.choice(levels)) * symbol_scale
                    point += (rng.standard_normal() + 1j * rng.standard_normal()) * 0.1
                    pair = (int(np.clip(round(point.real * 4096), -32768, 32767)),
                            int(np.clip(round(point.imag * 4096), -32768, 32767)))
                    symbols.append(pair)
                    exponent = int(rng.integers(sinr_range[0], sinr_range[1]))
                    fraction = int(rng.integers(2048, 4096)) if exponent else int(rng.integers(0, 4096))
                    sinrs.append((exponent << 12) | fraction)
                res.append((symbols, sinrs))
                last_symbol = position == clusters - 1 and index == size - 1
                self.beats.append(dict(sos=int(first), eos=int(last_symbol), marker=0,
                                       desc=desc if first else 0, cluster=int(cluster),
                                       soc=int(index == 0), eoc=int(index == size - 1),
                                       erase=int(erased), symbol=symbols, sinr=sinrs))
                first = False
            for layer in range(self.layers):
                llrs = []
                for symbols, sinrs in res:
                    values, saturated = model_llr.demap(symbols[layer][0], symbols[layer][1], sinrs[layer],
                                                        mods[layer], shift, erase=erased)
                    llrs += values
                    self.saturations += int(saturated)
                eos = position == clusters - 1 and layer == self.layers - 1
                word = model_llr.tuser(frame, number, int(cluster), layer, user, eos, erased)
                self.packets.append(model_llr.packet_beats(llrs, word))
        self.symbol_banks.append(bank)

    def expected_beats(self):
        return [beat for packet in self.packets for beat in packet]


# ----------------------------------------------------------------------------
# Port models
# ----------------------------------------------------------------------------
class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.layers = int(os.environ["MRX_NUM_LAYER"])
        self.rng = np.random.default_rng(seed)
        self.beats = []
        self.retires = []
        self.saturations = 0
        self.cycle = 0
        self.done_cycles = []

    async def start(self, cycles):
        """Reset with idle inputs from time zero, then watch the ports."""
        await mrx_bench.start(self.dut, cycles, reset_cycles=4, idle=IDLE)
        cocotb.start_soon(self.monitor())

    async def monitor(self):
        dut = self.dut
        previous = None
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.cycle += 1
            if not int(dut.rst_n.value):
                previous = None
                continue
            if (int(dut.events.value) >> EVT_LLR_SAT) & 1:
                self.saturations += 1
            if int(dut.retire_valid.value):
                self.retires.append((self.cycle, int(dut.retire_bank.value)))
            valid = int(dut.m_axis_llr_tvalid.value)
            payload = (int(dut.m_axis_llr_tdata.value), int(dut.m_axis_llr_tkeep.value),
                       int(dut.m_axis_llr_tlast.value), int(dut.m_axis_llr_tuser.value)) if valid else None
            if previous is not None:
                assert valid and payload == previous, "payload changed while stalled"
            if valid and int(dut.m_axis_llr_tready.value):
                self.beats.append(payload)
                if payload[2] and (payload[3] >> 30) & 1:
                    self.done_cycles.append(self.cycle)
                previous = None
            else:
                previous = payload if valid else None

    async def drive_input(self, beats, valid_prob=1.0, spacing=1):
        dut = self.dut
        index = 0
        holding = False
        gap = 0
        while index < len(beats):
            valid = holding or (gap == 0 and self.rng.random() < valid_prob)
            if valid:
                beat = beats[index]
                for name in ("sos", "eos", "marker", "desc", "cluster", "soc", "eoc", "erase"):
                    getattr(dut, f"eq_llr_{name}").value = beat[name]
                symbol_word = 0
                sinr_word = 0
                for layer in range(self.layers):
                    pair = beat["symbol"][layer]
                    symbol_word |= ((pair[0] & 0xFFFF) | ((pair[1] & 0xFFFF) << 16)) << (32 * layer)
                    sinr_word |= beat["sinr"][layer] << (16 * layer)
                dut.eq_llr_symbol.value = symbol_word
                dut.eq_llr_sinr.value = sinr_word
            dut.eq_llr_valid.value = int(valid)
            await ReadOnly()
            taken = valid and int(dut.llr_eq_ready.value)
            await RisingEdge(dut.clk)
            holding = valid and not taken
            gap = max(gap - 1, 0)
            if taken:
                index += 1
                gap = spacing - 1
        dut.eq_llr_valid.value = 0

    async def drive_ready(self, ready_prob):
        dut = self.dut
        while True:
            dut.m_axis_llr_tready.value = int(self.rng.random() < ready_prob)
            await RisingEdge(dut.clk)

    async def wait_for(self, count, limit=200000):
        for _ in range(limit):
            if len(self.beats) >= count:
                break
            await RisingEdge(self.dut.clk)
        for _ in range(10):
            await RisingEdge(self.dut.clk)
        assert len(self.beats) == count, f"{len(self.beats)} beats for {count} expected"

    def check(self, stream, check_saturation=True):
        """Compare beats, LLR_SAT pulses and retirements with the model."""
        expected = stream.expected_beats()
        assert len(self.beats) == len(expected)
        for number, (got, want) in enumerate(zip(self.beats, expected)):
            assert got == want, (
                f"beat {number}: got data {got[0]:016x} keep {got[1]:02x} last {got[2]} user {got[3]:08x}, "
                f"expected data {want[0]:016x} keep {want[1]:02x} last {want[2]} user {want[3]:08x}")
        if check_saturation:
            assert self.saturations == stream.saturations, (
                f"{self.saturations} LLR_SAT pulses for {stream.saturations} saturated REs")
        retired = sorted(bank for _, bank in self.retires)
        assert retired == sorted(stream.symbol_banks + stream.marker_banks), "retirements differ"
        retire_cycles = {cycle for cycle, _ in self.retires}
        for cycle in self.done_cycles:
            assert cycle + 1 in retire_cycles, f"no retirement after the last packet at cycle {cycle}"


def seed_of(name):
    return int(os.environ.get("MRX_SEED", "1")) + sum(map(ord, name))


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
@cocotb.test()
async def every_modulation(dut):
    """Every modulation and LLR_SHIFT, bit-exact LLRs and packet format."""
    bench = Bench(dut, seed_of("every_modulation"))
    await bench.start(100000)
    stream = Stream(bench.layers)
    for mod in range(4):
        for shift in (0, 4, 9):
            mods = [mod, (mod + 1) % 4][: bench.layers]
            stream.add_symbol(bench.rng, clusters=3, mods=mods, shift=shift, frame=mod * 7 + 1,
                              user=(mod + shift) % 16, bank=shift & 1, sinr_range=(0, 12))
    cocotb.start_soon(bench.drive_ready(1.0))
    await bench.drive_input(stream.beats)
    await bench.wait_for(len(stream.expected_beats()))
    bench.check(stream)
    assert int(dut.sts_beats.value) == len(bench.beats), "status word 0 is not the beat count"
    assert int(dut.sts_packets.value) == len(stream.packets), "status word 1 is not the packet count"


@cocotb.test()
async def saturation(dut):
    """High SINR and large symbols saturate to +-127 and pulse LLR_SAT."""
    bench = Bench(dut, seed_of("saturation"))
    await bench.start(60000)
    stream = Stream(bench.layers)
    for mod in range(4):
        stream.add_symbol(bench.rng, clusters=2, mods=[mod] * bench.layers, shift=12, symbol_scale=3.0,
                          sinr_range=(10, 16))
    cocotb.start_soon(bench.drive_ready(1.0))
    await bench.drive_input(stream.beats)
    await bench.wait_for(len(stream.expected_beats()))
    bench.check(stream)
    assert stream.saturations > 0
    data = [beat[0] for beat in bench.beats]
    assert any(((word >> (8 * lane)) & 0xFF) in (0x7F, 0x81) for word in data for lane in range(8))
    assert all(((word >> (8 * lane)) & 0xFF) != 0x80 for word in data for lane in range(8)), "-128 produced"


@cocotb.test()
async def erasure_and_markers(dut):
    """Erased clusters give zero LLRs with ERASE set, markers retire on arrival."""
    bench = Bench(dut, seed_of("erasure_and_markers"))
    await bench.start(60000)
    stream = Stream(bench.layers)
    rng = bench.rng
    stream.add_marker(bank=1)
    stream.add_symbol(rng, clusters=4, mods=[2] * bench.layers, shift=5, bank=0, erase=())
    stream.add_marker(bank=0, kind=mrx_desc.KIND_PREAMBLE)
    stream.add_symbol(rng, clusters=4, mods=[3] * bench.layers, shift=5, bank=1, erase=())
    # Erase every cluster of the next symbol and one of the last
    stream.add_symbol(rng, clusters=3, mods=[1] * bench.layers, shift=7, bank=1, sizes=[5, 9, 3],
                      erase=set(range(512)))
    stream.add_marker(bank=1)
    last_start = len(stream.beats)
    stream.add_symbol(rng, clusters=3, mods=[0] * bench.layers, shift=3, bank=0, sizes=[4, 4, 4],
                      erase_positions=(1,))
    middle = stream.beats[last_start + 4]["cluster"]
    cocotb.start_soon(bench.drive_ready(0.6))
    await bench.drive_input(stream.beats, valid_prob=0.7)
    await bench.wait_for(len(stream.expected_beats()))
    bench.check(stream)
    erased = [beat for beat in bench.beats if (beat[3] >> 31) & 1]
    assert erased and all(beat[0] == 0 for beat in erased)
    assert any(((beat[3] >> 16) & 0x1FF) == middle for beat in erased)


@cocotb.test()
async def backpressure(dut):
    """Random input valid and a 20% ready sink keep every beat and the payload stable."""
    bench = Bench(dut, seed_of("backpressure"))
    await bench.start(150000)
    stream = Stream(bench.layers)
    for number in range(8):
        mods = [int(m) for m in bench.rng.integers(0, 4, bench.layers)]
        stream.add_symbol(bench.rng, clusters=3, mods=mods, shift=int(bench.rng.integers(0, 10)),
                          bank=number & 1)
        if number % 3 == 0:
            stream.add_marker(bank=number & 1)
    cocotb.start_soon(bench.drive_ready(0.2))
    await bench.drive_input(stream.beats, valid_prob=0.8)
    await bench.wait_for(len(stream.expected_beats()))
    bench.check(stream)


class ReadLog:
    """Cluster RAM reads at the wrapper port and entries landed behind the demapper."""

    def __init__(self, dut):
        self.dut = dut
        self.reads = []
        self.pushes = 0
        self.credit_stalls = 0

    async def run(self):
        dut = self.dut
        ram = dut.u_cluster_ram
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if not int(dut.rst_n.value):
                continue
            if int(ram.rd_enable.value):
                self.reads.append(int(ram.rd_addr.value))
            # A landed entry either goes into the entry FIFO or, when the FIFO
            # is empty, straight to the packer in the same cycle
            if int(dut.demap_valid.value):
                self.pushes += 1
                if not int(dut.u_entry_fifo.s_valid.value):
                    assert int(dut.entry_ready.value) and not int(dut.entry_fifo_valid.value), (
                        "a landed entry was neither queued nor packed"
                    )
            # a full cluster waits on credits while reads are still in flight
            if (int(dut.half_full_reg.value) and not int(dut.credit_ok.value)
                    and int(dut.inflight_reg.value)):
                self.credit_stalls += 1


def expected_reads(stream):
    """Read addresses in issue order: each cluster alternates halves, layers in turn."""
    addresses = []
    half = 0
    sizes = []
    for beat in stream.beats:
        if beat["marker"]:
            continue
        if beat["soc"]:
            sizes.append(0)
        sizes[-1] += 1
    for size in sizes:
        for _ in range(stream.layers):
            addresses += [half * 32 + index for index in range(size)]
        half ^= 1
    return addresses


@cocotb.test()
async def issued_reads_complete(dut):
    """Bursts of sink backpressure stop new reads only: every issued read lands once, in order."""
    bench = Bench(dut, seed_of("issued_reads_complete"))
    await bench.start(200000)
    log = ReadLog(dut)
    cocotb.start_soon(log.run())
    stream = Stream(bench.layers)
    for number in range(10):
        mods = [int(m) for m in bench.rng.integers(0, 4, bench.layers)]
        stream.add_symbol(bench.rng, clusters=4, mods=mods, shift=int(bench.rng.integers(0, 10)),
                          bank=number & 1, sizes=bench.rng.integers(1, 33, 4))

    async def bursty_ready():
        while True:
            level = float(bench.rng.choice([0.0, 0.1, 0.5, 1.0]))
            for _ in range(int(bench.rng.integers(5, 120))):
                dut.m_axis_llr_tready.value = int(bench.rng.random() < level)
                await RisingEdge(dut.clk)

    cocotb.start_soon(bursty_ready())
    await bench.drive_input(stream.beats)
    await bench.wait_for(len(stream.expected_beats()))
    bench.check(stream)
    want = expected_reads(stream)
    assert len(log.reads) == len(want), f"{len(log.reads)} reads issued for {len(want)} RE layers"
    assert log.reads == want, "read addresses differ from the issue order"
    assert log.pushes == len(want), f"{log.pushes} entries landed for {len(want)} reads issued"
    assert log.credit_stalls > 0, "backpressure never reached the reader"


@cocotb.test()
async def full_rate(dut):
    """256-QAM on every layer with one RE per two clocks fills the port at L/2 beats per clock."""
    bench = Bench(dut, seed_of("full_rate"))
    await bench.start(40000)
    stream = Stream(bench.layers)
    for _ in range(4):
        stream.add_symbol(bench.rng, clusters=8, mods=[3] * bench.layers, shift=4, sizes=[32] * 8)
    cocotb.start_soon(bench.drive_ready(1.0))
    start = bench.cycle
    await bench.drive_input(stream.beats, spacing=2)
    expected = stream.expected_beats()
    await bench.wait_for(len(expected))
    bench.check(stream)
    res = sum(1 for beat in stream.beats if not beat["marker"])
    rate = len(expected) / (bench.done_cycles[-1] - start)
    dut._log.info("%d beats for %d REs in %d clocks: %.3f beats per clock",
                  len(expected), res, bench.done_cycles[-1] - start, rate)
    assert rate >= 0.95 * bench.layers / 2


@cocotb.test()
async def reset_under_traffic(dut):
    """Reset in mid-stream, then a new stream whose first beat is offered in the first cycle."""
    bench = Bench(dut, seed_of("reset_under_traffic"))
    await bench.start(60000)
    first = Stream(bench.layers)
    for _ in range(3):
        first.add_symbol(bench.rng, clusters=3, mods=[2] * bench.layers, shift=4)
    ready_task = cocotb.start_soon(bench.drive_ready(0.5))
    input_task = cocotb.start_soon(bench.drive_input(first.beats))
    for _ in range(70):
        await RisingEdge(dut.clk)
    input_task.cancel()
    ready_task.cancel()
    dut.rst_n.value = 0
    dut.eq_llr_valid.value = 0
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.m_axis_llr_tvalid.value) == 0 and int(dut.llr_eq_ready.value) == 0
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    second = Stream(bench.layers)
    for _ in range(3):
        second.add_symbol(bench.rng, clusters=3, mods=[1] * bench.layers, shift=6)
    dut.rst_n.value = 1
    bench.beats.clear()
    bench.retires.clear()
    bench.done_cycles.clear()
    bench.saturations = 0
    cocotb.start_soon(bench.drive_ready(0.7))
    await bench.drive_input(second.beats)
    await bench.wait_for(len(second.expected_beats()))
    bench.check(second)


async def gate_samples(dut, count):
    """gate_en over the next count cycles."""
    samples = []
    for _ in range(count):
        await RisingEdge(dut.clk)
        await ReadOnly()
        samples.append(int(dut.gate_en.value))
    await RisingEdge(dut.clk)
    return samples


@cocotb.test()
async def idle_mid_cluster(dut):
    """mrx_eq stops in the middle of a cluster while the sink is stalled, so the
    reader is left behind the writer. The sink then takes again and the unit
    drains what it holds and closes its gate with the cluster still open. The
    rest of the cluster arrives at a closed gate and every LLR matches the model."""
    bench = Bench(dut, seed_of("idle_mid_cluster"))
    await bench.start(40000)
    stream = Stream(bench.layers)
    stream.add_symbol(bench.rng, clusters=2, mods=[3] * bench.layers, shift=4, sizes=[32, 20])
    stream.add_symbol(bench.rng, clusters=1, mods=[1] * bench.layers, shift=2, sizes=[7])
    split = 24

    dut.m_axis_llr_tready.value = 0
    await bench.drive_input(stream.beats[:split])
    stalled = await gate_samples(dut, 100)
    if bench.layers > 1:
        assert all(stalled), "gate closed while the unit held REs for a stalled sink"
    else:
        # One layer waits for the whole cluster, so nothing is read yet
        assert stalled[-1] == 0, "gate open with nothing to read"

    dut.m_axis_llr_tready.value = 1
    drained = await gate_samples(dut, 300)
    assert drained[-1] == 0, "gate still open with the first REs of a cluster drained"
    if bench.layers > 1:
        assert len(bench.beats) > 0, "nothing left the port before the cluster ended"

    await bench.drive_input(stream.beats[split:])
    await bench.wait_for(len(stream.expected_beats()))
    bench.check(stream)


# ----------------------------------------------------------------------------
# pytest entry points
# ----------------------------------------------------------------------------
def _run(build, parameters):
    sys.path.insert(0, str(HERE.parents[1] / "lib"))
    import mrx_runner

    sources = ["rtl/common/mrx_clock_gate.v", "rtl/common/mrx_clock_gate_hold.v", "rtl/common/mrx_fifo.v", "rtl/common/mrx_ram_1r1w.v",
               "rtl/common/mrx_ram_1r1w_macro.v"]
    sources += [str(path) for path in mrx_runner.filelist("llr/llr.f")]
    mrx_runner.run(
        toplevel="mrx_llr",
        sources=sources,
        test_module=sys.modules[__name__],
        build_name=f"llr_{build}",
        parameters={"NUM_LAYER": parameters["NUM_LAYER"]},
        checkers=["dv/sva/mrx_llr_checker.sv"],
        extra_env={f"MRX_{name}": str(value) for name, value in parameters.items()},
    )


def test_llr_large():
    import mrx_runner

    _run("large", mrx_runner.LARGE)


def test_llr_small():
    import mrx_runner

    _run("small", mrx_runner.SMALL)
