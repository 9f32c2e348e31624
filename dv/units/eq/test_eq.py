# ============================================================================
# test_eq.py : mrx_eq against its bit-true and float models
# ============================================================================

import os
import sys
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import ReadOnly, RisingEdge

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[1] / "lib"))
import mrx_bench  # noqa: E402
import mrx_desc  # noqa: E402
import model_eq  # noqa: E402

EVT_RANK = 12
READ_LATENCY = 3
EVM_LIMIT_DB = -40.0
SINR_TOLERANCE_DB = 0.1
SINR_CEILING_DB = 40.0
REPORT_SINR = 1
DESC_QUEUE = 8


# ----------------------------------------------------------------------------
# Stimulus
# ----------------------------------------------------------------------------
def qam_levels(bits_per_axis):
    levels = np.arange(-(2**bits_per_axis) + 1, 2**bits_per_axis, 2)
    return levels / np.sqrt(2 * (4**bits_per_axis - 1) / 3)


def complex_to_int(values, scale=1.0):
    return np.stack([np.round(values.real * scale), np.round(values.imag * scale)], axis=-1).astype(np.int64)


def pack_complex(pair):
    return (int(pair[0]) & 0xFFFF) | ((int(pair[1]) & 0xFFFF) << 16)


class Stream:
    """Beats for mrx_ffit, phasors for mrx_ls and the RE buffer contents."""

    def __init__(self, ants, layers):
        self.ants = ants
        self.layers = layers
        self.beats = []
        self.phasors = []
        self.res = []
        self.symbols = 0

    def add_marker(self, kind=mrx_desc.KIND_DATA, drop=1, needs_cpe=False, angle=0.0):
        desc = mrx_desc.pack(SYMBOL=self.symbols % 256, KIND=kind, DROP=drop, ANT_MASK=(1 << self.ants) - 1)
        self.symbols += 1
        self.beats.append(dict(sos=1, eos=1, marker=1, desc=desc, cluster=0, soc=0, eoc=0, erase=0, re=None))
        if needs_cpe:
            self.phasors.append(phasor_of(angle))

    def add_symbol(self, rng, clusters, res_per_cluster, scale, noise, floor, angle=0.0, mask=None,
                   rank_one=False, erase=(), tx_noise=0.0, bits_per_axis=4, absent_fill=True,
                   exact_rank=True, absent_layers=()):
        mask = (1 << self.ants) - 1 if mask is None else mask
        desc = mrx_desc.pack(SYMBOL=self.symbols % 256, KIND=mrx_desc.KIND_DATA, ANT_MASK=mask,
                             NOISE_FLOOR=floor, MOD0=bits_per_axis - 1)
        self.symbols += 1
        self.phasors.append(phasor_of(angle))
        levels = qam_levels(bits_per_axis)
        count = clusters * res_per_cluster
        for index in range(count):
            channel = (rng.standard_normal((self.ants, self.layers))
                       + 1j * rng.standard_normal((self.ants, self.layers))) * scale / np.sqrt(2)
            if rank_one:
                channel[:, 1:] = channel[:, :1] * (0.6 - 0.3j)
            for layer in absent_layers:
                channel[:, layer] = 0
            tx = rng.choice(levels, self.layers) + 1j * rng.choice(levels, self.layers)
            received = channel @ tx
            received += (rng.standard_normal(self.ants) + 1j * rng.standard_normal(self.ants)) * tx_noise
            received *= np.exp(1j * angle)
            h_int = complex_to_int(channel)
            if rank_one and exact_rank:
                # Keep the rank exact after rounding: column 1 = column 0 * (1 - j)
                h_int[:, 1, 0] = h_int[:, 0, 0] + h_int[:, 0, 1]
                h_int[:, 1, 1] = h_int[:, 0, 1] - h_int[:, 0, 0]
            y_int = complex_to_int(received)
            for ant in range(self.ants):
                if not (mask >> ant) & 1 and absent_fill:
                    # Absent antennas carry junk that must be ignored
                    y_int[ant] = rng.integers(-30000, 30000, 2)
                    h_int[ant] = rng.integers(-30000, 30000, (self.layers, 2))
            h_int = np.clip(h_int, -32768, 32767)
            y_int = np.clip(y_int, -32768, 32767)
            cluster = index // res_per_cluster
            position = index % res_per_cluster
            re = dict(h=h_int, y=y_int, noise=noise, floor=floor, phasor=self.phasors[-1], mask=mask, tx=tx)
            self.res.append(re)
            self.beats.append(dict(
                sos=int(index == 0), eos=int(index == count - 1), marker=0,
                desc=desc if index == 0 else 0, cluster=cluster,
                soc=int(position == 0), eoc=int(position == res_per_cluster - 1),
                erase=int(cluster in erase), re=re))

    def expected(self):
        """Model outputs for every RE, in stream order."""
        if not self.res:
            return [], [], [], []
        h = np.stack([re["h"] for re in self.res])
        y = np.stack([re["y"] for re in self.res])
        noise = np.array([re["noise"] for re in self.res])
        floor = np.array([re["floor"] for re in self.res])
        phasor = np.array([[unpack16(re["phasor"] & 0xFFFF), unpack16(re["phasor"] >> 16)] for re in self.res])
        mask = np.array([re["mask"] for re in self.res])
        symbol, sinr, rank = model_eq.equalize(h, y, noise, floor, phasor, mask)
        x_float, sinr_float = model_eq.equalize_float(h, y, noise, floor, phasor, mask)
        return symbol, sinr, rank, (x_float, sinr_float)


def unpack16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


def phasor_of(angle):
    return pack_complex((np.clip(np.round(16384 * np.cos(-angle)), -32768, 32767),
                         np.clip(np.round(16384 * np.sin(-angle)), -32768, 32767)))


# ----------------------------------------------------------------------------
# Port models
# ----------------------------------------------------------------------------
class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.ants = int(os.environ["MRX_NUM_ANT"])
        self.layers = int(os.environ["MRX_NUM_LAYER"])
        self.rng = np.random.default_rng(seed)
        self.memory = {}
        self.received = []
        self.rank_events = 0
        self.read_cycles = []
        self.read_addresses = []
        self.cycle = 0
        self.capacity = 8 << int(os.environ["MRX_FFT_LOG2_MAX"])

    async def start(self, cycles):
        idle = dict(scan_enable=0, cfg_rank_log2=0, cfg_rank_own=0, ffit_eq_valid=0, ls_eq_cpe_valid=0, llr_eq_ready=0)
        await mrx_bench.start(self.dut, cycles, idle=idle)
        cocotb.start_soon(self.rebuf())
        cocotb.start_soon(self.monitor())

    async def reset(self, cycles=4):
        dut = self.dut
        dut.rst_n.value = 0
        dut.scan_enable.value = 0
        dut.cfg_rank_log2.value = 0
        dut.cfg_rank_own.value = 0
        dut.ffit_eq_valid.value = 0
        dut.ls_eq_cpe_valid.value = 0
        dut.llr_eq_ready.value = 0
        for _ in range(cycles):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1

    def load(self, stream, start=0):
        for offset, re in enumerate(stream.res):
            word = 0
            for ant in range(self.ants):
                word |= pack_complex(re["y"][ant]) << (32 * ant)
            self.memory[(start + offset) % self.capacity] = word

    async def rebuf(self):
        dut = self.dut
        pending = {}
        last_read = -10
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            if self.cycle in pending:
                dut.map_rebuf_rd_data.value = pending.pop(self.cycle)
            else:
                dut.map_rebuf_rd_data.value = int(self.rng.integers(0, 1 << 62)) % (1 << (32 * self.ants))
            await ReadOnly()
            if int(dut.rst_n.value) and int(dut.eq_rebuf_rd_en.value):
                assert self.cycle - last_read >= 2, "RE buffer read on consecutive clocks"
                last_read = self.cycle
                address = int(dut.eq_rebuf_rd_addr.value)
                assert address in self.memory, f"read of unwritten RE address {address}"
                pending[self.cycle + READ_LATENCY] = self.memory[address]
                self.read_cycles.append(self.cycle)
                self.read_addresses.append(address)

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if not int(dut.rst_n.value):
                continue
            if (int(dut.events.value) >> EVT_RANK) & 1:
                self.rank_events += 1
            if int(dut.eq_llr_valid.value) and int(dut.llr_eq_ready.value):
                beat = dict(
                    sos=int(dut.eq_llr_sos.value), eos=int(dut.eq_llr_eos.value),
                    marker=int(dut.eq_llr_marker.value), cluster=int(dut.eq_llr_cluster.value),
                    soc=int(dut.eq_llr_soc.value), eoc=int(dut.eq_llr_eoc.value),
                    erase=int(dut.eq_llr_erase.value), symbol=int(dut.eq_llr_symbol.value),
                    sinr=int(dut.eq_llr_sinr.value))
                beat["desc"] = int(dut.eq_llr_desc.value) if beat["sos"] else 0
                self.received.append(beat)

    async def drive_ffit(self, beats, valid_prob=1.0):
        dut = self.dut
        index = 0
        holding = False
        while index < len(beats):
            valid = holding or self.rng.random() < valid_prob
            if valid:
                beat = beats[index]
                dut.ffit_eq_sos.value = beat["sos"]
                dut.ffit_eq_eos.value = beat["eos"]
                dut.ffit_eq_marker.value = beat["marker"]
                dut.ffit_eq_desc.value = beat["desc"]
                dut.ffit_eq_cluster.value = beat["cluster"]
                dut.ffit_eq_soc.value = beat["soc"]
                dut.ffit_eq_eoc.value = beat["eoc"]
                dut.ffit_eq_sc.value = 0
                dut.ffit_eq_erase.value = beat["erase"]
                h_word = 0
                noise = 0
                if beat["re"] is not None:
                    re = beat["re"]
                    for ant in range(self.ants):
                        for layer in range(self.layers):
                            h_word |= pack_complex(re["h"][ant, layer]) << (32 * (ant * self.layers + layer))
                    noise = re["noise"]
                dut.ffit_eq_h.value = h_word
                dut.ffit_eq_noise.value = noise
            dut.ffit_eq_valid.value = int(valid)
            await ReadOnly()
            taken = valid and int(dut.eq_ffit_ready.value)
            await RisingEdge(dut.clk)
            holding = valid and not taken
            if taken:
                index += 1
        dut.ffit_eq_valid.value = 0

    async def drive_cpe(self, phasors, valid_prob=1.0, delay=0):
        dut = self.dut
        for _ in range(delay):
            await RisingEdge(dut.clk)
        index = 0
        holding = False
        while index < len(phasors):
            valid = holding or self.rng.random() < valid_prob
            dut.ls_eq_cpe_valid.value = int(valid)
            dut.ls_eq_cpe_phasor.value = phasors[index]
            dut.ls_eq_cpe_angle.value = 0
            await ReadOnly()
            taken = valid and int(dut.eq_ls_cpe_ready.value)
            await RisingEdge(dut.clk)
            holding = valid and not taken
            if taken:
                index += 1
        dut.ls_eq_cpe_valid.value = 0

    async def drive_ready(self, ready_prob):
        dut = self.dut
        while True:
            dut.llr_eq_ready.value = int(self.rng.random() < ready_prob)
            await RisingEdge(dut.clk)

    async def drive_ready_bursts(self):
        """Stalls of 20 to 80 clocks between runs of random ready."""
        dut = self.dut
        while True:
            dut.llr_eq_ready.value = 0
            for _ in range(int(self.rng.integers(20, 81))):
                await RisingEdge(dut.clk)
            probability = float(self.rng.choice([0.1, 0.5, 1.0]))
            for _ in range(int(self.rng.integers(10, 61))):
                dut.llr_eq_ready.value = int(self.rng.random() < probability)
                await RisingEdge(dut.clk)

    async def wait_for(self, count, limit=200000):
        for _ in range(limit):
            if len(self.received) >= count:
                return
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"{len(self.received)} of {count} beats arrived")

    def check(self, stream, received=None):
        """Compare every beat in order; return RTL symbols and model references."""
        received = self.received if received is None else received
        assert len(received) == len(stream.beats), f"{len(received)} beats for {len(stream.beats)} sent"
        symbol, sinr, rank, floats = stream.expected()
        re_index = 0
        got_symbols = []
        got_sinr = []
        for number, (sent, got) in enumerate(zip(stream.beats, received)):
            for name in ("sos", "eos", "marker", "soc", "eoc", "erase"):
                assert got[name] == sent[name], f"beat {number}: {name} {got[name]} expected {sent[name]}"
            if sent["sos"]:
                assert got["desc"] == sent["desc"], f"beat {number}: descriptor differs"
            if sent["marker"]:
                continue
            assert got["cluster"] == sent["cluster"], f"beat {number}: cluster differs"
            for layer in range(self.layers):
                word = (got["symbol"] >> (32 * layer)) & 0xFFFFFFFF
                pair = (unpack16(word), unpack16(word >> 16))
                expected_pair = tuple(int(v) for v in symbol[re_index, layer])
                assert pair == expected_pair, (
                    f"RE {re_index} layer {layer}: symbol {pair} expected {expected_pair}")
                word_sinr = (got["sinr"] >> (16 * layer)) & 0xFFFF
                assert word_sinr == int(sinr[re_index, layer]), (
                    f"RE {re_index} layer {layer}: SINR word {word_sinr:#x} expected {int(sinr[re_index, layer]):#x}")
            got_symbols.append([(got["symbol"] >> (32 * l)) & 0xFFFFFFFF for l in range(self.layers)])
            got_sinr.append([(got["sinr"] >> (16 * l)) & 0xFFFF for l in range(self.layers)])
            re_index += 1
        words = np.array(got_symbols, dtype=np.int64).reshape(-1, self.layers)
        values = np.vectorize(unpack16)(words & 0xFFFF) + 1j * np.vectorize(unpack16)(words >> 16)
        return values / 4096.0, np.array(got_sinr, dtype=np.int64).reshape(-1, self.layers), rank, floats


def seed_of(name):
    return int(os.environ.get("MRX_SEED", "1")) + sum(map(ord, name))


def evm_db(estimate, reference):
    return 10 * np.log10(np.mean(np.abs(estimate - reference) ** 2) / np.mean(np.abs(reference) ** 2))


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
@cocotb.test()
async def noiseless_evm(dut):
    """Noiseless 256-QAM with CPE and a masked antenna, bit-exact and EVM against float."""
    bench = Bench(dut, seed_of("noiseless_evm"))
    await bench.start(60000)
    stream = Stream(bench.ants, bench.layers)
    rng = bench.rng
    for number in range(8):
        mask = (1 << bench.ants) - 1 if number % 4 else ((1 << bench.ants) - 1) & ~2
        stream.add_symbol(rng, clusters=4, res_per_cluster=24, scale=2.0**11 * (1 + number % 3),
                          noise=0, floor=16, angle=rng.uniform(-np.pi, np.pi), mask=mask)
    bench.load(stream)
    cocotb.start_soon(bench.drive_ready(1.0))
    cocotb.start_soon(bench.drive_cpe(stream.phasors))
    await bench.drive_ffit(stream.beats)
    await bench.wait_for(len(stream.beats))
    values, _, _, (x_float, _) = bench.check(stream)
    tx = np.stack([re["tx"] for re in stream.res])
    evm_float = evm_db(values, x_float)
    evm_tx = evm_db(values, tx)
    dut._log.info("noiseless EVM against float %.1f dB, against sent symbols %.1f dB", evm_float, evm_tx)
    assert evm_float <= EVM_LIMIT_DB
    assert evm_tx <= EVM_LIMIT_DB
    assert int(dut.eq_rebuf_rd_ptr.value) == len(stream.res)


@cocotb.test()
async def sinr_against_float(dut):
    """Noisy REs over a range of SNR, SINR within the stated bound of the float model."""
    bench = Bench(dut, seed_of("sinr_against_float"))
    await bench.start(60000)
    stream = Stream(bench.ants, bench.layers)
    rng = bench.rng
    scale = 2.0**11
    for number, snr_db in enumerate([0, 5, 10, 15, 20, 25, 30, 35]):
        noise_power = int(scale**2 / 10 ** (snr_db / 10))
        stream.add_symbol(rng, clusters=3, res_per_cluster=16, scale=scale, noise=noise_power,
                          floor=noise_power // 4, angle=rng.uniform(-np.pi, np.pi),
                          tx_noise=np.sqrt(noise_power / 2))
    bench.load(stream)
    cocotb.start_soon(bench.drive_ready(1.0))
    cocotb.start_soon(bench.drive_cpe(stream.phasors))
    await bench.drive_ffit(stream.beats)
    await bench.wait_for(len(stream.beats))
    values, sinr_words, _, (x_float, sinr_float) = bench.check(stream)
    sinr_rtl = model_eq.sinr_value(sinr_words)
    in_range = (sinr_float > 0.05) & (10 * np.log10(np.maximum(sinr_float, 1e-9)) < SINR_CEILING_DB)
    error_db = np.abs(10 * np.log10(sinr_rtl[in_range] / sinr_float[in_range]))
    dut._log.info("SINR error against float: largest %.4f dB over %d values", error_db.max(), in_range.sum())
    assert in_range.sum() > 0.8 * sinr_float.size
    assert error_db.max() <= SINR_TOLERANCE_DB
    evm = evm_db(values, x_float)
    dut._log.info("EVM against float with noise %.1f dB", evm)
    assert evm <= EVM_LIMIT_DB


@cocotb.test()
async def rank_deficient(dut):
    """Rank-one channels at the minimum floor, exact or after rounding, give
    zero SINR and a RANK event per RE."""
    bench = Bench(dut, seed_of("rank_deficient"))
    await bench.start(40000)
    stream = Stream(bench.ants, bench.layers)
    rng = bench.rng
    rank_one = bench.layers == 2
    # A zero channel is rank-deficient in either build, a rank-one channel only with two layers
    stream.add_symbol(rng, clusters=1, res_per_cluster=8, scale=0.0, noise=0, floor=0)
    if rank_one:
        for floor in (0, 1):
            stream.add_symbol(rng, clusters=2, res_per_cluster=16, scale=2.0**11, noise=0, floor=floor,
                              rank_one=True)
    forced = len(stream.res)
    # A larger floor keeps the determinant in range, and the SINR stays that of the float model
    stream.add_symbol(rng, clusters=1, res_per_cluster=16, scale=2.0**11, noise=0, floor=1 << 16,
                      rank_one=rank_one)
    rounded = len(stream.res)
    if rank_one:
        # Rank one before rounding to integers, so D stays above zero at the smallest floor
        stream.add_symbol(rng, clusters=2, res_per_cluster=16, scale=2.0**11, noise=0, floor=1,
                          rank_one=True, exact_rank=False)
    bench.load(stream)
    cocotb.start_soon(bench.drive_ready(1.0))
    cocotb.start_soon(bench.drive_cpe(stream.phasors))
    await bench.drive_ffit(stream.beats)
    await bench.wait_for(len(stream.beats))
    await RisingEdge(dut.clk)
    _, sinr_words, rank, (_, sinr_float) = bench.check(stream)
    assert np.all(sinr_words[:forced] == 0), "rank-deficient REs must have zero SINR"
    assert rank[:forced].all()
    assert bench.rank_events == int(rank.sum()), f"{bench.rank_events} RANK events for {int(rank.sum())} REs"
    tail = model_eq.sinr_value(sinr_words[forced:rounded])
    assert np.all(tail <= sinr_float[forced:rounded] * 1.03 + 1e-3), "SINR above the float model"
    # Truncated minors leave these REs imprecise, so the threshold of
    # g(0) g(1) 2^-10 takes them as rank-deficient
    near = model_eq.sinr_value(sinr_words[rounded:])
    if rank_one:
        assert rank[rounded:].all(), "near-singular REs not taken as rank-deficient"
        assert np.all(sinr_words[rounded:] == 0)
    if near.size:
        dut._log.info("near-singular REs: largest SINR %.2f, float %.2f", near.max(), sinr_float[rounded:].max())
        assert near.max() < 16.0, "near-singular channel reported a confident SINR"
    if rank_one:
        assert np.all(tail < 8.0), "rank-one channel reported a confident SINR"


@cocotb.test()
async def rank_event_bypass(dut):
    """Rank-deficient REs spaced out so that each leaves the pipeline straight
    into a ready mrx_llr and the unit goes idle behind it. RANK pulses once per
    rank-deficient RE of the model, for one clock each, and stays low over the
    idle clocks that follow."""
    bench = Bench(dut, seed_of("rank_event_bypass"))
    await bench.start(40000)
    stream = Stream(bench.ants, bench.layers)
    rng = bench.rng
    stream.add_symbol(rng, clusters=2, res_per_cluster=6, scale=0.0, noise=0, floor=0)
    stream.add_symbol(rng, clusters=1, res_per_cluster=8, scale=2.0**11, noise=0, floor=16)
    if bench.layers == 2:
        stream.add_symbol(rng, clusters=1, res_per_cluster=8, scale=2.0**11, noise=0, floor=0, rank_one=True)
    bench.load(stream)

    high_cycles = 0
    pulses = 0
    bypassed = 0

    async def watch():
        nonlocal high_cycles, pulses, bypassed
        previous = 0
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            level = (int(dut.events.value) >> EVT_RANK) & 1
            high_cycles += level
            pulses += int(level and not previous)
            previous = level
            if (int(dut.eq_llr_valid.value) and int(dut.llr_eq_ready.value) and not int(dut.eq_llr_marker.value)
                    and not int(dut.u_out_fifo.m_valid.value)):
                bypassed += 1

    cocotb.start_soon(watch())
    cocotb.start_soon(bench.drive_ready(1.0))
    cocotb.start_soon(bench.drive_cpe(stream.phasors))
    await bench.drive_ffit(stream.beats, valid_prob=0.02)
    await bench.wait_for(len(stream.beats))
    for _ in range(5000):
        await RisingEdge(dut.clk)

    _, _, rank, _ = bench.check(stream)
    expected = int(rank.sum())
    dut._log.info("%d rank-deficient REs, %d bypassed the FIFO, RANK high %d clocks in %d pulses",
                  expected, bypassed, high_cycles, pulses)
    assert expected >= 12 and bypassed == len(stream.res)
    assert pulses == expected, f"{pulses} RANK pulses for {expected} rank-deficient REs"
    assert high_cycles == expected, f"RANK high for {high_cycles} clocks for {expected} rank-deficient REs"


@cocotb.test()
async def absent_layer(dut):
    """A layer with a zero channel leaves the other to the one-layer terms,
    as for a one-layer frame in the two-layer build."""
    bench = Bench(dut, seed_of("absent_layer"))
    await bench.start(40000)
    if bench.layers < 2:
        return
    stream = Stream(bench.ants, bench.layers)
    rng = bench.rng
    for absent in ((1,), (0,), (1,), (0, 1)):
        for floor, noise in ((1, 0), (1, 40000), (300, 0)):
            stream.add_symbol(rng, clusters=1, res_per_cluster=12, scale=2.0**12, noise=noise, floor=floor,
                              angle=rng.uniform(-np.pi, np.pi), absent_layers=absent,
                              tx_noise=np.sqrt(noise / 2))
    bench.load(stream)
    cocotb.start_soon(bench.drive_ready(1.0))
    cocotb.start_soon(bench.drive_cpe(stream.phasors))
    await bench.drive_ffit(stream.beats)
    await bench.wait_for(len(stream.beats))
    values, sinr_words, rank, _ = bench.check(stream)

    # The present layer against the one-layer equalizer of the same RE
    h = np.stack([re["h"] for re in stream.res])
    y = np.stack([re["y"] for re in stream.res])
    noise = np.array([re["noise"] for re in stream.res])
    floor = np.array([re["floor"] for re in stream.res])
    phasor = np.array([[unpack16(re["phasor"] & 0xFFFF), unpack16(re["phasor"] >> 16)] for re in stream.res])
    for layer in range(2):
        present = np.any(h[:, :, layer, :] != 0, axis=(1, 2))
        single, single_sinr, _ = model_eq.equalize(h[:, :, layer : layer + 1], y, noise, floor, phasor)
        got = np.round(values[:, layer] * 4096)
        expected = single[:, 0, 0] + 1j * single[:, 0, 1]
        assert np.array_equal(got[present], expected[present]), f"layer {layer}: symbols differ from one layer"
        assert np.array_equal(sinr_words[present, layer], single_sinr[present, 0]), f"layer {layer}: SINR differs"
        assert np.all(sinr_words[~present, layer] == 0), f"absent layer {layer} has a SINR"
    assert present.any() and not present.all()
    assert bench.rank_events == int(rank.sum())


@cocotb.test()
async def cpe_wait_and_markers(dut):
    """Late CPE holds the symbol, markers pass in order, and CPE rotation is applied."""
    bench = Bench(dut, seed_of("cpe_wait_and_markers"))
    await bench.start(40000)
    stream = Stream(bench.ants, bench.layers)
    rng = bench.rng
    stream.add_marker(kind=mrx_desc.KIND_PREAMBLE, drop=0)
    stream.add_symbol(rng, clusters=2, res_per_cluster=12, scale=2.0**12, noise=0, floor=64, angle=1.0)
    stream.add_marker(drop=1)
    stream.add_marker(drop=0, needs_cpe=True, angle=2.0)
    stream.add_symbol(rng, clusters=3, res_per_cluster=8, scale=2.0**12, noise=0, floor=64, angle=-2.5,
                      erase=(1,))
    stream.add_marker(drop=1)
    bench.load(stream)
    cocotb.start_soon(bench.drive_ready(1.0))
    cocotb.start_soon(bench.drive_ffit(stream.beats))
    for _ in range(200):
        await RisingEdge(dut.clk)
    # Only the preamble marker can pass before the first CPE
    assert len(bench.received) == 1 and bench.received[0]["marker"] == 1
    assert int(dut.eq_rebuf_rd_en.value) == 0
    cocotb.start_soon(bench.drive_cpe(stream.phasors, valid_prob=0.3))
    await bench.wait_for(len(stream.beats))
    values, _, _, (x_float, _) = bench.check(stream)
    tx = np.stack([re["tx"] for re in stream.res])
    assert evm_db(values, tx) <= EVM_LIMIT_DB, "CPE rotation not applied"


@cocotb.test()
async def backpressure(dut):
    """Random ffit valid and a 20% ready sink, every beat bit-exact and in order."""
    bench = Bench(dut, seed_of("backpressure"))
    await bench.start(80000)
    stream = Stream(bench.ants, bench.layers)
    rng = bench.rng
    for number in range(6):
        stream.add_symbol(rng, clusters=2, res_per_cluster=20, scale=2.0**10, noise=int(rng.integers(0, 5000)),
                          floor=100, angle=rng.uniform(-np.pi, np.pi), tx_noise=10.0)
        if number % 2:
            stream.add_marker(drop=1)
    bench.load(stream)
    cocotb.start_soon(bench.drive_ready(0.2))
    cocotb.start_soon(bench.drive_cpe(stream.phasors, valid_prob=0.5))
    await bench.drive_ffit(stream.beats, valid_prob=0.6)
    await bench.wait_for(len(stream.beats))
    bench.check(stream)


@cocotb.test()
async def full_rate(dut):
    """With the sink always ready one RE is taken every two clocks."""
    bench = Bench(dut, seed_of("full_rate"))
    await bench.start(40000)
    stream = Stream(bench.ants, bench.layers)
    stream.add_symbol(bench.rng, clusters=8, res_per_cluster=32, scale=2.0**11, noise=0, floor=16)
    bench.load(stream)
    cocotb.start_soon(bench.drive_ready(1.0))
    cocotb.start_soon(bench.drive_cpe(stream.phasors))
    await bench.drive_ffit(stream.beats)
    await bench.wait_for(len(stream.beats))
    bench.check(stream)
    # The RE count is taken as the RE leaves the pipeline, a clock before the
    # output register presents it, so it is complete one clock after the take
    await RisingEdge(dut.clk)
    assert int(dut.sts_res.value) == len(stream.res), "status word 0 is not the RE count"
    span = bench.read_cycles[-1] - bench.read_cycles[0]
    dut._log.info("%d REs read over %d clocks", len(bench.read_cycles), span)
    assert span == 2 * (len(bench.read_cycles) - 1)


@cocotb.test()
async def reset_under_traffic(dut):
    """Reset in mid-stream, then a new stream from RE address 0 with a beat in the first cycle."""
    bench = Bench(dut, seed_of("reset_under_traffic"))
    await bench.start(60000)
    rng = bench.rng
    first = Stream(bench.ants, bench.layers)
    for _ in range(4):
        first.add_symbol(rng, clusters=2, res_per_cluster=16, scale=2.0**11, noise=0, floor=16)
    bench.load(first)
    ready_task = cocotb.start_soon(bench.drive_ready(0.5))
    cpe_task = cocotb.start_soon(bench.drive_cpe(first.phasors))
    ffit_task = cocotb.start_soon(bench.drive_ffit(first.beats))
    for _ in range(90):
        await RisingEdge(dut.clk)
    ffit_task.cancel()
    cpe_task.cancel()
    ready_task.cancel()
    dut.rst_n.value = 0
    dut.ffit_eq_valid.value = 0
    dut.ls_eq_cpe_valid.value = 0
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.eq_ffit_ready.value) == 0 and int(dut.eq_ls_cpe_ready.value) == 0
    assert int(dut.eq_llr_valid.value) == 0
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    second = Stream(bench.ants, bench.layers)
    for _ in range(3):
        second.add_symbol(rng, clusters=2, res_per_cluster=16, scale=2.0**11, noise=0, floor=16,
                          angle=rng.uniform(-np.pi, np.pi))
    bench.memory.clear()
    bench.load(second)
    # CPE and the first beat are presented in the first cycle after reset
    dut.rst_n.value = 1
    bench.received.clear()
    bench.rank_events = 0
    cocotb.start_soon(bench.drive_ready(0.7))
    cocotb.start_soon(bench.drive_cpe(second.phasors))
    await bench.drive_ffit(second.beats)
    await bench.wait_for(len(second.beats))
    for _ in range(20):
        await RisingEdge(dut.clk)
    bench.check(second)
    assert int(dut.eq_rebuf_rd_ptr.value) == len(second.res)


@cocotb.test()
async def read_backpressure(dut):
    """Stalls of the sink behind the RE buffer and mrx_ffit reads: every issued
    read reaches the output exactly once, in order, with its own data."""
    bench = Bench(dut, seed_of("read_backpressure"))
    await bench.start(120000)
    stream = Stream(bench.ants, bench.layers)
    rng = bench.rng
    for number in range(8):
        stream.add_symbol(rng, clusters=3, res_per_cluster=int(rng.integers(8, 25)), scale=2.0**11,
                          noise=int(rng.integers(0, 4000)), floor=64, angle=rng.uniform(-np.pi, np.pi),
                          tx_noise=8.0)
        if number % 3 == 1:
            stream.add_marker(drop=1)
    bench.load(stream)

    # Count the REs in flight and the longest run of offered beats refused
    # while no CPE is awaited, which only the output credits can cause
    longest_hold = 0
    most_in_flight = 0

    async def watch():
        nonlocal longest_hold, most_in_flight
        delivered = 0
        hold = 0
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if (int(dut.eq_llr_valid.value) and int(dut.llr_eq_ready.value)
                    and not int(dut.eq_llr_marker.value)):
                delivered += 1
            most_in_flight = max(most_in_flight, len(bench.read_addresses) - delivered)
            desc = int(dut.ffit_eq_desc.value)
            needs_cpe = (int(dut.ffit_eq_sos.value) and not mrx_desc.field(desc, "DROP")
                         and mrx_desc.field(desc, "KIND") == mrx_desc.KIND_DATA)
            waiting_cpe = needs_cpe and int(dut.eq_ls_cpe_ready.value)
            if int(dut.ffit_eq_valid.value) and not int(dut.eq_ffit_ready.value) and not waiting_cpe:
                hold += 1
                longest_hold = max(longest_hold, hold)
            else:
                hold = 0

    cocotb.start_soon(watch())
    cocotb.start_soon(bench.drive_ready_bursts())
    cocotb.start_soon(bench.drive_cpe(stream.phasors, valid_prob=0.5))
    await bench.drive_ffit(stream.beats, valid_prob=0.8)
    await bench.wait_for(len(stream.beats))
    for _ in range(40):
        await RisingEdge(dut.clk)

    res = len(stream.res)
    dut._log.info("%d reads, at most %d REs in flight, intake held for up to %d clocks",
                  len(bench.read_addresses), most_in_flight, longest_hold)
    assert longest_hold >= 10, "the sink never held the intake back"
    assert bench.read_addresses == list(range(res)), "RE buffer read lost, repeated or out of order"
    assert int(dut.eq_rebuf_rd_ptr.value) == res
    bench.check(stream)


@cocotb.test()
async def sinr_report_wake(dut):
    """eq_dma_sinr_pending follows the SINR-report symbols inside the unit: high
    from the clock after such a symbol's first RE is accepted until the clock
    after its first beat is taken by the sink. Markers carrying the report bit
    and symbols without it leave the flag alone. Every beat matches the model."""
    bench = Bench(dut, seed_of("sinr_report_wake"))
    await bench.start(80000)
    stream = Stream(bench.ants, bench.layers)
    rng = bench.rng
    sinr_bit = 1 << (mrx_desc.FIELDS["REPORT"][0] + REPORT_SINR)
    for number in range(8):
        first = len(stream.beats)
        stream.add_symbol(rng, clusters=2, res_per_cluster=int(rng.integers(4, 13)), scale=2.0**11,
                          noise=int(rng.integers(0, 4000)), floor=64, angle=rng.uniform(-np.pi, np.pi),
                          tx_noise=8.0)
        if number % 4 != 3:
            stream.beats[first]["desc"] |= sinr_bit
        if number % 3 == 1:
            stream.add_marker(drop=1)
            stream.beats[-1]["desc"] |= sinr_bit
    bench.load(stream)

    # Expected flag from the accepts and takes seen at the ports
    mismatches = []
    high_cycles = 0
    offers = 0

    async def watch():
        nonlocal high_cycles, offers
        inside = 0
        # Sampled from the current cycle on, so a beat taken in the first
        # cycle is counted
        while True:
            await ReadOnly()
            pending = int(dut.eq_dma_sinr_pending.value)
            if pending != int(inside > 0):
                mismatches.append((bench.cycle, pending, inside))
            high_cycles += pending
            if (int(dut.ffit_eq_valid.value) and int(dut.eq_ffit_ready.value) and int(dut.ffit_eq_sos.value)
                    and not int(dut.ffit_eq_marker.value) and int(dut.ffit_eq_desc.value) & sinr_bit):
                inside += 1
            if (int(dut.eq_llr_valid.value) and int(dut.eq_llr_sos.value) and not int(dut.eq_llr_marker.value)
                    and int(dut.eq_llr_desc.value) & sinr_bit):
                offers += 1
                if int(dut.llr_eq_ready.value):
                    inside -= 1
            await RisingEdge(dut.clk)

    cocotb.start_soon(watch())
    cocotb.start_soon(bench.drive_ready_bursts())
    cocotb.start_soon(bench.drive_cpe(stream.phasors, valid_prob=0.5))
    await bench.drive_ffit(stream.beats, valid_prob=0.8)
    await bench.wait_for(len(stream.beats))
    for _ in range(20):
        await RisingEdge(dut.clk)

    dut._log.info("flag high for %d clocks, %d offer cycles of a first SINR beat", high_cycles, offers)
    assert not mismatches, f"flag differs from the expected value, first at {mismatches[0]}"
    assert offers >= 6, "too few first SINR beats were offered"
    assert int(dut.eq_dma_sinr_pending.value) == 0
    bench.check(stream)


@cocotb.test()
async def sinr_reports_fill_queue(dut):
    """Short SINR-report symbols arrive while mrx_llr is stalled, until the
    unit holds as many of them as its descriptor queue has entries (eight).
    The flag stays high throughout, and every beat matches the model once the
    sink is ready."""
    bench = Bench(dut, seed_of("sinr_reports_fill_queue"))
    await bench.start(80000)
    stream = Stream(bench.ants, bench.layers)
    rng = bench.rng
    sinr_bit = 1 << (mrx_desc.FIELDS["REPORT"][0] + REPORT_SINR)
    for _ in range(DESC_QUEUE + 2):
        first = len(stream.beats)
        stream.add_symbol(rng, clusters=1, res_per_cluster=3, scale=2.0**11, noise=int(rng.integers(0, 4000)),
                          floor=64, angle=rng.uniform(-np.pi, np.pi), tx_noise=8.0)
        stream.beats[first]["desc"] |= sinr_bit
    bench.load(stream)

    # Symbols inside, counted at the ports
    mismatches = []
    peak = 0

    async def watch():
        nonlocal peak
        inside = 0
        while True:
            await ReadOnly()
            if int(dut.eq_dma_sinr_pending.value) != int(inside > 0):
                mismatches.append((bench.cycle, inside))
            if (int(dut.ffit_eq_valid.value) and int(dut.eq_ffit_ready.value) and int(dut.ffit_eq_sos.value)
                    and int(dut.ffit_eq_desc.value) & sinr_bit):
                inside += 1
            if (int(dut.eq_llr_valid.value) and int(dut.llr_eq_ready.value) and int(dut.eq_llr_sos.value)
                    and int(dut.eq_llr_desc.value) & sinr_bit):
                inside -= 1
            peak = max(peak, inside)
            await RisingEdge(dut.clk)

    cocotb.start_soon(watch())
    cocotb.start_soon(bench.drive_cpe(stream.phasors))
    feeder = cocotb.start_soon(bench.drive_ffit(stream.beats))
    for _ in range(2000):
        await RisingEdge(dut.clk)
    stalled_at = peak
    cocotb.start_soon(bench.drive_ready(0.5))
    await feeder
    await bench.wait_for(len(stream.beats))
    for _ in range(20):
        await RisingEdge(dut.clk)

    dut._log.info("SINR symbols inside the stalled unit: %d", stalled_at)
    assert stalled_at >= DESC_QUEUE, f"only {stalled_at} SINR symbols entered the stalled unit"
    assert not mismatches, f"flag differs from the symbols inside, first at {mismatches[0]}"
    assert int(dut.eq_dma_sinr_pending.value) == 0
    bench.check(stream)


# ----------------------------------------------------------------------------
# pytest entry points
# ----------------------------------------------------------------------------
def _run(build, parameters):
    sys.path.insert(0, str(HERE.parents[1] / "lib"))
    import mrx_runner

    sources = ["rtl/common/mrx_clock_gate.v", "rtl/common/mrx_fifo.v", "rtl/common/mrx_delay_line.v",
               "rtl/common/mrx_lzc.v", "rtl/common/mrx_recip_seed.v", "rtl/common/mrx_recip.v"]
    sources += [str(path) for path in mrx_runner.filelist("eq/eq.f")]
    mrx_runner.run(
        toplevel="mrx_eq",
        sources=sources,
        test_module=sys.modules[__name__],
        build_name=f"eq_{build}",
        parameters=parameters,
        checkers=["dv/sva/mrx_eq_checker.sv"],
        extra_env={f"MRX_{name}": str(value) for name, value in parameters.items()},
    )


def test_eq_large():
    import mrx_runner

    _run("large", mrx_runner.LARGE)


def test_eq_small():
    import mrx_runner

    _run("small", mrx_runner.SMALL)
