# ============================================================================
# test_top_rules.py : top-level tests of events, patterns and frame ends
# ============================================================================

import os
import sys
from dataclasses import replace
from pathlib import Path

import numpy as np
import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent))
sys.path.insert(0, str(HERE))

import cocotb  # noqa: E402
from cocotb.triggers import ClockCycles  # noqa: E402

import test_top as top  # noqa: E402
import test_top_edges as edges  # noqa: E402
import test_top_ml as tml  # noqa: E402
from model.bittrue.chain import BitTrueChain  # noqa: E402
from model.channel import ChannelConfig  # noqa: E402
from model.frame import (  # noqa: E402
    FIT_ML,
    KIND_SKIP,
    RE_DATA,
    RE_PILOT0,
    RE_PILOT1,
    Frame,
    Layout,
    data_burst,
    skip_symbols,
    two_layer_layout,
    worked_layout,
)

SEED = top.SEED
EVT_FRAME_END = 16
EVENT_COUNT = 20
EVENT_ALL = (1 << EVENT_COUNT) - 1
IDLE_CLOCKS = 5000
TAIL_PERIODS = 20


def frame_size():
    return int(os.environ.get("MRX_FFT_LOG2", "7"))


def fit_mode():
    return int(os.environ.get("MRX_FIT_MODE", "0"))


async def settle(env, clocks=2000):
    """Wait until the stream has been taken and the frame has ended."""
    await env.feeding_done()
    while not await env.firmware.event_count(EVT_FRAME_END):
        await ClockCycles(env.dut.clk, 200)
    await ClockCycles(env.dut.clk, clocks)


async def irq_after(env, clocks=16):
    await ClockCycles(env.dut.clk, clocks)
    return int(env.dut.irq.value)


def frame_records(packets, frame_count):
    return [
        (p.symbol, p.cluster, p.layer, p.eos, p.erase, p.user, len(p.llrs)) for p in packets if p.frame_count == frame_count
    ]


# ----------------------------------------------------------------------------
# RANK event
# ----------------------------------------------------------------------------
def rank_frame(fft_log2, num_layer):
    """One data symbol between skips. The large build sends both layers'
    pilots, the small one a single layer."""
    size = 1 << fft_log2
    if num_layer == 2:
        layout = two_layer_layout(size, max(1, (size * 3 // 4) // 16))
    else:
        layout = worked_layout(size, max(1, (size * 3 // 4) // 14))
    return Frame(
        fft_log2=fft_log2,
        guard=1,
        layout=layout,
        symbols=skip_symbols(1) + data_burst(1, mod=(1, 1)) + skip_symbols(1),
        num_layer=num_layer,
    )


@top.top_test
async def rank_event(dut):
    """Every RE of one data symbol rank-deficient: in the large build one
    active antenna under two layers, in the small build a data symbol of
    zero samples with NOISE_FLOOR 0, so D = 0. EVENT_COUNT[RANK] equals the
    model's count of rank-deficient REs, no counter grows over idle clocks,
    a write of one clears EVENT_STATUS.RANK and irq follows EVENT_STATUS AND
    EVENT_MASK."""
    env = top.TopEnv(dut, memory=False)
    await env.reset()
    frame = rank_frame(frame_size(), env.num_layer)
    stream, sync = top.make_stream(env, [frame], [ChannelConfig(profile="flat", snr_db=40, static=True, seed=SEED)])
    stream_frame = stream.frames[0]
    if env.num_layer == 2:
        antennas = [0]
        await env.firmware.write(env.regs["ANT_ACTIVE"], 1)
    else:
        antennas = list(range(env.num_ant))
        env.noise_floor = 0
        start = stream_frame.offset + int(stream_frame.signal.symbol_start[1]) + top.stream_delay(stream)
        stream.received[:, start : start + frame.symbol_length] = 0
    await edges.start_on_antennas(env, stream, sync, sum(1 << ant for ant in antennas))
    env.stream = stream
    env.feed(stream.received)
    watchdog = cocotb.start_soon(env.watchdog(top.stream_budget(stream, [frame])))
    packets = await env.collect(top.data_symbol_count(frame), top.modulation_lookup([frame]))
    watchdog.cancel()
    await settle(env)

    # model count of rank-deficient REs
    shift = await top.frame_start_shift(env, stream, stream_frame)
    assert shift == 0, f"frame start found {shift} samples from the model's"
    samples = env.fe_samples
    window = stream_frame.window_start[1]
    assert np.all(env.fe_seen[antennas, window : window + frame.fft_size]), "fe link missed samples of the data symbol"
    chain = BitTrueChain(
        frame, len(antennas), env.frame_shift(frame), noise_floor=env.noise_floor, llr_shift=env.llr_shift
    )
    results = chain.run(samples[antennas], stream_frame.window_start)
    expected = []
    for (angle, phasor), index in zip(env.cpe, sorted(results)):
        x, y = results[index].cpe_sums
        if x == 0 and y == 0:
            assert (angle, phasor) == (0, (16384, 0)), f"symbol {index}: CPE {angle} {phasor} of zero sums"
        else:
            error = (angle - np.arctan2(y, x) * 65536 / (2 * np.pi) + 32768) % 65536 - 32768
            assert abs(error) <= top.CPE_ANGLE_TOLERANCE, f"symbol {index}: CPE angle {angle} off by {error:.2f} LSB"
        chain.equalize(results[index], phasor)
        for cluster, layer, eos, llrs in results[index].packets:
            expected.append((index, cluster, layer, eos and frame.num_layer == env.num_layer, llrs))
    rank = sum(result.rank for result in results.values())
    data_res = sum(len(result.data_sc) for result in results.values())
    dut._log.info("model: %d of %d data REs rank-deficient", rank, data_res)
    assert rank > 0, "the model finds no rank-deficient RE in the case"
    assert top.received_packets(packets, results, frame.num_layer) == expected

    # Every check runs and the faults are reported together, because one
    # stuck event source can fail all of them.
    faults = []

    # counts after the frame and after idle clocks
    before = await env.events(range(EVENT_COUNT))
    await ClockCycles(dut.clk, IDLE_CLOCKS)
    after = await env.events(range(EVENT_COUNT))
    grown = {index: (before[index], after[index]) for index in before if after[index] != before[index]}
    if before[top.EVT_RANK] != rank:
        faults.append(f"EVENT_COUNT[RANK] {before[top.EVT_RANK]} for {rank} rank-deficient REs")
    if grown:
        faults.append(f"counters grown over {IDLE_CLOCKS} idle clocks (index: before, after) {grown}")

    # sticky bit and irq
    rank_bit = 1 << top.EVT_RANK
    status = await env.firmware.read(env.regs["EVENT_STATUS"])
    if not status & rank_bit:
        faults.append(f"EVENT_STATUS {status:#x} without RANK")
    if await irq_after(env):
        faults.append("irq high with EVENT_MASK zero")
    await env.firmware.write(env.regs["EVENT_MASK"], rank_bit)
    if not await irq_after(env):
        faults.append("irq low with RANK set and unmasked")
    await env.firmware.write(env.regs["EVENT_STATUS"], rank_bit)
    status = await env.firmware.read(env.regs["EVENT_STATUS"])
    if status & rank_bit:
        faults.append(f"EVENT_STATUS {status:#x}: RANK not cleared by its write of one")
    if await irq_after(env):
        faults.append("irq high after RANK was cleared")

    # every sticky bit cleared while idle, then all unmasked
    await env.firmware.write(env.regs["EVENT_STATUS"], EVENT_ALL)
    status = await env.firmware.read(env.regs["EVENT_STATUS"])
    if status:
        faults.append(f"EVENT_STATUS {status:#x} after a write of ones while idle")
    await env.firmware.write(env.regs["EVENT_MASK"], EVENT_ALL)
    if await irq_after(env):
        faults.append("irq high with EVENT_STATUS clear")
    await env.firmware.write(env.regs["EVENT_MASK"], 0)
    assert not faults, "; ".join(faults)


# ----------------------------------------------------------------------------
# PATTERN positions at or above S
# ----------------------------------------------------------------------------
def sparse_layout(fft_size, num_layer, unvisited=None):
    """16-subcarrier clusters with P = 2: layer 0 at position 2 on even rows
    and 6 on odd rows, and layer 1 at 10 and 13 in a two-layer layout."""
    size = 16
    clusters = max(1, (fft_size * 3 // 4) // size)
    pattern = np.full((2, size), RE_DATA, dtype=np.int64)
    pattern[0, 2] = RE_PILOT0
    pattern[1, 6] = RE_PILOT0
    if num_layer == 2:
        pattern[0, 10] = RE_PILOT1
        pattern[1, 13] = RE_PILOT1
    rng = np.random.default_rng(5)
    return Layout(
        cluster_size=size,
        first_sc=(fft_size - clusters * size) // 2,
        num_clusters=clusters,
        allocated=np.ones(clusters, dtype=bool),
        period=2,
        pattern=pattern,
        pilot_seq=rng.integers(0, 8, size=(4, 2, fft_size)),
        boost=(4.0 / 3.0, 4.0 / 3.0),
        unvisited=unvisited,
    )


@top.top_test
async def pattern_unvisited(dut):
    """Two frames of the same layout back to back, the first in bank 0 with
    random types (data, null and pilots of both layers) at PATTERN positions
    S to 31 of every row, the second in bank 1 with those positions data.
    Both frames give the same packet records, no erasure and no drop, and
    every LLR equals the bit-true model, which never visits those positions."""
    env = top.TopEnv(dut, memory=False)
    await env.reset()
    size = 1 << frame_size()
    unvisited = np.random.default_rng(SEED).integers(0, 4, size=(4, 16))
    frames = []
    for types in (unvisited, None):
        frames.append(
            Frame(
                fft_log2=frame_size(),
                guard=1,
                layout=sparse_layout(size, env.num_layer, types),
                symbols=skip_symbols(1) + data_burst(5, mod=(1, 1)) + skip_symbols(1),
                num_layer=env.num_layer,
                fit_mode=fit_mode(),
            )
        )
    config = ChannelConfig(snr_db=30, seed=SEED)
    stream, packets = await top.run_frames(env, frames, [config], preload=True)
    await settle(env)

    # records and events of both frames
    first = packets[0].frame_count
    records = [frame_records(packets, (first + number) & 0xFF) for number in range(2)]
    erased = sorted({(p.frame_count, p.symbol, p.cluster) for p in packets if p.erase})
    assert not erased, f"erased (frame count, symbol, cluster) {erased}"
    assert records[0] == records[1], "packet records differ between the frames"
    events = await env.events([top.EVT_CP_DROP, top.EVT_MAP_DROP, top.EVT_ERASE, top.EVT_RANK])
    assert events[top.EVT_ERASE] == 0 and events[top.EVT_CP_DROP] == 0 and events[top.EVT_MAP_DROP] == 0, events

    # every LLR and the RANK count against the model, frame by frame
    samples = await top.front_end_samples(env, stream)
    shift = await top.frame_start_shift(env, stream, stream.frames[0])
    assert shift == 0, f"frame start found {shift} samples from the model's"
    used = 0
    rank = 0
    kept_noise = {}
    faults = []
    for number, stream_frame in enumerate(stream.frames):
        frame = stream_frame.frame
        cpe = env.cpe[used:]
        used += top.data_symbol_count(frame)
        try:
            _, results, expected = top.bittrue_packets(
                env, samples, stream_frame, env.frame_shift(frame), env.llr_shift, env.noise_floor, cpe, kept_noise=kept_noise
            )
        except AssertionError as error:
            faults.append(f"frame {number}: {error}")
            continue
        rank += sum(result.rank for result in results.values())
        got = top.received_packets(packets, results, frame.num_layer, (first + number) & 0xFF)
        wrong = sum(1 for seen, want in zip(got, expected) if seen != want) + abs(len(got) - len(expected))
        if wrong:
            faults.append(f"frame {number}: {wrong} of {len(expected)} packets differ from the model")
    assert not faults, "; ".join(faults)
    assert events[top.EVT_RANK] == rank, f"EVENT_COUNT[RANK] {events[top.EVT_RANK]} for {rank} rank-deficient REs"


# ----------------------------------------------------------------------------
# Frame that ends in a skip symbol without BURST_END
# ----------------------------------------------------------------------------
def open_tail(frame):
    """Clear BURST_END of the last data symbol of a frame that ends in skip
    symbols."""
    last = max(index for index, symbol in enumerate(frame.symbols) if symbol.kind != KIND_SKIP)
    assert last < len(frame.symbols) - 1 and frame.symbols[last].burst_end
    frame.symbols[last].burst_end = False
    return frame


def skip_tail_frame(fft_log2, num_layer, lookahead, skips=1):
    size = 1 << fft_log2
    if num_layer == 2:
        layout = two_layer_layout(size, max(1, (size * 3 // 4) // 16))
    else:
        layout = worked_layout(size, max(1, (size * 3 // 4) // 14))
    frame = Frame(
        fft_log2=fft_log2,
        guard=1,
        layout=layout,
        symbols=skip_symbols(1) + data_burst(5, mod=(1, 1)) + skip_symbols(skips),
        num_layer=num_layer,
        lookback=2,
        lookahead=lookahead,
    )
    return open_tail(frame)


async def receive_with_tail(env, frames):
    """Frames back to back, every one but the last with CONTINUE set, and
    TAIL_PERIODS symbol periods of silence after them. Returns the stream
    and the packets."""
    stream, _ = top.make_stream(env, frames, [ChannelConfig(profile="flat", snr_db=30, static=True, seed=SEED)])
    silence = np.zeros((env.num_ant, TAIL_PERIODS * frames[-1].symbol_length), dtype=stream.received.dtype)
    stream = replace(stream, received=np.concatenate([stream.received, silence], axis=1))
    budget = top.stream_budget(stream, frames)
    stream, packets = await top.run_frames(env, frames, [], preload=True, stream=stream, budget=budget)
    return stream, packets


async def check_latency_and_inflight(env, packets, stream):
    figures = top.latency_figures(env, packets, stream)
    text = " ".join(f"{number}.{symbol}:{periods:.3f}" for number, symbol, periods, _ in figures)
    top.report_figure(env.dut, "latency of frames ending in a skip symbol (frame.symbol:periods)", text)
    assert max(periods for _, _, periods, _ in figures) <= 2.0, f"latency above 2 symbol periods, {text}"
    await settle(env, 500)
    inflight = await env.firmware.read(env.regs["INFLIGHT"])
    assert inflight == 0, f"INFLIGHT {inflight:#x} after the frame"


@top.top_test
async def skip_tail(dut):
    """A burst with BURST_START and no BURST_END, followed by the skip
    symbols that end the frame. Every LLR leaves, equal to the bit-true
    model, within two symbol periods after the last sample of symbol
    period n + LA, and INFLIGHT returns to zero."""
    env = top.TopEnv(dut, memory=False)
    await env.reset()
    lookahead = int(os.environ.get("MRX_LA", "2"))
    skips = int(os.environ.get("MRX_TAIL_SKIPS", "1"))
    frame = skip_tail_frame(frame_size(), env.num_layer, lookahead, skips)
    stream, packets = await receive_with_tail(env, [frame])
    await top.check_against_bittrue(
        env, packets, stream, stream.frames[0], env.frame_shift(frame), env.llr_shift, env.noise_floor
    )
    await check_latency_and_inflight(env, packets, stream)


@top.top_test
async def skip_tail_continued(dut):
    """The frame of skip_tail followed by a continued frame of one burst of
    three symbols. The LLRs of the first frame must not wait for the second
    frame's fits, and every LLR of both frames equals the bit-true model."""
    env = top.TopEnv(dut, memory=False)
    await env.reset()
    lookahead = int(os.environ.get("MRX_LA", "2"))
    first = skip_tail_frame(frame_size(), env.num_layer, lookahead)
    second = replace(first, symbols=skip_symbols(1) + data_burst(3, mod=(1, 1)) + skip_symbols(1))
    stream, packets = await receive_with_tail(env, [first, second])
    await top.check_frames_against_bittrue(env, packets, stream)
    await check_latency_and_inflight(env, packets, stream)


@top.top_test
async def skip_tail_ml(dut):
    """The same frame end after an ML burst (FIT_MODE 2): M = 1 preamble per
    layer, four data symbols and no BURST_END, then one skip symbol."""
    env = top.TopEnv(dut, memory=False)
    await env.reset()
    frame = open_tail(tml.ml_frame(frame_size(), env.num_layer, 1, bursts=1, data_length=4))
    assert frame.fit_mode == FIT_ML
    stream, packets = await receive_with_tail(env, [frame])
    samples = await top.front_end_samples(env, stream)
    stream_frame = stream.frames[0]
    await tml.check_llrs(env, packets, stream, stream_frame, samples=samples, window_start=stream_frame.window_start)
    await check_latency_and_inflight(env, packets, stream)


# ----------------------------------------------------------------------------
# pytest entries
# ----------------------------------------------------------------------------
MODULE = sys.modules[__name__]


@pytest.mark.parametrize("build", top.BUILDS)
def test_rank_event(build):
    top.run_top("rank_event", build, 7, module=MODULE)


@pytest.mark.parametrize("build,mode", [("large", "0"), ("small", "0"), ("large", "1"), ("small", "1")])
def test_pattern_unvisited(build, mode):
    top.run_top("pattern_unvisited", build, 7, extra_env={"MRX_FIT_MODE": mode}, module=MODULE)


@pytest.mark.parametrize("build,lookahead,skips", [("large", "2", "1"), ("small", "3", "1"), ("large", "1", "1"), ("small", "2", "3")])
def test_skip_tail(build, lookahead, skips):
    top.run_top("skip_tail", build, 7, extra_env={"MRX_LA": lookahead, "MRX_TAIL_SKIPS": skips}, module=MODULE)


@pytest.mark.parametrize("build,lookahead", [("large", "2"), ("small", "3")])
def test_skip_tail_continued(build, lookahead):
    top.run_top("skip_tail_continued", build, 7, extra_env={"MRX_LA": lookahead}, module=MODULE)


@pytest.mark.parametrize("build", top.BUILDS)
def test_skip_tail_ml(build):
    top.run_top("skip_tail_ml", build, 7, module=MODULE)
