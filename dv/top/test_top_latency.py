# ============================================================================
# test_top_latency.py : top-level latency cases and their helpers
# ============================================================================

import math
import os
import random
import sys
from pathlib import Path

import numpy as np
import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent))
sys.path.insert(0, str(HERE))

import test_top as top  # noqa: E402
from model.channel import ChannelConfig  # noqa: E402
from model.frame import (  # noqa: E402
    FIT_LINEAR,
    FIT_TIME,
    RE_DATA,
    RE_PILOT0,
    Frame,
    comb_layout,
    data_burst,
    skip_symbols,
    two_layer_layout,
)

SEED = top.SEED
TARGET_PERIODS = 2.0
GUARD_N32 = 3

# Worst allocation
WORST_CLUSTER_SIZE = 32
WORST_PILOTS = (5, 21)

# Size decrease
DECREASE_LARGE_GUARD = 1
DECREASE_LARGE_CLUSTERS = 4
DECREASE_LARGE_DATA = 3
DECREASE_SMALL_DATA = 96

# Burst end
BURST_END_LOOKBACK = 7
BURST_END_LOOKAHEAD = 6
BURST_END_LARGE_DATA = 8
BURST_END_SMALL_SYMBOLS_MAX = 250

# Latency by stream symbol
STREAM_BURSTS = 3
STREAM_LOOKBACK = (1, 4)
STREAM_LOOKAHEAD = (1, 3)
STREAM_MOD = (3, 3)
HARD_DECISION_SNR_DB = 30


def worst_layout(fft_size, num_layer):
    """The most data REs per symbol that the capacity rules allow: every
    subcarrier allocated in 32-subcarrier clusters and one pilot per row,
    layer 0 on even rows and layer 1 (or layer 0 again) on odd rows, so
    N - N/32 data REs."""
    size = WORST_CLUSTER_SIZE
    layout = two_layer_layout(fft_size, fft_size // size, cluster_size=size, first_sc=0)
    layout.pattern = np.full((2, size), RE_DATA, dtype=np.int64)
    layout.pattern[0, WORST_PILOTS[0]] = RE_PILOT0
    layout.pattern[1, WORST_PILOTS[1]] = RE_PILOT0 + num_layer - 1
    return layout


def sixteen_layout(fft_size, num_clusters, num_layer):
    """Clusters of 16 from subcarrier 0, two pilots per layer and row."""
    if num_layer == 2:
        return two_layer_layout(fft_size, num_clusters, first_sc=0)
    return comb_layout(fft_size, num_clusters, 1, first_sc=0)


def densest_mod(num_layer):
    return (3, 3) if num_layer == 2 else (3, 0)


def frame_figures(figures, number, burst_end=False):
    """(symbol, periods) of every data symbol of frame number, counted from
    symbol period n + LA, or with burst_end from the last sample of the
    burst's last symbol where n + LA lies past it."""
    return [(symbol, clipped if burst_end else periods) for frame, symbol, periods, clipped in figures if frame == number]


def worst_of(values):
    symbol, periods = max(values, key=lambda value: value[1])
    return f"{periods:.3f} (symbol {symbol})"


def lateness(values):
    """Late symbols of a frame and the span over which they fall, in data
    symbols from the frame's first."""
    late = [position for position, (_, periods) in enumerate(values) if periods > TARGET_PERIODS]
    if not late:
        return f"none of {len(values)} late"
    return f"{len(late)} of {len(values)} late, data symbols {late[0]} to {late[-1]}"


async def run_and_check(env, frames):
    """Receive frames back to back with the sink always ready, check every
    LLR against the bit-true model, and return the latency figures with the
    packets and the stream."""
    channel = ChannelConfig(snr_db=30, seed=SEED)
    stream, _ = top.make_stream(env, frames, [channel])
    stream, packets = await top.run_frames(
        env, frames, [channel], preload=True, stream=stream, budget=top.stream_budget(stream, frames)
    )
    assert await top.no_drop_events(env) == {}
    await top.check_frames_against_bittrue(env, packets, stream)
    return top.latency_figures(env, packets, stream), packets, stream


def fft_waits(env, packets, stream, probe, number):
    """Per data symbol of frame number, the time from the accept of its own
    last sample to the end of its last window into the FFT, in symbol
    periods of the frame."""
    stream_frame = stream.frames[number]
    frame = stream_frame.frame
    count = (packets[0].frame_count + number) & 0xFF
    period_ns = 4 * frame.symbol_length * top.CORE_PERIOD_NS
    waits = {}
    for packet in packets:
        if not packet.eos or packet.frame_count != count:
            continue
        start = stream_frame.offset + int(stream_frame.signal.symbol_start[packet.symbol]) + top.stream_delay(stream)
        last = env.accept_times[start + frame.symbol_length - 1]
        waits[packet.symbol] = (probe.times[(count, packet.symbol)]["fft_in"] - last) / period_ns
    return waits


def assert_target(figures, text):
    worst = max(periods for _, _, periods, _ in figures)
    assert worst <= TARGET_PERIODS, f"latency above {TARGET_PERIODS} symbol periods: {text}"


# ----------------------------------------------------------------------------
# Latency by stream symbol
# ----------------------------------------------------------------------------
def pilot_rows_layout(fft_size, rows):
    """Every 16-subcarrier cluster allocated from subcarrier 0, PERIOD 2,
    with the pilots of each row given as (position, layer) pairs."""
    layout = two_layer_layout(fft_size, fft_size // 16, first_sc=0)
    pattern = np.full((2, 16), RE_DATA, dtype=np.int64)
    for row, pilots in enumerate(rows):
        for position, layer in pilots:
            pattern[row, position] = RE_PILOT0 + layer
    layout.pattern = pattern
    return layout


# Cases: FFT size, FIT_MODE, pilots of rows 0 and 1, burst lengths, SNR
STREAM_CASES = {
    "fit1-224": (8, FIT_LINEAR, (((2, 0), (10, 1)), ((6, 0), (13, 1))), (2, 5), 45),
    "snr12-96": (7, FIT_TIME, (((1, 0), (9, 0), (5, 1), (13, 1)),) * 2, (2, 5), 12),
    "odd-free-128": (7, FIT_TIME, (((3, 0), (11, 1)), ()), (2, 5), 45),
    "one-pilot-120": (7, FIT_TIME, (((3, 0),), ((11, 1),)), (5, 7), 45),
}


def stream_case_frames(name, num_layer):
    """Three measured frames of one burst each, a continued skip-only frame
    after them, and the frame whose tables every one of them loads.

    LB and LA are registers of the frame set, so every burst has a frame of
    its own, with LB, LA and its length drawn from the seed. The frames
    follow one another faster than a table bank can be rewritten, so they
    share one schedule table (leading skip symbols and the longest burst,
    cut by NUM_SYMBOLS) and one weight set for the largest LB and LA. Each
    burst therefore ends with its frame rather than by BURST_END. Every
    frame leads with as many skip symbols as the largest LA decrease and the
    last LA need, at least one, so no start is rejected and the continued
    frame holds the reference symbol of every measured one."""
    fft_log2, fit_mode, rows, lengths, _ = STREAM_CASES[name]
    rng = random.Random(SEED * 1000 + list(STREAM_CASES).index(name))
    draws = [
        (rng.randint(*lengths), rng.randint(*STREAM_LOOKBACK), rng.randint(*STREAM_LOOKAHEAD))
        for _ in range(STREAM_BURSTS)
    ]
    lookaheads = [lookahead for _, _, lookahead in draws]
    decrease = max(before - after for before, after in zip(lookaheads, lookaheads[1:]))
    skips = max(1, decrease, lookaheads[-1])
    burst = data_burst(lengths[1], mod=STREAM_MOD)
    burst[-1].burst_end = False
    template = skip_symbols(skips) + burst
    layout = pilot_rows_layout(1 << fft_log2, rows)

    def frame(count, lookback, lookahead):
        return Frame(
            fft_log2=fft_log2,
            guard=GUARD_N32,
            layout=layout,
            symbols=template[:count],
            num_layer=num_layer,
            fit_mode=fit_mode,
            lookback=lookback,
            lookahead=lookahead,
        )

    frames = [frame(skips + length, lookback, lookahead) for length, lookback, lookahead in draws]
    frames.append(frame(skips, draws[-1][1], draws[-1][2]))
    table_frame = frame(len(template), max(d[1] for d in draws), max(lookaheads))
    return frames, table_frame


def share_tables(env, table_frame):
    """Every frame set of the environment loads the tables of table_frame
    and keeps its own registers."""
    own_setup = env.setup

    def setup(frame, *args, **kwargs):
        made = own_setup(frame, *args, **kwargs)
        made.tables = own_setup(table_frame, *args, **kwargs).tables
        return made

    env.setup = setup


def stream_latencies(env, packets, stream, measured):
    """Latency of every data symbol of the first measured frames, in core
    clocks and in symbol periods of the symbol's own frame. The reference
    of data symbol n is the last sample, accepted on the last antenna, of
    the (n + LA)-th symbol of the received stream, counted over every frame
    and whatever that symbol is. A reference past the stimulus fails the
    test, because the continued frame must hold it. Returns a list of
    (frame number, symbol, clocks, periods, reference symbol as (frame
    number, symbol), reference time in ns)."""
    delay = top.stream_delay(stream)
    ends = []
    places = []
    position = {}
    for number, stream_frame in enumerate(stream.frames):
        for index in range(len(stream_frame.frame.symbols)):
            position[(number, index)] = len(ends)
            places.append((number, index))
            start = stream_frame.offset + int(stream_frame.signal.symbol_start[index]) + delay
            ends.append(start + stream_frame.frame.symbol_length - 1)
    first = packets[0].frame_count
    figures = []
    for packet in packets:
        number = (packet.frame_count - first) & 0xFF
        if not packet.eos or number >= measured:
            continue
        frame = stream.frames[number].frame
        reference = position[(number, packet.symbol)] + frame.lookahead
        assert reference < len(ends), f"frame {number} symbol {packet.symbol}: reference symbol past the stimulus"
        assert ends[reference] < len(env.accept_times), "sample monitor missed beats"
        reference_ns = env.accept_times[ends[reference]]
        clocks = (packet.time_ns - reference_ns) / top.CORE_PERIOD_NS
        periods = clocks / (4 * frame.symbol_length)
        figures.append((number, packet.symbol, clocks, periods, places[reference], reference_ns))
    return figures


def of_frame_count(count):
    return lambda packet: packet.frame_count == count


def reference_kind(stream, place):
    number, index = place
    kind = ("skip", "data", "preamble")[stream.frames[number].frame.symbols[index].kind]
    return f"{kind} symbol {index} of frame {number}"


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
@top.top_test
async def worst_allocation(dut):
    """One size (MRX_FFT_LOG2) at G = N/32 with the worst allocation, two
    256-QAM layers (one in the small build), LB 4, LA 1 and the sink always
    ready. Every LLR equals the bit-true model, and the last LLR of every
    symbol n leaves within two symbol periods after the last sample of
    symbol period n + LA. With MRX_BURST_END set, the last symbol of the
    burst must also leave within two symbol periods of its own last sample,
    because the fit has no lookahead symbol past the burst."""
    env = top.TopEnv(dut, memory=False)
    await env.reset()
    fft_log2 = top.frame_size()
    frame = Frame(
        fft_log2=fft_log2,
        guard=GUARD_N32,
        layout=worst_layout(1 << fft_log2, env.num_layer),
        symbols=skip_symbols(1) + data_burst(6 if fft_log2 < 11 else 3, mod=densest_mod(env.num_layer)),
        num_layer=env.num_layer,
        lookback=4,
        lookahead=1,
    )
    figures, _, _ = await run_and_check(env, [frame])
    values = frame_figures(figures, 0)
    last = frame_figures(figures, 0, burst_end=True)[-1][1]
    data = (1 << fft_log2) - (1 << fft_log2) // WORST_CLUSTER_SIZE
    text = f"{data} data REs, G = N/32: " + " ".join(f"{periods:.3f}" for _, periods in values)
    text += f" (last from its own end {last:.3f})"
    top.report_figure(dut, f"worst-allocation latency at {1 << fft_log2} points (symbol periods)", text)
    assert_target(figures, text)
    if os.environ.get("MRX_BURST_END"):
        assert last <= TARGET_PERIODS, f"last symbol of the burst above {TARGET_PERIODS} symbol periods: {text}"


@top.top_test
async def size_decrease(dut):
    """A continued frame of MRX_LARGE_LOG2 points (G = N/8, three data
    symbols, four clusters of 16), then a 128-point frame at guard
    MRX_SMALL_GUARD with 96 data symbols, LB 2 and LA 1 in both, every
    antenna. Every LLR equals the bit-true model, and every symbol of both
    frames meets the latency target."""
    env = top.TopEnv(dut, memory=False)
    await env.reset()
    large_log2 = int(os.environ.get("MRX_LARGE_LOG2", "11"))
    small_guard = int(os.environ.get("MRX_SMALL_GUARD", "0"))
    mod = densest_mod(env.num_layer)
    large = Frame(
        fft_log2=large_log2,
        guard=DECREASE_LARGE_GUARD,
        layout=sixteen_layout(1 << large_log2, DECREASE_LARGE_CLUSTERS, env.num_layer),
        symbols=skip_symbols(1) + data_burst(DECREASE_LARGE_DATA, mod=mod),
        num_layer=env.num_layer,
        lookback=2,
        lookahead=1,
    )
    small = top.default_frame(7, env.num_layer, bursts=(DECREASE_SMALL_DATA,), lookback=2, lookahead=1, guard=small_guard)
    probe = top.StageProbe(dut)
    figures, packets, stream = await run_and_check(env, [large, small])
    probe.task.cancel()
    values = frame_figures(figures, 1)
    waits = fft_waits(env, packets, stream, probe, 1)
    unwaited = [(symbol, periods - waits[symbol]) for symbol, periods in values]
    text = (
        f"{1 << large_log2} to 128 points, small G = N/{4 << small_guard}: worst {worst_of(values)}, "
        f"{lateness(values)}, first {values[0][1]:.3f}, last {values[-1][1]:.3f}; "
        f"worst wait from the last sample to the FFT {max(waits.values()):.3f}, "
        f"worst less that wait {worst_of(unwaited)}; large frame worst {worst_of(frame_figures(figures, 0))}"
    )
    top.report_figure(dut, "latency after a size decrease (symbol periods)", text)
    assert_target(figures, text)


@top.top_test
async def burst_end(dut):
    """A frame of N_max points (G = N/8, every cluster of 16 allocated with
    four pilots in every row, LB 7, LA 6, eight 256-QAM data symbols ending
    the burst), continued by a 128-point frame at G = N/32 with the same LB
    and LA. Every LLR equals the bit-true model, and every symbol of both
    frames meets the latency target counted to the last sample of symbol
    n + LA or, where that lies past the burst, of the burst's last symbol,
    because the fit has no lookahead symbol past a burst."""
    env = top.TopEnv(dut, memory=False)
    await env.reset()
    large_log2 = 12 if env.num_ant == 4 else 11
    size = 1 << large_log2
    large = Frame(
        fft_log2=large_log2,
        guard=1,
        layout=comb_layout(size, size // 16, env.num_layer, first_sc=0),
        symbols=skip_symbols(1) + data_burst(BURST_END_LARGE_DATA, mod=densest_mod(env.num_layer)),
        num_layer=env.num_layer,
        lookback=BURST_END_LOOKBACK,
        lookahead=BURST_END_LOOKAHEAD,
    )

    # The small frame lasts past symbol period n + LA of every large symbol,
    # which latency_figures needs even where it counts from the burst end
    small_length = 128 + 128 // 32
    count = min(BURST_END_SMALL_SYMBOLS_MAX, math.ceil(BURST_END_LOOKAHEAD * large.symbol_length / small_length) + 8)
    small = top.default_frame(
        7, env.num_layer, bursts=(count,), lookback=BURST_END_LOOKBACK, lookahead=BURST_END_LOOKAHEAD, guard=GUARD_N32
    )
    figures, _, _ = await run_and_check(env, [large, small])
    tail = frame_figures(figures, 0, burst_end=True)
    after = frame_figures(figures, 1, burst_end=True)
    text = (
        f"{size} points then 128 at G = N/32, LA 6, counted from the burst end: large frame worst {worst_of(tail)}, "
        f"{lateness(tail)} ("
        + " ".join(f"{periods:.3f}" for _, periods in tail)
        + f"); 128-point frame worst {worst_of(after)}, {lateness(after)}; "
        f"counted from n + LA, large frame worst {worst_of(frame_figures(figures, 0))}"
    )
    top.report_figure(dut, "latency at a burst end (symbol periods)", text)
    worst = max(periods for _, periods in tail + after)
    assert worst <= TARGET_PERIODS, f"latency above {TARGET_PERIODS} symbol periods: {text}"


@top.top_test
async def stream_symbol_latency(dut):
    """Case MRX_STREAM_CASE of STREAM_CASES in the large build: three bursts
    of 256-QAM on two layers, each in a frame of its own with LB 1 to 4 and
    LA 1 to 3 from the seed, at G = N/32 with every cluster of 16 allocated,
    followed by a continued frame of skip symbols, the sink always ready.
    Every LLR equals the bit-true model, and above 30 dB every hard decision
    equals the sent bit. The last LLR of every data symbol n leaves within
    two symbol periods of its frame after the last sample of the (n + LA)-th
    symbol of the received stream."""
    env = top.TopEnv(dut, memory=False)
    await env.reset()
    name = os.environ["MRX_STREAM_CASE"]
    snr_db = STREAM_CASES[name][4]
    frames, table_frame = stream_case_frames(name, env.num_layer)
    share_tables(env, table_frame)
    measured = len(frames) - 1
    channel = ChannelConfig(snr_db=snr_db, seed=SEED)
    stream, _ = top.make_stream(env, frames, [channel])
    path = top.PathProbe(dut, env.num_ant)
    stream, packets = await top.run_frames(
        env, frames, [channel], preload=True, stream=stream, budget=top.stream_budget(stream, frames)
    )
    path.task.cancel()
    path.resolve()

    # worst symbol, its path and every symbol, reported ahead of the checks
    await env.feeding_done()
    figures = stream_latencies(env, packets, stream, measured)
    assert len(figures) == sum(top.data_symbol_count(frame) for frame in frames[:measured])
    number, symbol, clocks, periods, place, reference_ns = max(figures, key=lambda figure: figure[3])
    frame = frames[number]
    period = 4 * frame.symbol_length
    bursts = ", ".join(
        f"{top.data_symbol_count(f)} symbols LB {f.lookback} LA {f.lookahead}" for f in frames[:measured]
    )
    case = f"{name}, {1 << frame.fft_log2} points, G = N/32, {snr_db} dB, bursts of {bursts}"
    text = (
        f"worst {clocks:.0f} clocks = {periods:.3f} symbol periods (frame {number} symbol {symbol}, reference "
        f"{reference_kind(stream, place)}), target {2 * period} clocks; every symbol "
        + " ".join(f"{f}.{s} {p:.3f}" for f, s, _, p, _, _ in figures)
    )
    top.report_figure(dut, f"stream-symbol latency of {case}", text)
    count = (packets[0].frame_count + number) & 0xFF
    events = sorted(path.times.get((count, symbol), {}).items(), key=lambda item: item[1])
    steps = ", ".join(f"{event} {(time - reference_ns) / top.CORE_PERIOD_NS:.0f}" for event, time in events)
    top.report_figure(dut, f"path of the worst symbol of {name}, clocks after its reference sample", steps)

    # drops, frame starts, LLRs and hard decisions
    assert await top.no_drop_events(env) == {}
    assert await env.firmware.event_count(top.EVT_REJECT) == 0, "a frame start was rejected"
    await top.check_frames_against_bittrue(env, packets, stream)
    assert await env.firmware.event_count(top.EVT_FRAME_START) == len(frames), "the continued frame did not start"
    if snr_db > HARD_DECISION_SNR_DB:
        first = packets[0].frame_count
        for index in range(measured):
            count = (first + index) & 0xFF
            seen = top.check_hard_decisions(packets, stream.frames[index], of_frame_count(count))
            assert seen == set(stream.frames[index].signal.bits), f"frame {index}: symbols without LLRs"
    late = [f"{f}.{s} {p:.3f}" for f, s, _, p, _, _ in figures if p > TARGET_PERIODS]
    assert not late, f"latency above {TARGET_PERIODS} symbol periods at {', '.join(late)}: {text}"


# ----------------------------------------------------------------------------
# pytest entries
# ----------------------------------------------------------------------------
def run_latency(testcase, build, fft_log2=7, extra_env=None):
    top.run_top(testcase, build, fft_log2, extra_env=extra_env, module=sys.modules[__name__])


WORST_CASES = [("large", size) for size in (8, 9, 10)] + [("small", size) for size in (8, 9, 10)]
WORST_CASES += [pytest.param(build, size, marks=pytest.mark.long) for build, size in (("large", 11), ("large", 12), ("small", 11))]


@pytest.mark.parametrize("build,fft_log2", WORST_CASES)
def test_worst_allocation(build, fft_log2):
    run_latency("worst_allocation", build, fft_log2)


@pytest.mark.xfail(
    strict=True,
    reason=(
        "latency target missed by the last symbol of a burst, counted from its own last sample, at 256 points "
        "with the worst allocation (G = N/32, LB 4, LA 1, every antenna): 2.413 symbol periods"
    ),
)
def test_worst_allocation_burst_end():
    run_latency("worst_allocation", "large", 8, extra_env={"MRX_BURST_END": "1"})


DECREASE_MISSED = {
    "large": "69 of 96 late, worst 15.19 symbol periods, worst wait for the FFT 14.70, less that wait at most 0.70",
    "small": "11 of 96 late, worst 7.99 symbol periods, worst wait for the FFT 7.88, less that wait at most 0.70",
}
DECREASE_CASES = [
    pytest.param(
        build,
        marks=pytest.mark.xfail(
            strict=True,
            reason=(
                "latency target missed after a size decrease from 2048 to 128 points (G = N/4, LB 2, LA 1, "
                f"every antenna), because the small windows wait for the one shared FFT: {missed}"
            ),
        ),
    )
    for build, missed in DECREASE_MISSED.items()
]


@pytest.mark.parametrize("build", DECREASE_CASES)
def test_size_decrease(build):
    run_latency("size_decrease", build, extra_env={"MRX_LARGE_LOG2": "11", "MRX_SMALL_GUARD": "0"})


@pytest.mark.long
@pytest.mark.xfail(
    strict=True,
    reason=(
        "latency target missed after a size decrease from 4096 to 128 points (G = N/32, LB 2, LA 1, every antenna), "
        "because the small windows wait for the one shared FFT: all 96 late, worst 38.45 symbol periods for the "
        "first, 35.86 for the 96th, worst wait for the FFT 37.63, less that wait at most 0.83"
    ),
)
def test_size_decrease_4096():
    run_latency("size_decrease", "large", extra_env={"MRX_LARGE_LOG2": "12", "MRX_SMALL_GUARD": str(GUARD_N32)})


BURST_END_MISSED = {
    "large": "4096 points, 6 of 8 large symbols late, worst 4.27 for the last; the 128-point frame after it, "
    "all 218 late, worst 141.27",
    "small": "2048 points, 4 of 8 large symbols late, worst 3.05 for the last; the 128-point frame after it, "
    "73 of 113 late, worst 45.62",
}
BURST_END_CASES = [
    pytest.param(
        build,
        marks=pytest.mark.xfail(
            strict=True,
            reason=(
                "latency target missed at the end of an N_max burst (G = N/8, LB 7, LA 6, every cluster of 16 with "
                "four pilots per row) followed by a 128-point frame at G = N/32, counted from the burst's last "
                f"symbol, because the fits of the burst's last LA symbols run one after another: {missed} "
                "symbol periods, the 128-point frame also after the size decrease"
            ),
        ),
    )
    for build, missed in BURST_END_MISSED.items()
]


@pytest.mark.long
@pytest.mark.parametrize("build", BURST_END_CASES)
def test_burst_end(build):
    run_latency("burst_end", build)


# The first H beat of a symbol with 120 or 128 data REs comes too late for
# the 2 D clocks of the LLR port (Malambo-RX Interface Datasheet, section
# 10.7.11).
STREAM_MISSED = {
    "odd-free-128": "2.051 symbol periods (1,083 clocks, target 1,056) on a pilot-free odd symbol with 128 data REs",
    "one-pilot-120": "2.021 symbol periods (1,067 clocks, target 1,056) with 120 data REs",
}
STREAM_CASE_PARAMS = [
    pytest.param(
        case,
        marks=[pytest.mark.xfail(strict=True, reason=f"missed latency target: {STREAM_MISSED[case]}")]
        if case in STREAM_MISSED
        else [],
    )
    for case in STREAM_CASES
]


@pytest.mark.parametrize("case", STREAM_CASE_PARAMS)
def test_stream_symbol_latency(case):
    run_latency("stream_symbol_latency", "large", STREAM_CASES[case][0], extra_env={"MRX_STREAM_CASE": case})
