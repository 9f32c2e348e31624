# ============================================================================
# test_common.py : tests of the common library modules
# ============================================================================

import os
import random
import sys
from collections import deque

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

import mrx_bench
import mrx_runner

SEED = int(os.environ.get("MRX_SEED", "1"))
MACROS = [
    "syn/macros/fakeram7_2048x39.v",
    "syn/macros/fakeram7_256x32.v",
    "syn/macros/fakeram7_256x256.v",
    "syn/macros/fakeram7_64x256.v",
    "syn/macros/fakeregfile_128x64.v",
]


async def start(dut, idle, watchdog_cycles=200000, reset_cycles=3):
    await mrx_bench.start(dut, watchdog_cycles, reset_cycles=reset_cycles, idle=idle)


# ----------------------------------------------------------------------------
# FIFO
# ----------------------------------------------------------------------------
@cocotb.test()
async def fifo_random(dut):
    await start(dut, {"s_valid": 0, "m_ready": 0, "s_data": 0})
    await RisingEdge(dut.clk)
    rng = random.Random(SEED)
    depth = int(dut.DEPTH.value)
    width = int(dut.DATA_W.value)
    model = deque()
    for cycle in range(6000):
        in_reset = 3000 <= cycle < 3004
        dut.rst_n.value = 0 if in_reset else 1
        push_rate = 0.9 if (cycle // 500) % 2 else 0.3
        s_valid = rng.random() < push_rate
        m_ready = rng.random() < 0.6
        data = rng.getrandbits(width)
        dut.s_valid.value = int(s_valid)
        dut.s_data.value = data
        dut.m_ready.value = int(m_ready)
        await FallingEdge(dut.clk)
        if in_reset:
            model.clear()
            await RisingEdge(dut.clk)
            continue
        assert int(dut.level.value) == len(model)
        assert int(dut.s_ready.value) == int(len(model) < depth)
        assert int(dut.m_valid.value) == int(len(model) > 0)
        if model:
            assert int(dut.m_data.value) == model[0]
            if m_ready:
                model.popleft()
        if s_valid and int(dut.s_ready.value):
            model.append(data)
        await RisingEdge(dut.clk)


# ----------------------------------------------------------------------------
# RAM wrappers
# ----------------------------------------------------------------------------
# A read word is out two edges after the edge that takes the request
READ_LATENCY = 2


@cocotb.test()
async def ram_sp_random(dut):
    await start(dut, {"enable": 0, "write": 0})
    rng = random.Random(SEED)
    depth = int(dut.DEPTH.value)
    width = int(dut.DATA_W.value)
    model = {}
    pool = rng.sample(range(depth), min(depth, 96)) + [0, depth - 1]
    pending = deque([None] * READ_LATENCY)
    last_read = None
    checked = 0
    await ClockCycles(dut.clk, 2)
    for _ in range(4000):
        enable = rng.random() < 0.8
        write = rng.random() < 0.5
        addr = rng.choice(pool)
        data = rng.getrandbits(width)
        dut.enable.value = int(enable)
        dut.write.value = int(write)
        dut.addr.value = addr
        dut.wdata.value = data
        await RisingEdge(dut.clk)
        expected = None
        if enable and write:
            model[addr] = data
        elif enable:
            expected = model.get(addr)
        pending.append(("read", expected) if enable and not write else None)
        done = pending.popleft()
        await FallingEdge(dut.clk)
        if done is not None:
            last_read = done[1]
        if last_read is not None:
            assert int(dut.rdata.value) == last_read
            checked += 1
    assert checked > 1000


@cocotb.test()
async def ram_1r1w_random(dut):
    await start(dut, {"wr_enable": 0, "rd_enable": 0})
    rng = random.Random(SEED)
    depth = int(dut.DEPTH.value)
    width = int(dut.DATA_W.value)
    model = {}
    pending = deque([None] * READ_LATENCY)
    last_read = None
    checked = 0
    await ClockCycles(dut.clk, 2)
    for _ in range(4000):
        wr = rng.random() < 0.5
        rd = rng.random() < 0.6
        waddr = rng.randrange(depth)
        raddr = waddr if rng.random() < 0.2 else rng.randrange(depth)
        data = rng.getrandbits(width)
        dut.wr_enable.value = int(wr)
        dut.wr_addr.value = waddr
        dut.wr_data.value = data
        dut.rd_enable.value = int(rd)
        dut.rd_addr.value = raddr
        await RisingEdge(dut.clk)
        expected = model.get(raddr) if rd else None
        if wr:
            model[waddr] = data
        pending.append(("read", expected) if rd else None)
        done = pending.popleft()
        await FallingEdge(dut.clk)
        if done is not None:
            last_read = done[1]
        if last_read is not None:
            assert int(dut.rd_data.value) == last_read
            checked += 1
    assert checked > 1000


# ----------------------------------------------------------------------------
# Leading-zero count
# ----------------------------------------------------------------------------
@cocotb.test()
async def lzc_values(dut):
    width = int(dut.WIDTH.value)
    rng = random.Random(SEED)
    values = [0, (1 << width) - 1] + [1 << b for b in range(width)]
    values += [rng.getrandbits(width) >> rng.randrange(width) for _ in range(2000)]
    for value in values:
        dut.value.value = value
        await Timer(1, unit="ns")
        expected = width - value.bit_length()
        assert int(dut.count.value) == expected, f"lzc({value:#x})"
        assert int(dut.zero.value) == int(value == 0)


# ----------------------------------------------------------------------------
# Synchronizer
# ----------------------------------------------------------------------------
@cocotb.test()
async def sync2_delay(dut):
    width = int(dut.WIDTH.value)
    await start(dut, {"data_in": (1 << width) - 1}, reset_cycles=2)

    # reset was released on this falling edge, so no edge has loaded data yet
    assert int(dut.data_out.value) == 0
    rng = random.Random(SEED)
    history = deque([0, 0])
    for _ in range(500):
        value = rng.getrandbits(width)
        dut.data_in.value = value
        await FallingEdge(dut.clk)
        history.append(value)
        history.popleft()
        assert int(dut.data_out.value) == history[0]


# ----------------------------------------------------------------------------
# Reset tree
# ----------------------------------------------------------------------------
RESET_DEPTH = 3


@cocotb.test()
async def reset_tree_latency(dut):
    """Leaves follow the port three cycles late, and the quiet outputs are
    high only in a cycle that ends four cycles with the port high."""
    leaves = (1 << int(dut.NUM_LEAVES.value)) - 1
    quiet = (1 << int(dut.NUM_QUIET.value)) - 1
    dut.rst_in_n.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, mrx_bench.CLK_PERIOD_NS, unit="ns").start())
    cocotb.start_soon(mrx_bench.watchdog(dut.clk, 20000))
    await ClockCycles(dut.clk, RESET_DEPTH + 1)

    # port values of the last RESET_DEPTH + 1 cycles, the newest last
    history = deque([0] * (RESET_DEPTH + 1))
    rng = random.Random(SEED)
    low_left = 0
    pulses = 0
    for _ in range(4000):
        await FallingEdge(dut.clk)
        if low_left == 0 and rng.random() < 0.08:
            low_left = rng.choice([1, 1, 2, 3, 4, 7])
            pulses += 1
        port = 0 if low_left else 1
        low_left = max(0, low_left - 1)
        dut.rst_in_n.value = port
        await Timer(100, unit="ps")
        history.append(port)
        history.popleft()
        assert int(dut.rst_leaf_n.value) == (leaves if history[0] else 0), f"leaves with port history {list(history)}"
        assert int(dut.rst_quiet_n.value) == (quiet if all(history) else 0), f"quiet with port history {list(history)}"
    assert pulses > 100


# ----------------------------------------------------------------------------
# Clock gate
# ----------------------------------------------------------------------------
@cocotb.test()
async def gate_no_race(dut):
    await start(dut, {"enable": 0})
    rng = random.Random(SEED)
    enabled = 0
    for _ in range(2000):
        enable = rng.random() < 0.4
        dut.enable.value = int(enable)
        await FallingEdge(dut.clk)
        if enable:
            enabled += 1
            # The gated flop must see the source value from before the shared edge
            assert int(dut.gated_copy.value) == (int(dut.free_count.value) - 1) % 256
        assert int(dut.gated_edges.value) == enabled % 256
    assert enabled > 500


@cocotb.test()
async def gate_hold_enable(dut):
    """The enable and the gated edges follow a model of the held wake, with
    resets dropped in at random."""
    for name in ("rst_n", "wake", "pulse", "busy", "test_enable"):
        getattr(dut, name).value = 0
    cocotb.start_soon(Clock(dut.clk, 4, unit="ns").start())
    rng = random.Random(SEED)
    edges = 0
    sampled = 0
    hold = 0

    async def count_edges():
        nonlocal edges
        while True:
            await RisingEdge(dut.gated_clk)
            edges += 1

    await FallingEdge(dut.clk)
    cocotb.start_soon(count_edges())
    held_cycles = 0
    for cycle in range(4000):
        reset = cycle < 3 or rng.random() < 0.01
        wake, pulse, busy = (int(rng.random() < rate) for rate in (0.15, 0.1, 0.2))
        dut.rst_n.value = int(not reset)
        dut.wake.value = wake
        dut.pulse.value = pulse
        dut.busy.value = busy
        await Timer(1, unit="ns")
        expected = int(reset or wake or pulse or hold)
        assert int(dut.enable.value) == expected, f"cycle {cycle}: enable {int(dut.enable.value)}, model {expected}"
        if hold and not (reset or wake or pulse):
            held_cycles += 1
        sampled += expected
        hold = 0 if reset else int(wake or busy)
        await FallingEdge(dut.clk)
        assert edges == sampled, f"cycle {cycle}: {edges} gated edges, model {sampled}"
    assert held_cycles > 200


# ----------------------------------------------------------------------------
# pytest entries
# ----------------------------------------------------------------------------
THIS = sys.modules[__name__]


@pytest.mark.parametrize("depth", [4, 16])
def test_fifo(depth):
    mrx_runner.run(
        "mrx_fifo",
        ["rtl/common/mrx_fifo.v"],
        THIS,
        f"common_fifo_{depth}",
        parameters={"DATA_W": 12, "DEPTH": depth},
        testcase="fifo_random",
    )


# The behavioural view is run on two shapes. The macro view is run on one
# shape per tile kind: 256x32, 2048x39 in rows and columns and in more than
# eight rows, 256x256 in rows, and 64x256.
RAM_SP_CASES = [
    ("array", (24, 64)),
    ("array", (72, 512)),
    ("macro", (32, 256)),
    ("macro", (40, 4096)),
    ("macro", (12, 18432)),
    ("macro", (160, 600)),
    ("macro", (72, 512)),
    ("macro", (200, 48)),
]

RAM_1R1W_CASES = [
    ("array", (20, 32)),
    ("macro", (100, 384)),
    ("macro", (16, 1152)),
]


@pytest.mark.parametrize("view,shape", RAM_SP_CASES)
def test_ram_sp(view, shape):
    width, depth = shape
    mrx_runner.run(
        "mrx_ram_sp",
        ["rtl/common/mrx_ram_sp.v", "rtl/common/mrx_ram_sp_macro.v"] + MACROS,
        THIS,
        f"common_ram_sp_{view}_{width}x{depth}",
        parameters={"DATA_W": width, "DEPTH": depth},
        defines={"MRX_SRAM_MACROS": 1} if view == "macro" else {},
        testcase="ram_sp_random",
    )


@pytest.mark.parametrize("view,shape", RAM_1R1W_CASES)
def test_ram_1r1w(view, shape):
    width, depth = shape
    mrx_runner.run(
        "mrx_ram_1r1w",
        ["rtl/common/mrx_ram_1r1w.v", "rtl/common/mrx_ram_1r1w_macro.v"] + MACROS,
        THIS,
        f"common_ram_1r1w_{view}_{width}x{depth}",
        parameters={"DATA_W": width, "DEPTH": depth},
        defines={"MRX_SRAM_MACROS": 1} if view == "macro" else {},
        testcase="ram_1r1w_random",
    )


@pytest.mark.parametrize("width", [8, 37])
def test_lzc(width):
    mrx_runner.run(
        "mrx_lzc",
        ["rtl/common/mrx_lzc.v"],
        THIS,
        f"common_lzc_{width}",
        parameters={"WIDTH": width},
        testcase="lzc_values",
    )


def test_sync2():
    mrx_runner.run(
        "mrx_sync2",
        ["rtl/common/mrx_sync2.v"],
        THIS,
        "common_sync2",
        parameters={"WIDTH": 3},
        testcase="sync2_delay",
    )


@pytest.mark.parametrize("leaves, quiet", [(19, 3), (15, 3), (1, 1)], ids=["large", "small", "apb"])
def test_reset_tree(leaves, quiet):
    mrx_runner.run(
        "mrx_reset",
        ["rtl/common/mrx_reset.v"],
        THIS,
        f"common_reset_{leaves}",
        parameters={"NUM_LEAVES": leaves, "NUM_QUIET": quiet},
        checkers=["dv/sva/mrx_reset_checker.sv"],
        testcase="reset_tree_latency",
    )


@pytest.mark.parametrize("simulator", ["verilator", "icarus"])
def test_clock_gate(simulator):
    sources = ["rtl/common/mrx_clock_gate.v", "dv/units/common/mrx_gate_harness.v"]
    if simulator == "verilator":
        mrx_runner.run("mrx_gate_harness", sources, THIS, "common_gate", testcase="gate_no_race")
    else:
        mrx_runner.run_icarus("mrx_gate_harness", sources, THIS, "common_gate_icarus", testcase="gate_no_race")


def test_clock_gate_hold():
    mrx_runner.run(
        "mrx_clock_gate_hold",
        ["rtl/common/mrx_clock_gate.v", "rtl/common/mrx_clock_gate_hold.v"],
        THIS,
        "common_gate_hold",
        testcase="gate_hold_enable",
    )
