# ============================================================================
# test_eq_llr.py : mrx_eq into mrx_llr against both models
# ============================================================================

import os
import sys
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import ReadOnly, RisingEdge

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parent / "llr"))
import mrx_desc  # noqa: E402
import model_llr  # noqa: E402
import test_eq  # noqa: E402

EVT_RANK = 12


class Bench(test_eq.Bench):
    """The eq bench with the sink moved to the LLR port."""

    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        self.port_beats = []

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if not int(dut.rst_n.value):
                continue
            if (int(dut.events.value) >> EVT_RANK) & 1:
                self.rank_events += 1
            if int(dut.m_axis_llr_tvalid.value) and int(dut.m_axis_llr_tready.value):
                self.port_beats.append((int(dut.m_axis_llr_tdata.value), int(dut.m_axis_llr_tkeep.value),
                                        int(dut.m_axis_llr_tlast.value), int(dut.m_axis_llr_tuser.value)))

    async def reset(self, cycles=4):
        self.dut.m_axis_llr_tready.value = 0
        self.dut.ffit_eq_valid.value = 0
        self.dut.ls_eq_cpe_valid.value = 0
        self.dut.rst_n.value = 0
        self.dut.scan_enable.value = 0
        self.dut.cfg_rank_log2.value = 0
        self.dut.cfg_rank_own.value = 0
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

    async def drive_ready(self, ready_prob):
        while True:
            self.dut.m_axis_llr_tready.value = int(self.rng.random() < ready_prob)
            await RisingEdge(self.dut.clk)


def expected_port(stream, layers):
    """Packets from the equalizer model fed to the demapper model."""
    symbol, sinr, rank, _ = stream.expected()
    beats = []
    re_index = 0
    clusters = []
    current = []
    desc = 0
    for beat in stream.beats:
        if beat["marker"]:
            continue
        if beat["sos"]:
            desc = beat["desc"]
        current.append(re_index)
        re_index += 1
        if beat["eoc"]:
            clusters.append((desc, beat["cluster"], beat["erase"], bool(beat["eos"]), current))
            current = []
    for desc, cluster, erase, last, members in clusters:
        for layer in range(layers):
            mod = mrx_desc.field(desc, "MOD0" if layer == 0 else "MOD1")
            shift = mrx_desc.field(desc, "LLR_SHIFT")
            llrs = []
            for index in members:
                values, _ = model_llr.demap(int(symbol[index, layer, 0]), int(symbol[index, layer, 1]),
                                            int(sinr[index, layer]), mod, shift, erase=bool(erase))
                llrs += values
            word = model_llr.tuser(mrx_desc.field(desc, "FRAME"), mrx_desc.field(desc, "SYMBOL"), cluster,
                                   layer, mrx_desc.field(desc, "USER"), last and layer == layers - 1, erase)
            beats += model_llr.packet_beats(llrs, word)
    return beats, rank


@cocotb.test()
async def rank_deficient_llrs(dut):
    """Rank-deficient REs at the minimum floor leave the port as zero LLRs, never confident ones."""
    bench = Bench(dut, test_eq.seed_of("rank_deficient_llrs"))
    await bench.start(60000)
    await bench.reset()
    stream = test_eq.Stream(bench.ants, bench.layers)
    rng = bench.rng
    rank_one = bench.layers == 2
    stream.add_symbol(rng, clusters=1, res_per_cluster=8, scale=0.0, noise=0, floor=0)
    if rank_one:
        stream.add_symbol(rng, clusters=2, res_per_cluster=12, scale=2.0**11, noise=0, floor=0, rank_one=True)
    deficient = len(stream.res)
    stream.add_symbol(rng, clusters=2, res_per_cluster=12, scale=2.0**11, noise=40000, floor=1000,
                      tx_noise=140.0)
    for beat in stream.beats:
        if beat["sos"]:
            beat["desc"] |= mrx_desc.pack(LLR_SHIFT=4, MOD1=3 if bench.layers == 2 else 0)
    bench.load(stream)
    cocotb.start_soon(bench.drive_ready(0.7))
    cocotb.start_soon(bench.drive_cpe(stream.phasors))
    await bench.drive_ffit(stream.beats)
    expected, rank = expected_port(stream, bench.layers)
    for _ in range(20000):
        if len(bench.port_beats) >= len(expected):
            break
        await RisingEdge(dut.clk)
    for _ in range(10):
        await RisingEdge(dut.clk)
    assert len(bench.port_beats) == len(expected), f"{len(bench.port_beats)} beats for {len(expected)}"
    for number, (got, want) in enumerate(zip(bench.port_beats, expected)):
        assert got == want, f"beat {number}: got {got} expected {want}"
    assert rank[:deficient].all() and not rank[deficient:].any()
    assert bench.rank_events == deficient
    # Every LLR of the rank-deficient symbols is zero
    deficient_symbols = 1 + int(rank_one)
    zero_beats = [beat for beat in bench.port_beats
                  if ((beat[3] >> 8) & 0xFF) < deficient_symbols]
    assert zero_beats and all(beat[0] == 0 for beat in zero_beats)
    assert any(beat[0] != 0 for beat in bench.port_beats), "the regular symbol gave no LLR"


@cocotb.test()
async def latency(dut):
    """Clocks from the last H beat to the last LLR beat with the sink always ready."""
    bench = Bench(dut, test_eq.seed_of("latency"))
    await bench.start(40000)
    await bench.reset()
    stream = test_eq.Stream(bench.ants, bench.layers)
    stream.add_symbol(bench.rng, clusters=4, res_per_cluster=32, scale=2.0**11, noise=20000, floor=100,
                      tx_noise=100.0)
    for beat in stream.beats:
        if beat["sos"]:
            beat["desc"] |= mrx_desc.pack(LLR_SHIFT=2, MOD1=3 if bench.layers == 2 else 0)
    bench.load(stream)
    cocotb.start_soon(bench.drive_ready(1.0))
    cocotb.start_soon(bench.drive_cpe(stream.phasors))
    await bench.drive_ffit(stream.beats)
    last_input = bench.cycle
    expected, _ = expected_port(stream, bench.layers)
    for _ in range(5000):
        if len(bench.port_beats) >= len(expected):
            break
        await RisingEdge(dut.clk)
    last_output = bench.cycle
    assert bench.port_beats == expected
    dut._log.info("last LLR beat %d clocks after the last H beat (32-RE clusters)", last_output - last_input)


def _run(build, parameters):
    sys.path.insert(0, str(HERE.parents[1] / "lib"))
    import mrx_runner

    sources = ["rtl/common/mrx_clock_gate.v", "rtl/common/mrx_clock_gate_hold.v", "rtl/common/mrx_fifo.v", "rtl/common/mrx_delay_line.v",
               "rtl/common/mrx_lzc.v", "rtl/common/mrx_recip_seed.v", "rtl/common/mrx_recip.v", "rtl/common/mrx_ram_1r1w.v",
               "rtl/common/mrx_ram_1r1w_macro.v"]
    sources += [str(path) for path in mrx_runner.filelist("eq/eq.f")]
    sources += [str(path) for path in mrx_runner.filelist("llr/llr.f")]
    sources += ["dv/units/eq/mrx_eq_llr_tb.v"]
    mrx_runner.run(
        toplevel="mrx_eq_llr_tb",
        sources=sources,
        test_module=sys.modules[__name__],
        build_name=f"eq_llr_{build}",
        parameters=parameters,
        checkers=["dv/sva/mrx_eq_checker.sv", "dv/sva/mrx_llr_checker.sv"],
        extra_env={f"MRX_{name}": str(value) for name, value in parameters.items()},
    )


def test_eq_llr_large():
    import mrx_runner

    _run("large", mrx_runner.LARGE)


def test_eq_llr_small():
    import mrx_runner

    _run("small", mrx_runner.SMALL)
