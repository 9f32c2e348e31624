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
import test_top_ml as tml  # noqa: E402
from model.firmware import FrameSetup, SyncSetup  # noqa: E402
from model.channel import ChannelConfig  # noqa: E402
from model.frame import (  # noqa: E402
    MOD_BITS,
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
FFT_STATUS_CLIPPED = 1

GATE_FE_LANE0 = 1
GATE_CP_LANE0 = 8
GATE_FFT = 12
GATE_MAP = 13
GATE_LLR = 18
DATA_PATH_GATES = {13: "MAP", 14: "LS", 15: "TFIT", 16: "FFIT", 17: "EQ", 18: "LLR"}
LANE_NAMES = ("FE", "CP")
FE_QUIET_MARGIN = 8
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


def assert_whole(packets, frame):
    """Every data symbol arrives once, with one packet per allocated cluster
    and layer of the length its modulation gives."""
    clusters, positions = report_layout(frame)
    for index, symbol in enumerate(frame.symbols):
        if symbol.kind != 1:
            continue
        group = [p for p in packets if p.symbol == index]
        assert len(group) == len(clusters) * frame.num_layer, f"symbol {index}: {len(group)} packets"
        for packet in group:
            width = MOD_BITS[symbol.mod[packet.layer]]
            assert len(packet.llrs) == positions * width, f"symbol {index} cluster {packet.cluster}: packet length"


def report_layout(frame):
    layout = frame.layout
    row = frame.burst_symbol_index()[1] % layout.period
    return layout.allocated_clusters(), int(np.sum(layout.pattern[row] == 0))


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
    stream, sync = top.make_stream(env, [frame], [ChannelConfig(profile="flat", snr_db=30, seed=SEED)])
    await top.start_acquisition(env, stream, sync)
    monitor = tml.ChannelMonitor(dut, env.num_ant, env.num_layer)
    equalizer = tml.EqualizerMonitor(dut, env.num_layer)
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
    tml.record_figure(
        f"power_sparse_allocation N={frame.fft_size}: "
        + ", ".join(f"{name} {100 * value:.1f}%" for name, value in figures.items())
    )
    over = {name: round(100 * value, 1) for name, value in figures.items() if value > POWER_TARGET}
    if os.environ.get("MRX_BITTRUE"):
        await tml.check_llrs(env, packets, stream, stream.frames[0], monitor=monitor, equalizer=equalizer)
    assert not over, f"gates enabled above 15% of cycles: {over}"
    assert_whole(packets, frame)


# ----------------------------------------------------------------------------
# Steady-state duty of sparse continued frames
# ----------------------------------------------------------------------------
DUTY_FRAMES = 3
DUTY_SYMBOLS = 10


def duty_layout(fft_size, num_layer, cluster_size, num_clusters, allocated):
    """One pilot per layer, cluster and symbol over a period of two rows,
    the layers swapping positions from row to row, and the allocated
    clusters spread over the band."""
    pattern = np.full((2, cluster_size), RE_DATA, dtype=np.int64)
    first, second = 1, 1 + cluster_size // 2
    pattern[0, first] = RE_PILOT0
    pattern[1, second] = RE_PILOT0
    if num_layer == 2:
        pattern[0, second] = RE_PILOT1
        pattern[1, first] = RE_PILOT1
    mask = np.zeros(num_clusters, dtype=bool)
    spacing = num_clusters / allocated
    mask[[int(spacing * k + spacing / 2) for k in range(allocated)]] = True
    rng = np.random.default_rng(SEED)
    return Layout(
        cluster_size=cluster_size,
        first_sc=(fft_size - num_clusters * cluster_size) // 2,
        num_clusters=num_clusters,
        allocated=mask,
        period=2,
        pattern=pattern,
        pilot_seq=rng.integers(0, 8, size=(4, 2, fft_size)),
        boost=(np.sqrt(2.0), np.sqrt(2.0)),
    )


def duty_frames(fft_log2, num_layer, guard, cluster_size, num_clusters, allocated):
    """Identical frames of one skip symbol and a burst of DUTY_SYMBOLS data
    symbols with LB = 2 and LA = 1."""
    frames = []
    for _ in range(DUTY_FRAMES):
        layout = duty_layout(1 << fft_log2, num_layer, cluster_size, num_clusters, allocated)
        frames.append(
            Frame(
                fft_log2=fft_log2,
                guard=guard,
                layout=layout,
                symbols=skip_symbols(1) + data_burst(DUTY_SYMBOLS, mod=(3, 2)),
                num_layer=num_layer,
                lookback=2,
                lookahead=1,
            )
        )
    return frames


async def first_map_take(dut, frame_count, symbol):
    """Waits for the cycle in which mrx_map takes the first antenna frame of
    a symbol."""
    while True:
        await RisingEdge(dut.clk)
        if int(dut.fft_map_valid.value) and int(dut.map_fft_ready.value) and not int(dut.fft_map_marker.value):
            desc = int(dut.fft_map_desc.value)
            if desc & 0xFF == frame_count and (desc >> 8) & 0xFF == symbol:
                return


async def measure_duty(env, period, spans):
    """Growth of every data-path GATE_COUNT over spans symbol periods, from
    the map take of the middle frame's first data symbol, so the span holds
    the map passes of exactly its data symbols. Each counter's cycles run
    from its first read to its second, so the reads in between cost nothing."""
    middle = DUTY_FRAMES // 2 + 1
    while (await env.firmware.event_count(top.EVT_FRAME_START)) < middle:
        await ClockCycles(env.dut.clk, 50)
    await first_map_take(env.dut, middle, 1)
    first = {}
    for index in sorted(DATA_PATH_GATES):
        first[index] = (await env.firmware.gate_count(index), get_sim_time("ns"))
    begin = first[min(DATA_PATH_GATES)][1]
    await ClockCycles(env.dut.clk, spans * period - int((get_sim_time("ns") - begin) / top.CORE_PERIOD_NS))
    figures = {}
    for index, name in DATA_PATH_GATES.items():
        count, time = await env.firmware.gate_count(index), get_sim_time("ns")
        cycles = (time - first[index][1]) / top.CORE_PERIOD_NS
        figures[name] = ((count - first[index][0]) & 0xFFFFFFFF) / cycles
    return figures


@top.top_test
async def power_duty_continued(dut):
    """Three continued frames of sparse allocation with the sink always
    ready: over the data symbol periods of the middle frame, with the
    pipeline full on both sides, the gates of mrx_map to mrx_llr are
    enabled on at most 15% of the cycles. The tables of every frame are
    written before the acquisition, so no table request falls in the
    measured span, and every symbol arrives whole with its hard decisions
    equal to the sent bits."""
    env = top.TopEnv(dut, memory=False)
    await env.reset()
    case = [int(x) for x in os.environ["MRX_DUTY_CASE"].split(",")]
    guard, cluster_size, num_clusters, allocated = case
    frames = duty_frames(frame_size(), env.num_layer, guard, cluster_size, num_clusters, allocated)
    period = 4 * frames[0].symbol_length
    config = ChannelConfig(profile="flat", snr_db=40, seed=SEED)
    measure = cocotb.start_soon(measure_duty(env, period, DUTY_SYMBOLS))
    stream, packets = await top.run_frames(env, frames, [config], preload=True, capture=False)
    assert measure.done(), "the measured span did not end before the last frame"
    figures = measure.result()
    text = ", ".join(f"{name} {100 * value:.1f}%" for name, value in figures.items())
    share = 100 * allocated / num_clusters
    dut._log.info("N = %d, T = %d, %d of %d clusters: %s", frames[0].fft_size, period, allocated, num_clusters, text)
    tml.record_figure(f"power_duty_continued N={frames[0].fft_size} G={frames[0].guard_size} {share:.1f}%: {text}")
    for number, stream_frame in enumerate(stream.frames):
        seen = top.check_hard_decisions(packets, stream_frame, lambda p, n=number: p.frame_count == n + 1)
        assert seen == set(stream_frame.signal.bits), f"frame {number} incomplete"
    over = {name: round(100 * value, 1) for name, value in figures.items() if value > POWER_TARGET}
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
# Tracking
# ----------------------------------------------------------------------------
TRACK_EN = 1 << 1
SYNC_TRACK_COUNT = 10
SYNC_STATE = 0
SYNC_CORRECTION = 7
STATE_FRAMING = 8
EVT_SYNC_LOST = 9


class TrackSetup(SyncSetup):
    """Acquisition words plus the tracking words of the sync section."""

    def __init__(self, *args, window=8, xc_window=16, freq_p=2, freq_i=4, step_limit=2, lost=0, **kwargs):
        super().__init__(*args, **kwargs)
        self.track = {8: window, 9: xc_window, 10: freq_p | freq_i << 4 | step_limit << 8, 11: lost}

    def control(self, framing):
        return super().control(framing) | (TRACK_EN if framing else 0)

    def words(self):
        words = super().words()
        words.update(self.track)
        return words


def tracked_offset(frame, seq_len):
    """FRAME_OFFSET of a continued frame: the start lies G + SEQ_LEN - 1
    samples before the last sequence sample of its symbol 0."""
    return -(frame.guard_size + seq_len - 1)


async def start_tracking(env, stream, sync, continue_on_loss=False, **track):
    """Acquisition on the beacon with TRACK_EN set, every later frame
    committed as a continued frame. The search is left running."""
    frames = stream.frames
    await env.configure(
        frames[0].frame, 0, sync, top.sync_frame_offset(stream, frames[0], len(sync)), follow=len(frames) > 1
    )
    await env.firmware.enable_framing(continue_on_loss)
    base = top.acquisition_setup(stream, env.num_ant)
    setup = TrackSetup(
        base.cp_window,
        base.xc_start,
        base.xc_window,
        cp_metric_shift=base.cp_metric_shift,
        ant_mask=base.ant_mask,
        **track,
    )
    await env.firmware.configure_sync(setup)
    env.start_capture(stream.received.shape[1])
    cocotb.start_soon(load_continued(env, stream, sync))


async def load_continued(env, stream, sync):
    """Commit the registers of frame k once frame k - 1 has started. Every
    frame uses the tables of bank 0, which the first frame loaded, so only
    FRAME_OFFSET and CONTINUE change and the commit is quick."""
    for number, stream_frame in enumerate(stream.frames[1:], start=1):
        while (await env.firmware.event_count(top.EVT_FRAME_START)) < number:
            await ClockCycles(env.dut.clk, 100)
        setup = FrameSetup(
            stream_frame.frame,
            0,
            env.regs,
            fft_shift=env.frame_shift(stream_frame.frame),
            frame_offset=tracked_offset(stream_frame.frame, len(sync)),
            sync=sync,
            follow=number < len(stream.frames) - 1,
        )
        for address, word in sorted(setup.registers().items()):
            await env.firmware.write(address, word)
        await env.firmware.commit()


class StepMonitor:
    """Timing steps requested by mrx_sync, with the fe index of the request."""

    def __init__(self, dut):
        self.dut = dut
        self.steps = []
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        dut = self.dut
        index = 0
        while True:
            await RisingEdge(dut.clk)
            if int(dut.fe_valid.value):
                index = int(dut.fe_index.value)
            if int(dut.rst_n.value) and int(dut.sync_step_valid.value):
                step = int(dut.sync_step.value)
                self.steps.append((index, 1 if step == 1 else -1))


def symbol_offsets(stream, step_log):
    """Window shift of every symbol of every frame from the requested steps.
    A request seen while the tracker is in symbol m is applied by mrx_cp at
    the end of symbol m, so it moves every later symbol."""
    delay = top.stream_delay(stream)
    starts = []
    for number, stream_frame in enumerate(stream.frames):
        for index in range(len(stream_frame.frame.symbols)):
            starts.append((number, index, stream_frame.offset + int(stream_frame.signal.symbol_start[index]) + delay))
    shift = np.zeros(len(starts), dtype=np.int64)
    for fe_index, step in step_log:
        current = max(k for k, (_, _, s) in enumerate(starts) if s + shift[k] <= fe_index)
        shift[current + 1 :] += step
    out = {}
    for k, (number, index, _) in enumerate(starts):
        out.setdefault(number, {})[index] = int(shift[k])
    return out


def step_segments(frame, offsets):
    """Bursts split where the window moved, with STEP_ACC of every symbol."""
    spans = []
    step_acc = [0] * len(frame.symbols)
    for first, last in frame.bursts():
        start = first
        for index in range(first, last + 1):
            step_acc[index] = max(-8, min(7, offsets[index] - offsets[first]))
            if index > first and offsets[index] != offsets[index - 1]:
                spans.append((start, index - 1))
                start = index
        spans.append((start, last))
    return spans, step_acc


async def tracked_samples(env, stream):
    """fe samples of the whole stream. The NCO word changes every symbol
    under tracking, so the derotation check of test_top does not apply."""
    await env.feeding_done()
    await ClockCycles(env.dut.clk, 200)
    count = stream.received.shape[1]
    assert np.all(env.fe_seen[:, :count]), "fe link missed sample periods"
    return env.fe_samples[:, :count]


def drift(received, start, samples_per_sample):
    """Delay that grows by samples_per_sample per sample from start, applied
    by a windowed-sinc interpolator and rounded back to 16 bits."""
    count = received.shape[1]
    delay = np.maximum(0, np.arange(count) - start) * samples_per_sample
    position = np.arange(count) - delay
    base = np.floor(position).astype(np.int64)
    fraction = position - base
    out = np.zeros_like(received)
    for tap in range(-8, 9):
        index = np.clip(base + tap, 0, count - 1)
        offset = tap - fraction
        kernel = np.sinc(offset) * (0.5 + 0.5 * np.cos(np.pi * offset / 9))
        out += received[:, index] * kernel[None, :]
    return np.round(out.real) + 1j * np.round(out.imag)


def tracked_frames(fft_log2, num_layer, count, bursts=(6,), win_offset=0, mod=None):
    frames = []
    for _ in range(count):
        frame = top.default_frame(fft_log2, num_layer, bursts=bursts)
        frame.win_offset = win_offset
        if mod is not None:
            for symbol in frame.symbols:
                symbol.mod = mod
        frames.append(frame)
    return frames


async def receive(env, stream, frames, budget=None):
    env.feed(stream.received)
    watchdog = cocotb.start_soon(env.watchdog(budget or 4 * stream.received.shape[1] * 3 + 200000))
    packets = await env.collect(sum(top.data_symbol_count(f) for f in frames), top.modulation_lookup(frames))
    watchdog.cancel()
    return packets


@top.top_test
async def tracking_drift(dut):
    """A delay that drifts by three samples over three continued frames:
    the window steps by one sample at a time, across the prefix boundary
    (WIN_OFFSET 1), every step starts a fit segment, and every LLR equals
    the bit-true model with the observed windows."""
    env = top.TopEnv(dut)
    await env.reset()
    frames = tracked_frames(frame_size(), env.num_layer, 3, win_offset=1)
    stream, sync = top.make_stream(env, frames, [ChannelConfig(profile="flat", snr_db=30, seed=SEED)])
    first = stream.frames[0].offset + 2 * frames[0].symbol_length
    span = stream.received.shape[1] - first
    stream.received = drift(stream.received, first, 3.0 / span)
    steps = StepMonitor(dut)
    descriptors = DescriptorMonitor(dut)
    channel = tml.ChannelMonitor(dut, env.num_ant, env.num_layer)
    equalizer = tml.EqualizerMonitor(dut, env.num_layer)
    await start_tracking(env, stream, sync, step_limit=2)
    packets = await receive(env, stream, frames)
    samples = await tracked_samples(env, stream)
    total = sum(step for _, step in steps.steps)
    dut._log.info("steps %s", steps.steps)
    # The CP peak of a fractional delay jitters by a sample, so the loop may
    # step back and forth. Only the net steps must follow the drift.
    assert 2 <= total <= 4, f"net {total} steps for a drift of 3 samples: {steps.steps}"
    assert len(steps.steps) <= 8, f"{len(steps.steps)} steps for a drift of 3 samples"

    offsets = symbol_offsets(stream, steps.steps)
    cpe = iter(env.cpe)
    kept_noise = {}
    for number, stream_frame in enumerate(stream.frames):
        frame = stream_frame.frame
        shift = [offsets[number][i] for i in range(len(frame.symbols))]
        spans, step_acc = step_segments(frame, shift)
        for index, acc in enumerate(step_acc):
            seen = descriptors.fields.get((number + 1, index))
            if seen is not None:
                assert seen[0] == acc, f"frame {number} symbol {index}: STEP_ACC {seen[0]} against {acc}"
                starts = any(first == index for first, _ in spans)
                assert seen[1] == starts, f"frame {number} symbol {index}: SEG_START {seen[1]}"
        await tml.check_llrs(
            env,
            packets,
            stream,
            stream_frame,
            frame_count=number + 1,
            cpe=cpe,
            kept_noise=kept_noise,
            monitor=channel,
            equalizer=equalizer,
            samples=samples,
            window_start=stream_frame.window_start + np.array(shift),
            segments=spans,
        )


class DescriptorMonitor:
    """STEP_ACC and SEG_START of every data symbol on the ffit_eq link."""

    def __init__(self, dut):
        self.dut = dut
        self.fields = {}
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            if not int(dut.rst_n.value):
                continue
            if int(dut.ffit_eq_valid.value) and int(dut.eq_ffit_ready.value) and int(dut.ffit_eq_sos.value):
                desc = int(dut.ffit_eq_desc.value)
                if (desc >> 34) & 3 != 1 or (desc >> 76) & 1:
                    continue
                step_acc = (desc >> 72) & 0xF
                step_acc -= (step_acc & 8) << 1
                self.fields[(desc & 0xFF, (desc >> 8) & 0xFF)] = (step_acc, bool((desc >> 47) & 1))


def remove_sequence(stream, number, seq_len):
    """Replace the sync sequence of frame number by noise of the same power."""
    stream_frame = stream.frames[number]
    frame = stream_frame.frame
    start = stream_frame.offset + frame.guard_size + top.stream_delay(stream)
    rng = np.random.default_rng(SEED + number)
    piece = stream.received[:, start : start + seq_len]
    rms = np.sqrt(np.mean(np.abs(piece) ** 2) / 2)
    noise = rng.standard_normal(piece.shape) + 1j * rng.standard_normal(piece.shape)
    stream.received[:, start : start + seq_len] = np.round(noise.real * rms) + 1j * np.round(noise.imag * rms)


@top.top_test
async def sync_lost(dut):
    """Frames 2 and 3 of a tracked run lack the sync sequence: with
    TRACK_LOST = 2, SYNC_LOST is raised once with its irq, FRAME_EN is
    cleared, framing stops and mrx_sync returns to acquisition."""
    env = top.TopEnv(dut)
    await env.reset()
    frames = tracked_frames(frame_size(), env.num_layer, 4, bursts=(3,))
    stream, sync = top.make_stream(env, frames, [ChannelConfig(profile="flat", snr_db=30, seed=SEED)])
    for number in (2, 3):
        remove_sequence(stream, number, len(sync))
    await env.firmware.write(env.regs["EVENT_MASK"], 1 << EVT_SYNC_LOST)
    await start_tracking(env, stream, sync, lost=2)
    attempts = (await env.firmware.unit_status(top.UNIT_SYNC, SYNC_STATE)) >> 16
    packets = await receive(env, stream, frames[:2])
    watchdog = cocotb.start_soon(env.watchdog(8 * stream.received.shape[1]))
    while not int(dut.irq.value):
        await ClockCycles(dut.clk, 50)
    watchdog.cancel()
    assert await env.firmware.event_count(EVT_SYNC_LOST) == 1
    top.sample_event("SYNC_LOST")
    control = await env.firmware.read(env.regs["CONTROL"])
    assert not env.regs.get("CONTROL", "FRAME_EN", control), "FRAME_EN still set after SYNC_LOST"
    await env.feeding_done()
    await ClockCycles(dut.clk, 4 * frames[0].symbol_length * 2)
    state = await env.firmware.unit_status(top.UNIT_SYNC, SYNC_STATE)
    assert state & 0xF != STATE_FRAMING, "mrx_sync still framing after SYNC_LOST"
    assert (state >> 16) > attempts, "acquisition did not restart"
    for number in (0, 1):
        seen = top.check_hard_decisions([p for p in packets if p.frame_count == number + 1], stream.frames[number], lambda p: True)
        assert seen == set(stream.frames[number].signal.bits), f"frame {number} incomplete"


async def poll_correction(env, readings):
    """The NCO correction C while mrx_sync frames, since it returns to zero
    when the last frame ends and acquisition restarts."""
    while True:
        state = await env.firmware.unit_status(top.UNIT_SYNC, SYNC_STATE)
        correction = await env.firmware.unit_status(top.UNIT_SYNC, SYNC_CORRECTION)
        if state & 0xF == STATE_FRAMING:
            readings.append(correction - ((correction & (1 << 31)) << 1))
        await ClockCycles(env.dut.clk, 400)


@top.top_test
async def tracking_half_subcarrier(dut):
    """An offset of 2.45 subcarriers under tracking in one short slot: the
    bits are recovered and the final correction is within 0.05 subcarrier.
    FFT_SHIFT grows with the size, so that no FFT output bin clips."""
    env = top.TopEnv(dut)
    await env.reset()
    offset = 2.45
    frames = tracked_frames(frame_size(), env.num_layer, 1, bursts=(3,), mod=(1, 1))
    config = ChannelConfig(profile="flat", snr_db=30, seed=SEED, cfo_subcarriers=offset)
    stream, sync = top.make_stream(env, frames, [config])
    steps = StepMonitor(dut)
    await start_tracking(env, stream, sync, freq_p=1, freq_i=3)
    readings = []
    poller = cocotb.start_soon(poll_correction(env, readings))
    packets = await receive(env, stream, frames)
    poller.cancel()
    assert readings, "the tracker never ran"
    # a reading can straddle the frame end, where acquisition clears C
    correction = float(np.median(readings))
    found = correction * frames[0].fft_size / 2**32
    dut._log.info("correction %.4f subcarriers for %.2f", found, offset)
    assert abs(found - offset) <= 0.05, f"correction {found:.3f} subcarriers for {offset}"
    assert await env.firmware.unit_status(top.UNIT_FFT, FFT_STATUS_CLIPPED) == 0, "FFT output bins clipped"
    seen = top.check_hard_decisions(packets, stream.frames[0], lambda p: True)
    assert seen == set(stream.frames[0].signal.bits)
    samples = await tracked_samples(env, stream)
    frame = frames[0]
    shift = [symbol_offsets(stream, steps.steps)[0][i] for i in range(len(frame.symbols))]
    spans, _ = step_segments(frame, shift)
    await tml.check_llrs(
        env,
        packets,
        stream,
        stream.frames[0],
        samples=samples,
        window_start=stream.frames[0].window_start + np.array(shift),
        segments=spans,
    )


# ----------------------------------------------------------------------------
# AGC and antenna selection
# ----------------------------------------------------------------------------
EVT_FRAME_END = 16


async def watch_gain(dut, log):
    """(cycle, gain) of every rf_gain change and the cycles irq rose."""
    cycle = 0
    gain = int(dut.rf_gain.value)
    irq = 0
    while True:
        await RisingEdge(dut.clk)
        cycle += 1
        now = int(dut.rf_gain.value)
        if now != gain:
            log["gain"].append((cycle, now))
            gain = now
        level = int(dut.irq.value)
        if level and not irq:
            log["irq"].append(cycle)
        irq = level


@top.top_test
async def agc_power_step(dut):
    """A 10 dB step in input power at the second of three continued frames:
    rf_gain moves only in the cycle after a FRAME_END interrupt, down by
    STEP toward MIN and never outside [MIN, MAX]."""
    env = top.TopEnv(dut)
    await env.reset()
    regs = env.regs
    frames = tracked_frames(frame_size(), env.num_layer, 4, bursts=(2,))
    stream, sync = top.make_stream(env, frames, [ChannelConfig(profile="flat", snr_db=30, seed=SEED)])
    step_at = stream.frames[1].offset
    stream.received[:, step_at:] = np.round(stream.received[:, step_at:] * np.sqrt(10))
    stream.received = np.clip(stream.received.real, -32768, 32767) + 1j * np.clip(stream.received.imag, -32768, 32767)
    level = float(np.mean(np.abs(stream.received[:, stream.frames[0].offset : step_at]) ** 2))

    gain_min, gain_max, step, start = 104, 130, 8, 120
    await env.firmware.write(regs.unit_cfg(top.UNIT_FE, 0), 8 << 8)
    await env.firmware.write(regs["RF_GAIN"], start)
    await env.firmware.write(regs["AGC_LIMIT"], gain_min | gain_max << 8)
    await env.firmware.write(regs["AGC_LOW"], int(level / 4))
    await env.firmware.write(regs["AGC_HIGH"], int(level * 4))
    await env.firmware.write(regs["AGC_PERIOD"], 0)
    await env.firmware.write(regs["AGC_CTRL"], 1 | step << 8)
    await env.firmware.write(regs["EVENT_MASK"], 1 << EVT_FRAME_END)
    log = {"gain": [], "irq": []}
    watcher = cocotb.start_soon(watch_gain(dut, log))

    async def acknowledge():
        while True:
            await RisingEdge(dut.irq)
            await env.firmware.write(regs["EVENT_STATUS"], 1 << EVT_FRAME_END)

    cocotb.start_soon(acknowledge())
    await top.start_acquisition(env, stream, sync)
    cocotb.start_soon(load_continued(env, stream, sync))
    await receive(env, stream, frames)
    await ClockCycles(dut.clk, 4 * frames[0].symbol_length * 3)
    watcher.cancel()
    ends = await env.firmware.event_count(EVT_FRAME_END)
    dut._log.info("gain changes %s, FRAME_END interrupts at %s", log["gain"], log["irq"])
    assert ends == len(frames), f"{ends} FRAME_END events for {len(frames)} frames"
    assert log["gain"], "the gain never moved after the power step"
    previous = start
    for cycle, gain in log["gain"]:
        assert any(0 <= cycle - rise <= 2 for rise in log["irq"]), f"gain change at cycle {cycle} off a frame boundary"
        assert gain_min <= gain <= gain_max, f"gain {gain} outside [{gain_min}, {gain_max}]"
        assert gain == max(previous - step, gain_min), f"gain {previous} to {gain}, one step down expected"
        previous = gain
    assert previous == gain_min


async def poll_antennas(env, log, indices):
    """ANT_STATUS, then the lane gate counters with the times before and
    after their reads."""
    while True:
        status = await env.firmware.read(env.regs["ANT_STATUS"])
        begin = get_sim_time("ns")
        counts = [await env.firmware.gate_count(i) for i in indices]
        log.append((begin, get_sim_time("ns"), status, counts))
        await ClockCycles(env.dut.clk, 200)


async def watch_rf_enable(dut, ant, changes):
    """(time, level) of every change of rf_ant_en[ant] after reset."""
    level = None
    while True:
        await RisingEdge(dut.clk)
        if not int(dut.rst_n.value):
            continue
        now = int(dut.rf_ant_en.value) >> ant & 1
        if now != level:
            changes.append((get_sim_time("ns"), now))
            level = now


def low_throughout(changes, begin, end):
    """rf_ant_en was low from begin to end, by its recorded changes."""
    level = None
    for time, now in changes:
        if time > end:
            break
        if time > begin and now:
            return False
        if time <= begin:
            level = now
    return level == 0


async def window_masks(dut, violations, windows):
    """Every window entering the FFT belongs to an antenna of its ANT_MASK."""
    while True:
        await RisingEdge(dut.clk)
        if not int(dut.rst_n.value):
            continue
        if int(dut.cp_fft_valid.value) and int(dut.fft_cp_ready.value) and int(dut.cp_fft_sof.value):
            if int(dut.cp_fft_marker.value):
                continue
            ant = int(dut.cp_fft_ant.value)
            mask = (int(dut.cp_fft_desc.value) >> 65) & 0xF
            windows[ant] = windows.get(ant, 0) + 1
            if not mask >> ant & 1:
                violations.append((ant, mask))


@top.top_test
async def antenna_selection(dut):
    """Antenna selection with hysteresis and probes while antenna 0 fades:
    it is powered down outside probes, its FE and CP lanes get no enabled
    cycle then once their margins have passed, no window of it enters the
    FFT outside its ANT_MASK, and the bits are recovered on the other
    antennas. Antenna 0 is the one that a tie of equal SNRs would keep, so
    only the SNR can remove it."""
    env = top.TopEnv(dut)
    await env.reset()
    regs = env.regs
    faded = 0
    keep = env.num_ant - 1
    frame = top.default_frame(frame_size(), env.num_layer, bursts=(30,))
    stream, sync = top.make_stream(env, [frame], [ChannelConfig(profile="flat", snr_db=30, seed=SEED)])
    rng = np.random.default_rng(SEED)
    begin = stream.frames[0].offset
    weak = stream.received[faded, begin:]
    rms = np.sqrt(np.mean(np.abs(weak) ** 2) / 2)
    noise = (rng.standard_normal(weak.shape) + 1j * rng.standard_normal(weak.shape)) * rms * 0.3
    mixed = weak * 0.02 + noise
    stream.received[faded, begin:] = np.round(mixed.real) + 1j * np.round(mixed.imag)

    await env.firmware.write(
        regs["ANT_SEL"],
        regs.field("ANT_SEL", "ENABLE", 1) | regs.field("ANT_SEL", "MIN_ACTIVE", keep) | regs.field("ANT_SEL", "HYST", 2),
    )
    await env.firmware.write(regs["ANT_PROBE"], regs.field("ANT_PROBE", "INTERVAL", 10) | regs.field("ANT_PROBE", "PERIOD", 5))
    await env.firmware.write(regs["RF_ANT_EN"], (1 << env.num_ant) - 1)
    log = []
    changes = []
    violations = []
    windows = {}
    poller = cocotb.start_soon(poll_antennas(env, log, [GATE_FE_LANE0 + faded, GATE_CP_LANE0 + faded]))
    watcher = cocotb.start_soon(watch_rf_enable(dut, faded, changes))
    checker = cocotb.start_soon(window_masks(dut, violations, windows))
    await top.start_acquisition(env, stream, sync)
    packets = await receive(env, stream, [frame])
    poller.cancel()
    watcher.cancel()
    checker.cancel()

    dut._log.info("rf_ant_en[%d] changes (ns, level): %s", faded, changes)
    assert not violations, f"windows outside ANT_MASK entered the FFT: {violations[:4]}"
    down = [status for _, _, status, _ in log if not (status >> 4) >> faded & 1]
    assert len(down) >= 2, "the fading antenna was never powered down"
    assert any(not level for _, level in changes), "rf_ant_en never showed the antenna powered down"
    # A lane gate count must hold between two counter reads while rf_ant_en,
    # which follows the applied mask one cycle later, is low from a margin
    # before the first read to the end of the second. The FE lane stops at
    # once, so its margin only covers the registered gate enable and the
    # count latency. The CP lane still feeds the last window of the antenna
    # from its window FIFO to the FFT, so its margin is two symbol periods.
    # Polling ANT_STATUS alone is not enough, because the antenna can power
    # up between the status read and the counter reads that follow it.
    margins = (FE_QUIET_MARGIN * top.CORE_PERIOD_NS, 2 * 4 * frame.symbol_length * top.CORE_PERIOD_NS)
    quiet = [0, 0]
    for (begin_a, _, _, counts_a), (_, end_b, _, counts_b) in zip(log, log[1:]):
        for lane, margin in enumerate(margins):
            if low_throughout(changes, begin_a - margin, end_b):
                assert counts_a[lane] == counts_b[lane], (
                    f"{LANE_NAMES[lane]} lane of antenna {faded} enabled while powered down ({begin_a} to {end_b} ns)"
                )
                quiet[lane] += 1
    dut._log.info("quiet intervals: FE lane %d, CP lane %d", *quiet)
    assert all(quiet), f"too few intervals with the antenna powered down between two counter reads: {quiet}"
    # Equal SNRs keep the lowest antennas until the first fits arrive, after
    # that the faded antenna must never be selected again (hysteresis).
    selected = [(status >> 8) & 0xF for _, _, status, _ in log]
    dropped_at = next((k for k, s in enumerate(selected) if not s >> faded & 1), None)
    assert dropped_at is not None, f"antenna {faded} was never left out of the selected set: {selected}"
    later = selected[dropped_at:]
    assert not any(s >> faded & 1 for s in later), f"antenna {faded} selected again: {later}"
    assert any((status >> 16) & 1 for _, _, status, _ in log), "no probe was seen"
    # The antenna set changes from symbol to symbol, which the bit-true chain
    # does not model, and the faded antenna spoils hard decisions at the
    # burst start before a noise estimate exists, so only wholeness is checked.
    assert_whole(packets, frame)


# ----------------------------------------------------------------------------
# pytest entries
# ----------------------------------------------------------------------------
@pytest.mark.parametrize(
    "fft_log2,symbols", [pytest.param(9, "8", marks=pytest.mark.long), (12, "3")], ids=["512", "4096"]
)
def test_power_sparse_allocation(fft_log2, symbols):
    top.run_top("power_sparse_allocation", "large", fft_log2, {"MRX_SYMBOLS": symbols}, module=sys.modules[__name__])


# Guard, cluster size, clusters and allocated clusters of each size. The
# 512- and 256-point layouts are the worst cases found at those sizes, and
# 128 points, the shortest symbol period, takes one of ten clusters of 12,
# the allocation nearest 10% that the layout rules allow there.
DUTY_CASES = {
    7: "3,12,10,1",
    8: "1,16,16,1",
    9: "1,16,32,3",
}


# Measured misses of the 15% target, kept as expected failures. The enabled
# cycles of mrx_ls and mrx_tfit per symbol period are nearly all a fixed
# cost per antenna frame and per symbol, so their share passes 15% as the
# symbol period shrinks.
DUTY_MISSES = {
    ("large", 7): "MAP 22.5%, LS 28.2%, TFIT 40.1% and FFIT 17.2% at 128 points, G = N/32",
    ("large", 8): "TFIT 19.0% at 256 points with one of 16 clusters",
    ("small", 7): "TFIT 19.6% at 128 points, G = N/32",
}


def duty_params():
    params = []
    for build in top.BUILDS:
        for fft_log2 in sorted(DUTY_CASES):
            reason = DUTY_MISSES.get((build, fft_log2))
            marks = [pytest.mark.xfail(strict=True, reason=reason)] if reason else []
            params.append(pytest.param(build, fft_log2, marks=marks, id=f"{build}-{1 << fft_log2}"))
    return params


@pytest.mark.parametrize("build,fft_log2", duty_params())
def test_power_duty_continued(build, fft_log2):
    extra = {"MRX_DUTY_CASE": DUTY_CASES[fft_log2]}
    top.run_top("power_duty_continued", build, fft_log2, extra, module=sys.modules[__name__])


def test_sparse_allocation_bittrue():
    top.run_top("power_sparse_allocation", "large", 9, {"MRX_SYMBOLS": "8", "MRX_BITTRUE": "1"}, module=sys.modules[__name__])


@pytest.mark.parametrize("build", top.BUILDS)
def test_antenna_powered_down(build):
    top.run_top("antenna_powered_down", build, 7, module=sys.modules[__name__])


@pytest.mark.parametrize("build", ["large", "small"])
def test_tracking_drift(build):
    top.run_top("tracking_drift", build, 8, module=sys.modules[__name__])


def test_sync_lost():
    top.run_top("sync_lost", "large", 7, module=sys.modules[__name__])


@pytest.mark.parametrize(
    "build,fft_log2",
    [
        ("small", 11),
        pytest.param("large", 11, marks=pytest.mark.long),
        pytest.param("large", 12, marks=pytest.mark.long),
    ],
    ids=["2048", "2048-large", "4096"],
)
def test_tracking_half_subcarrier(build, fft_log2):
    top.run_top("tracking_half_subcarrier", build, fft_log2, module=sys.modules[__name__])


def test_agc_power_step():
    top.run_top("agc_power_step", "small", 7, module=sys.modules[__name__])


def test_antenna_selection():
    top.run_top("antenna_selection", "large", 7, module=sys.modules[__name__])
