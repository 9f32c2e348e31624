# ============================================================================
# test_top_stress.py : LLR sink ready patterns against the model
# ============================================================================

import itertools
import math
import os
import random
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent))
sys.path.insert(0, str(HERE))

import cocotb  # noqa: E402
from cocotb.triggers import ClockCycles, RisingEdge  # noqa: E402

import test_top as top  # noqa: E402
import test_top_ml as ml_top  # noqa: E402
from model.channel import ChannelConfig  # noqa: E402
from model.frame import KIND_DATA, MOD_BITS, RE_DATA  # noqa: E402

SEED = top.SEED
UNIT_LLR = 9
LLR_STATUS_BEATS = 0
EVT_ML_DROP = 6

# Burst lengths. At 10 % the large build's backlog grows by about half a
# symbol per period, so the long bursts run the pilot history out and drop
# symbols under a random pattern.
SHORT_BURST = 8
LONG_BURST = 20

# Hold pattern, in symbol periods of the frame
HOLD_PERIODS = 6
RELEASE_PERIODS = 3


# ----------------------------------------------------------------------------
# Sink patterns
# ----------------------------------------------------------------------------
def ready_fraction(pattern):
    if pattern == "toggle":
        return 0.5
    if pattern == "hold":
        return RELEASE_PERIODS / (HOLD_PERIODS + RELEASE_PERIODS)
    return int(pattern.removeprefix("random")) / 100


def pause_generator(pattern, period):
    """True holds tready low for one clock."""
    if pattern == "toggle":
        return itertools.cycle((True, False))
    if pattern == "hold":
        return itertools.cycle([True] * (HOLD_PERIODS * period) + [False] * (RELEASE_PERIODS * period))
    percent = int(pattern.removeprefix("random"))
    return top.ready_pauses(random.Random(SEED + percent), percent)


async def apply_pattern(env, pattern, period):
    """The pattern starts with the first LLR beat, so a hold meets the first
    symbols of the burst."""
    await RisingEdge(env.dut.m_axis_llr_tvalid)
    env.sink.set_pause_generator(pause_generator(pattern, period))


def beats_per_symbol(frame, index):
    layout = frame.layout
    row = frame.burst_symbol_index()[index] % layout.period
    per_cluster = int((layout.pattern[row, : layout.cluster_size] == RE_DATA).sum())
    beats = 0
    for layer in range(frame.num_layer):
        beats += math.ceil(per_cluster * MOD_BITS[frame.symbols[index].mod[layer]] / 8)
    return beats * len(layout.allocated_clusters())


def pattern_budget(stream, frame, pattern):
    """Watchdog cycles: the stream, plus every data symbol drained at the
    pattern's ready fraction, plus one whole hold."""
    period = 4 * frame.symbol_length
    beats = sum(beats_per_symbol(frame, i) for i, s in enumerate(frame.symbols) if s.kind == KIND_DATA)
    drain = int(2 * beats / ready_fraction(pattern))
    return top.stream_budget(stream, [frame], 12 + HOLD_PERIODS) + drain


# ----------------------------------------------------------------------------
# Frames
# ----------------------------------------------------------------------------
def fit_frame(fft_log2, num_layer, length):
    """Two bursts with LA = 2, so segment ends and the tail fits fall under
    the pattern too."""
    return top.default_frame(fft_log2, num_layer, bursts=(length, length), lookahead=2)


def ml_frame(fft_log2, num_layer):
    """Three ML bursts back to back with 256-QAM data, so the ML RAM reader
    of mrx_ffit works behind the pattern on both banks."""
    return ml_top.ml_frame(
        fft_log2,
        num_layer,
        1,
        bursts=3,
        data_length=4,
        gap=0,
        shift=ml_top.pedestrian_shift(fft_log2),
        mod=(3, 3),
    )


# ----------------------------------------------------------------------------
# Checks
# ----------------------------------------------------------------------------
def check_whole_symbols(packets, frame, num_layer):
    """Every delivered symbol has one packet per cluster and layer, in
    cluster order, and EOS only on its last packet."""
    clusters = frame.layout.allocated_clusters()
    order = [(cluster, layer) for cluster in clusters for layer in range(num_layer)]
    per_symbol = {}
    for packet in packets:
        per_symbol.setdefault(packet.symbol, []).append(packet)
    for symbol, group in per_symbol.items():
        assert [(p.cluster, p.layer) for p in group] == order, f"symbol {symbol}: packets out of order or missing"
        assert [p.eos for p in group] == [False] * (len(order) - 1) + [True], f"symbol {symbol}: EOS misplaced"
    symbols = [p.symbol for p in packets]
    assert symbols == sorted(symbols), "symbols left out of order"
    return set(per_symbol)


async def check_beat_count(env, packets):
    """Beats the sink took, counted from the packets, against the beat
    counter of mrx_llr."""
    taken = sum(math.ceil(len(p.llrs) / 8) for p in packets)
    counted = await env.firmware.unit_status(UNIT_LLR, LLR_STATUS_BEATS)
    assert counted == taken, f"mrx_llr counts {counted} beats, the sink took {taken}"


# ----------------------------------------------------------------------------
# Test
# ----------------------------------------------------------------------------
@top.top_test
async def sink_pattern(dut):
    """The sink follows a ready pattern (MRX_READY) from the first LLR beat.
    A symbol that is lost is dropped whole by mrx_map: MAP_DROP counts it,
    its DROP marker passes mrx_ls, and no LLR leaves for it. Every delivered
    symbol is whole, every H on the mrx_ffit link, every X and SINR word on
    the mrx_eq link and every LLR equals the bit-true model run with the
    same drops, and the LLR beat counter matches the sink."""
    env = top.TopEnv(dut, memory=False)
    await env.reset()
    fft_log2 = top.frame_size()
    pattern = os.environ.get("MRX_READY", "toggle")
    ml_mode = os.environ.get("MRX_FIT", "time") == "ml"
    if ml_mode:
        frame = ml_frame(fft_log2, env.num_layer)
        channel = ChannelConfig(profile="pedestrian", static=True, snr_db=30, seed=SEED)
    else:
        frame = fit_frame(fft_log2, env.num_layer, LONG_BURST if pattern == "random10" else SHORT_BURST)
        channel = ChannelConfig(snr_db=30, seed=SEED)
    period = 4 * frame.symbol_length
    links = ml_top.ChannelMonitor(dut, env.num_ant, env.num_layer), ml_top.EqualizerMonitor(dut, env.num_layer)
    markers = ml_top.DropMonitor(dut)

    stream, sync = top.make_stream(env, [frame], [channel])
    await top.start_acquisition(env, stream, sync)
    env.stream = stream
    cocotb.start_soon(apply_pattern(env, pattern, period))
    env.feed(stream.received)
    watchdog = cocotb.start_soon(env.watchdog(pattern_budget(stream, frame, pattern)))

    # every symbol is mapped or dropped a few periods after the last sample
    await env.feeding_done()
    await ClockCycles(dut.clk, 8 * period)
    map_drops = await env.firmware.event_count(top.EVT_MAP_DROP)
    sent = {i for i, s in enumerate(frame.symbols) if s.kind == KIND_DATA}
    packets = await env.collect(len(sent) - map_drops, top.modulation_lookup([frame]))
    await ClockCycles(dut.clk, 4 * period)
    watchdog.cancel()
    assert env.sink.empty(), "more symbols left than MAP_DROP allows"

    # drops are whole, counted and marked
    events = await env.events([top.EVT_CP_DROP, EVT_ML_DROP] + [top.EVT_STALL0 + a for a in range(env.num_ant)])
    assert not any(events.values()), f"drop or stall events {events}"
    delivered = check_whole_symbols(packets, frame, env.num_layer)
    first_count = packets[0].frame_count
    marked = {symbol for count, symbol in markers.dropped if count == first_count}
    missing = sent - delivered
    top.report_figure(dut, f"sink {pattern} at {frame.fft_size} points, dropped symbols", str(sorted(missing)))
    assert missing == marked, f"symbols without LLRs {sorted(missing)}, DROP markers {sorted(marked)}"
    assert len(missing) == map_drops, f"MAP_DROP {map_drops} for {len(missing)} missing symbols"
    if ml_mode:
        assert not missing, f"ML symbols dropped {sorted(missing)}"
    if missing:
        top.sample_event("MAP_DROP")
    await check_beat_count(env, packets)

    await ml_top.check_llrs(
        env,
        packets,
        stream,
        stream.frames[0],
        dropped=missing,
        frame_count=first_count,
        monitor=links[0],
        equalizer=links[1],
    )


# ----------------------------------------------------------------------------
# pytest entries
# ----------------------------------------------------------------------------
def run_stress(testcase, build, fft_log2, extra_env=None):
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
        checkers=ml_top.checkers(),
        testcase=testcase,
        extra_env=env,
    )


PATTERNS = ["toggle", "hold", "random10", "random90"]


# The 256-point cases take 50 to 110 s each and repeat the 128-point checks
# with twice the clusters, so they run in make test-long.
SIZES = [7, pytest.param(8, marks=pytest.mark.long)]


@pytest.mark.parametrize("pattern", PATTERNS)
@pytest.mark.parametrize("fft_log2", SIZES)
@pytest.mark.parametrize("build", top.BUILDS)
def test_sink_pattern(build, fft_log2, pattern):
    run_stress("sink_pattern", build, fft_log2, {"MRX_READY": pattern})


@pytest.mark.parametrize("pattern", ["toggle", "random90"])
@pytest.mark.parametrize("build", top.BUILDS)
def test_sink_pattern_ml(build, pattern):
    run_stress("sink_pattern", build, 7, {"MRX_READY": pattern, "MRX_FIT": "ml"})
