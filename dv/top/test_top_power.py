# ============================================================================
# test_top_power.py : top-level tests of gating, tracking, AGC and antennas
# ============================================================================

import os
import sys
from pathlib import Path

import numpy as np
import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent))
sys.path.insert(0, str(HERE))

import cocotb  # noqa: E402
from cocotb.triggers import ClockCycles, RisingEdge  # noqa: E402
from cocotb.utils import get_sim_time  # noqa: E402

import test_top as top  # noqa: E402
from model.channel import ChannelConfig  # noqa: E402
from model.frame import Frame, data_burst, skip_symbols, two_layer_layout, worked_layout  # noqa: E402

SEED = top.SEED

GATE_FE_LANE0 = 1
GATE_CP_LANE0 = 8
GATE_FFT = 12
GATE_MAP = 13
GATE_LLR = 18
DATA_PATH_GATES = {13: "MAP", 14: "LS", 15: "TFIT", 16: "FFIT", 17: "EQ", 18: "LLR"}
POWER_TARGET = 0.15


# ----------------------------------------------------------------------------
# Gate counters
# ----------------------------------------------------------------------------
async def clear_gates(env):
    await env.firmware.write(env.regs["COUNTER_CLEAR"], env.regs.field("COUNTER_CLEAR", "GATES", 1))
    return get_sim_time("ns")


async def read_gates(env, indices):
    """Counts and the core cycles since the clear, read back to back."""
    counts = {}
    for index in indices:
        counts[index] = await env.firmware.gate_count(index)
    return counts, get_sim_time("ns")


def sparse_frame(fft_log2, num_layer, fraction=0.1, length=8, lookahead=2):
    """Clusters of 16 (14 in one layer) over most of the band with one in
    every 1/fraction allocated, spread over the band."""
    size = 1 << fft_log2
    step = int(round(1 / fraction))
    if num_layer == 2:
        count = (size * 15 // 16) // 16 // step * step
        layout = two_layer_layout(size, count)
    else:
        count = (size * 15 // 16) // 14 // step * step
        layout = worked_layout(size, count)
    mod = (3, 2)
    layout.allocated = np.array([c % step == step // 2 for c in range(count)])
    symbols = skip_symbols(1) + data_burst(length, mod=mod) + skip_symbols(1)
    return Frame(
        fft_log2=fft_log2,
        guard=1,
        layout=layout,
        symbols=symbols,
        num_layer=num_layer,
        lookback=4,
        lookahead=lookahead,
    )


async def clear_at_frame_start(env):
    """Clears the gate counters once the frame has started."""
    while (await env.firmware.event_count(top.EVT_FRAME_START)) == 0:
        await ClockCycles(env.dut.clk, 50)
    return await clear_gates(env)


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
def frame_size():
    return int(os.environ.get("MRX_FFT_LOG2", "9"))


@top.top_test
async def power_sparse_allocation(dut):
    """With 10% of clusters allocated the gates of mrx_map to mrx_llr are
    enabled on at most 15% of the cycles from frame start to the last LLR."""
    env = top.TopEnv(dut)
    await env.reset()
    length = int(os.environ.get("MRX_SYMBOLS", "8"))
    frame = sparse_frame(frame_size(), env.num_layer, length=length)
    stream, sync = top.make_stream(env, [frame], [ChannelConfig(profile="flat", snr_db=40, seed=SEED)])
    await top.start_acquisition(env, stream, sync)
    cleared = cocotb.start_soon(clear_at_frame_start(env))
    env.feed(stream.received)
    watchdog = cocotb.start_soon(env.watchdog(4 * stream.received.shape[1] * 3 + 400000))
    packets = await env.collect(top.data_symbol_count(frame), top.modulation_lookup([frame]))
    start_ns = await cleared
    counts, end_ns = await read_gates(env, sorted(DATA_PATH_GATES))
    watchdog.cancel()

    cycles = (end_ns - start_ns) / top.CORE_PERIOD_NS
    figures = {name: counts[index] / cycles for index, name in DATA_PATH_GATES.items()}
    dut._log.info(
        "N = %d, %d cycles: %s",
        frame.fft_size,
        cycles,
        ", ".join(f"{name} {100 * value:.1f}%" for name, value in figures.items()),
    )
    over = {name: round(100 * value, 1) for name, value in figures.items() if value > POWER_TARGET}
    await top.check_against_bittrue(env, packets, stream, stream.frames[0], 4, 4, 1)
    assert not over, f"gates enabled above 15% of cycles: {over}"


async def count_windows(dut, counts):
    """Windows that enter the FFT, per antenna (cp_fft link)."""
    while True:
        await RisingEdge(dut.clk)
        if not int(dut.rst_n.value):
            continue
        if int(dut.cp_fft_valid.value) and int(dut.fft_cp_ready.value) and int(dut.cp_fft_sof.value):
            if not int(dut.cp_fft_marker.value):
                ant = int(dut.cp_fft_ant.value)
                counts[ant] = counts.get(ant, 0) + 1


@top.top_test
async def antenna_powered_down(dut):
    """ANT_ACTIVE without the last antenna: its front-end lane and window
    FIFO get no enabled cycle, no window of it enters the FFT, and the frame
    is received on the others."""
    env = top.TopEnv(dut)
    for active in ("all", "one_down"):
        await env.reset()
        last = env.num_ant - 1
        mask = (1 << env.num_ant) - 1
        if active == "one_down":
            mask &= ~(1 << last)
            await env.firmware.write(env.regs["ANT_ACTIVE"], mask)
        await clear_gates(env)
        windows = {}
        counter = cocotb.start_soon(count_windows(dut, windows))
        env.packets = []
        frame = top.default_frame(frame_size(), env.num_layer, bursts=(4,))
        stream, packets = await top.run_frames(env, [frame], [ChannelConfig(profile="flat", snr_db=40, seed=SEED)])
        counter.cancel()
        indices = [GATE_FE_LANE0 + last, GATE_CP_LANE0 + last, GATE_FFT]
        counts, _ = await read_gates(env, indices)
        dut._log.info(
            "%s: FE_LANE%d %d, CP_LANE%d %d, FFT %d cycles, windows %s",
            active,
            last,
            counts[indices[0]],
            last,
            counts[indices[1]],
            counts[GATE_FFT],
            windows,
        )
        seen = top.check_hard_decisions(packets, stream.frames[0], lambda p: True)
        assert seen == set(stream.frames[0].signal.bits)
        if active == "one_down":
            assert counts[indices[0]] == 0, f"FE_LANE{last} enabled on {counts[indices[0]]} cycles"
            assert counts[indices[1]] == 0, f"CP_LANE{last} enabled on {counts[indices[1]]} cycles"
            assert windows.get(last, 0) == 0, f"{windows[last]} windows of antenna {last} entered the FFT"
        else:
            assert windows.get(last, 0) > 0, f"no window of antenna {last} entered the FFT"


# ----------------------------------------------------------------------------
# pytest entries
# ----------------------------------------------------------------------------
def run_power(testcase, build, fft_log2=9, extra_env=None):
    from mrx_runner import LARGE, SMALL, run

    parameters = LARGE if build == "large" else SMALL
    env = {"MRX_FFT_LOG2": str(fft_log2), "PYTHONPATH": str(HERE.parent)}
    env.update(extra_env or {})
    run(
        toplevel="mrx_top",
        sources=top.sources(),
        test_module=sys.modules[__name__],
        build_name=f"top_{build}",
        parameters=parameters,
        checkers=top.checkers(),
        testcase=testcase,
        extra_env=env,
    )


@pytest.mark.parametrize(
    "fft_log2,symbols", [(9, "8"), (12, "3")], ids=["512", "4096"]
)
def test_power_sparse_allocation(fft_log2, symbols):
    run_power("power_sparse_allocation", "large", fft_log2, {"MRX_SYMBOLS": symbols})


@pytest.mark.parametrize("build", top.BUILDS)
def test_antenna_powered_down(build):
    run_power("antenna_powered_down", build, 7)
