# ============================================================================
# test_top.py : top-level tests of mrx_top
# ============================================================================

import itertools
import os
import sys
from pathlib import Path

import numpy as np
import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

import cocotb  # noqa: E402
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge  # noqa: E402

# The environment is re-exported, so the other top-level test files import it from here
from top_env import *  # noqa: E402,F401,F403
from top_env import (  # noqa: E402
    EVT_CP_DROP,
    EVT_FRAME_START,
    EVT_MAP_DROP,
    EVT_RANK,
    EVT_REJECT,
    EVT_STALL0,
    SEED,
    ChannelMonitor,
    StageProbe,
    SymbolMonitor,
    TopEnv,
    apb_ok_first_cycle,
    check_against_bittrue,
    check_frames_against_bittrue,
    check_hard_decisions,
    data_symbol_count,
    default_frame,
    derotation,
    frame_size,
    frame_start_shift,
    front_end_samples,
    latency_figures,
    make_stream,
    modulation_lookup,
    packet_data_res,
    report_figure,
    run_frames,
    run_top,
    sample_event,
    sample_frame,
    start_acquisition,
    stream_budget,
    stream_delay,
    sync_frame_offset,
    top_test,
)

from model.bittrue.chain import stream_list  # noqa: E402
from model.channel import ChannelConfig  # noqa: E402
from model.firmware import UNIT_FE  # noqa: E402
from model.float_rx import FloatReceiver  # noqa: E402
from model.frame import (  # noqa: E402
    FIT_ML,
    KIND_DATA,
    KIND_PREAMBLE,
    MOD_BITS,
    RE_DATA,
    RE_PILOT0,
    Frame,
    comb_layout,
    data_burst,
    ml_burst,
    narrow_layout,
    skip_symbols,
    two_layer_layout,
    worked_layout,
)
from model.tx import qam_map  # noqa: E402

# Mean noise estimate of a burst against the true noise power. A cluster
# estimate of four streams on two antennas with one degree of freedom each
# spreads by about 35 %, and six clusters bring the mean to about 15 %, so
# 1.5 dB is near three standard deviations.
NOISE_TOLERANCE_DB = 1.5

# Hard decisions of ML bursts are checked where the float receiver's LLR is
# at least EDGE_LLR nats, and at most EDGE_FRACTION of the bits may fall below.
EDGE_LLR = 4
EDGE_FRACTION = 0.01

UNIT_FFT = 3
UNIT_MAP = 4
FFT_STATUS_DROPPED = 4
MAP_STATUS_HISTORY = 1


def full_layout(fft_log2, num_layer):
    """Every subcarrier allocated: two-layer 16-subcarrier clusters, or the
    worked layout's 14-subcarrier clusters up to the band edge."""
    size = 1 << fft_log2
    if num_layer == 2:
        return two_layer_layout(size, size // 16, first_sc=0)
    return worked_layout(size, size // 14, first_sc=size - 14 * (size // 14))


def dense_layout(fft_log2, num_layer, pilots):
    """Every 16-subcarrier cluster allocated with PERIOD 2. With one or two
    pilots per row a 128-point symbol carries 120 or 112 data REs, and with
    two layers layer 0 takes the even rows and layer 1 the odd rows. With
    none, the even rows carry one pilot of each layer (or two of layer 0)
    and the odd rows none, so odd symbols carry 128 data REs."""
    size = 1 << fft_log2
    layout = two_layer_layout(size, size // 16, first_sc=0)
    pattern = np.full((2, 16), RE_DATA, dtype=np.int64)
    if pilots:
        positions = ([1], [9]) if pilots == 1 else ([1, 9], [5, 13])
        for row in range(2):
            pattern[row, positions[row]] = RE_PILOT0 + row % num_layer
    else:
        pattern[0, 1] = RE_PILOT0
        pattern[0, 9] = RE_PILOT0 + num_layer - 1
    layout.pattern = pattern
    return layout


async def no_drop_events(env):
    """Input stall, window and map drop counts, all of which must stay zero
    when no sample or symbol is lost."""
    names = {EVT_STALL0 + ant: f"STALL{ant}" for ant in range(env.num_ant)}
    names.update({EVT_CP_DROP: "CP_DROP", EVT_MAP_DROP: "MAP_DROP"})
    counts = await env.events(sorted(names))
    return {names[index]: value for index, value in counts.items() if value}


async def wait_frame_starts(env, count):
    while (await env.firmware.event_count(EVT_FRAME_START)) < count:
        await ClockCycles(env.dut.clk, 100)


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
@top_test
async def end_to_end(dut):
    """Acquisition from reset, a frame of several bursts, hard decisions equal
    to the sent bits at 40 dB and every LLR equal to the bit-true model. At
    30 dB the 256-QAM layer of the large build shows occasional bit errors in the
    model and the design alike, so the hard-decision check runs at 40 dB."""
    env = TopEnv(dut, memory=False)
    await env.reset()
    frame = default_frame(frame_size(), env.num_layer)
    stream, packets = await run_frames(env, [frame], [ChannelConfig(profile="flat", snr_db=40, seed=SEED)])
    seen = check_hard_decisions(packets, stream.frames[0], lambda p: True)
    assert seen == set(stream.frames[0].signal.bits)
    await check_against_bittrue(env, packets, stream, stream.frames[0], env.frame_shift(stream.frames[0].frame), 4, 1)


@top_test
async def worked_layout_window(dut):
    """The first reference document's layout with a 10-symbol window."""
    env = TopEnv(dut, memory=False)
    await env.reset()
    size = 1 << frame_size()
    layout = worked_layout(size, max(1, (size * 3 // 4) // 14))
    frame = Frame(
        fft_log2=frame_size(),
        guard=1,
        layout=layout,
        symbols=skip_symbols(1) + data_burst(12, mod=(1, 1)) + skip_symbols(1),
        num_layer=1,
        lookback=4,
        lookahead=5,
    )
    stream, packets = await run_frames(env, [frame], [ChannelConfig(profile="pedestrian", snr_db=30, static=True)])
    check_hard_decisions(packets, stream.frames[0], lambda p: True)
    await check_against_bittrue(env, packets, stream, stream.frames[0], env.frame_shift(stream.frames[0].frame), 4, 1)


@top_test
async def backpressure_random(dut):
    """Sink ready on a random 70% of cycles, nothing lost."""
    env = TopEnv(dut, memory=False)
    await env.reset()
    frame = default_frame(frame_size(), env.num_layer)
    stream, packets = await run_frames(env, [frame], [ChannelConfig(snr_db=30, seed=SEED)], ready_percent=70)
    assert check_hard_decisions(packets, stream.frames[0], lambda p: True) == set(stream.frames[0].signal.bits)
    events = await env.events([EVT_CP_DROP, EVT_MAP_DROP])
    assert events == {EVT_CP_DROP: 0, EVT_MAP_DROP: 0}


@top_test
async def two_users_back_to_back(dut):
    """Bursts of two users with different channels and a per-symbol phase error."""
    env = TopEnv(dut, memory=False)
    await env.reset()
    size_log2 = frame_size()
    frame = default_frame(size_log2, env.num_layer, bursts=(5, 5))
    frame.symbols = skip_symbols(1) + data_burst(5, mod=(1, 1), user=1) + data_burst(5, mod=(1, 1), user=2)
    channels = [ChannelConfig(snr_db=30, seed=SEED), ChannelConfig(snr_db=30, seed=SEED + 1), ChannelConfig(snr_db=30, seed=SEED + 2)]
    stream, packets = await run_frames(
        env, [frame], channels, user_channel={1: 1, 2: 2}, symbol_phase=np.random.default_rng(SEED)
    )
    check_hard_decisions(packets, stream.frames[0], lambda p: True)
    users = {p.symbol: p.user for p in packets}
    for index, user in users.items():
        assert user == frame.symbols[index].user
    await check_against_bittrue(env, packets, stream, stream.frames[0], env.frame_shift(stream.frames[0].frame), 4, 1)


@top_test
async def bursts_before_skip(dut):
    """Bursts that end before skip symbols: every tail symbol arrives."""
    env = TopEnv(dut, memory=False)
    await env.reset()
    frame = default_frame(frame_size(), env.num_layer, bursts=(2, 7, 3), lookahead=3)
    stream, packets = await run_frames(env, [frame], [ChannelConfig(snr_db=30, seed=SEED)])
    assert check_hard_decisions(packets, stream.frames[0], lambda p: True) == set(stream.frames[0].signal.bits)


@top_test
async def lookahead_zero_short_bursts(dut):
    """LA = 0 at burst starts and bursts of one to four symbols in the worked layout."""
    env = TopEnv(dut, memory=False)
    await env.reset()
    size = 1 << frame_size()
    layout = worked_layout(size, max(1, (size * 3 // 4) // 14))
    symbols = skip_symbols(1)
    for length in (1, 2, 3, 4):
        symbols += data_burst(length, mod=(1, 1)) + skip_symbols(1)
    frame = Frame(fft_log2=frame_size(), guard=1, layout=layout, symbols=symbols, lookback=4, lookahead=0)
    stream, packets = await run_frames(env, [frame], [ChannelConfig(snr_db=30, seed=SEED)])
    assert check_hard_decisions(packets, stream.frames[0], lambda p: True) == set(stream.frames[0].signal.bits)
    await check_against_bittrue(env, packets, stream, stream.frames[0], env.frame_shift(stream.frames[0].frame), 4, 1)


@top_test
async def core_reset_mid_traffic(dut):
    """rst_n alone in mid-traffic: ports quiet in reset, APB ends with
    PSLVERR, first access after reset served, and a new frame is received."""
    env = TopEnv(dut, memory=False)
    await env.reset()
    frame = default_frame(frame_size(), env.num_layer)
    stream, sync = make_stream(env, [frame], [ChannelConfig(snr_db=30, seed=SEED)])
    await start_acquisition(env, stream, sync)
    env.feed(stream.received)
    await ClockCycles(dut.clk, 4 * stream.received.shape[1] // 2)

    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 2)
    access = cocotb.start_soon(env.firmware.read(env.regs["ID"], error_expected=True))
    for _ in range(32):
        await RisingEdge(dut.clk)
        assert int(dut.s_axis_ant_tready.value) == 0
        assert int(dut.m_axis_llr_tvalid.value) == 0
        assert int(dut.m_axi_awvalid.value) == 0
        assert int(dut.m_axi_wvalid.value) == 0
        assert int(dut.irq.value) == 0
    await access
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await apb_ok_first_cycle(env, dut.pclk)

    # a fresh acquisition after the reset, at 40 dB because the 256-QAM
    # layer shows occasional bit errors at 30 dB in the models as well
    env.packets = []
    frame = default_frame(frame_size(), env.num_layer, bursts=(4,))
    stream, packets = await run_frames(env, [frame], [ChannelConfig(snr_db=40, seed=SEED + 5)])
    assert check_hard_decisions(packets, stream.frames[0], lambda p: True) == set(stream.frames[0].signal.bits)


@top_test
async def apb_reset_mid_traffic(dut):
    """presetn alone in mid-traffic: the data path runs on and the first
    access after it ends is served."""
    env = TopEnv(dut, memory=False)
    await env.reset()
    frame = default_frame(frame_size(), env.num_layer)
    stream, sync = make_stream(env, [frame], [ChannelConfig(snr_db=30, seed=SEED)])
    await start_acquisition(env, stream, sync)
    env.feed(stream.received)
    await ClockCycles(dut.clk, 4 * stream.received.shape[1] // 3)

    # after an odd and after an even number of transfers
    for transfers in (1, 2):
        for _ in range(transfers):
            await env.firmware.read(env.regs["VERSION"])
        await RisingEdge(dut.pclk)
        dut.presetn.value = 0
        await ClockCycles(dut.pclk, 5)
        dut.presetn.value = 1
        await apb_ok_first_cycle(env, dut.pclk)
    watchdog = cocotb.start_soon(env.watchdog(8 * stream.received.shape[1]))
    packets = await env.collect(data_symbol_count(frame), modulation_lookup([frame]))
    watchdog.cancel()
    assert check_hard_decisions(packets, stream.frames[0], lambda p: True) == set(stream.frames[0].signal.bits)


@top_test
async def one_cycle_core_reset_during_apb(dut):
    """A one-cycle rst_n pulse during a pending APB access: the access is
    withdrawn and served after the reset, and the next access works."""
    env = TopEnv(dut, memory=False)
    await env.reset()
    # The core-in-reset indication trails rst_n by the reset tree's release
    # latency, so one access is completed first to see it clear
    await apb_ok_first_cycle(env, dut.pclk)
    sample_reset("core_one_cycle")
    for _ in range(4):
        access = cocotb.start_soon(env.firmware.read(env.regs["ID"], error_expected=APB_PERIOD_NS < CORE_PERIOD_NS / 2))
        # The request is raised on the pclk edge that samples the access
        # phase, and the pulse must come after it for the access to be pending.
        await RisingEdge(dut.s_apb_penable)
        await RisingEdge(dut.pclk)
        await ClockCycles(dut.clk, env.rng.randrange(1, 6))
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await access
        await apb_ok_first_cycle(env, dut.pclk)


@top_test
async def gates_open_in_reset(dut):
    """Antennas powered down before a reset: after it every counter reads zero
    and a frame is received on all antennas."""
    env = TopEnv(dut, memory=False)
    await env.reset()
    await env.firmware.write(env.regs["ANT_ACTIVE"], 1)
    await ClockCycles(dut.clk, 100)
    await env.reset(cycles=8)
    for index in range(20):
        assert await env.firmware.gate_count(index) == 0
    for index in range(20):
        assert await env.firmware.event_count(index) == 0
    frame = default_frame(frame_size(), env.num_layer)
    stream, packets = await run_frames(env, [frame], [ChannelConfig(snr_db=30, seed=SEED)])
    assert check_hard_decisions(packets, stream.frames[0], lambda p: True) == set(stream.frames[0].signal.bits)


@top_test
async def frequency_offset_half_subcarrier(dut):
    """Offsets of k + 0.5 +- 0.05 subcarriers: the integer estimate is the
    cross-correlator's estimate rounded, and every bit is recovered."""
    env = TopEnv(dut, memory=False)
    await env.reset()
    frame = default_frame(frame_size(), env.num_layer)
    offset = float(os.environ.get("MRX_CFO", "2.45"))
    stream, packets = await run_frames(env, [frame], [ChannelConfig(snr_db=30, seed=SEED, cfo_subcarriers=offset)])
    assert check_hard_decisions(packets, stream.frames[0], lambda p: True) == set(stream.frames[0].signal.bits)


@top_test
async def rank_deficient_channel(dut):
    """Both layers through one channel with the noise floor at its minimum:
    LLRs are zero, never confident, and RANK is counted."""
    env = TopEnv(dut, memory=False)
    if env.num_layer < 2:
        raise AssertionError("rank deficiency needs two layers")
    await env.reset()
    frame = default_frame(frame_size(), 2, bursts=(4,))
    config = ChannelConfig(profile="flat", static=True, rank_one=True, seed=SEED)
    stream, packets = await run_frames(env, [frame], [config])
    assert all(value == 0 for p in packets for value in p.llrs)
    assert await env.firmware.event_count(EVT_RANK) > 0
    sample_event("RANK")


@top_test
async def ml_burst_with_drop(dut):
    """Two ML bursts back to back with the sink ready on 20% of cycles:
    nothing stalls, no bank leaks, and every LLR equals the bit-true model
    with the symbols that were dropped. ML smoothing attenuates the estimate
    at the last subcarriers of the allocation, so a bit there can sit on the
    decision boundary. Hard decisions must equal the sent bits wherever the
    floating-point receiver on the same samples decides them with an LLR of
    at least EDGE_LLR nats, and only a small fraction may fall below."""
    import test_top_ml as tml

    env = TopEnv(dut, memory=False)
    await env.reset()
    size = 1 << frame_size()
    frame = Frame(
        fft_log2=frame_size(),
        guard=1,
        layout=two_layer_layout(size, max(1, (size * 3 // 4) // 16)),
        symbols=skip_symbols(1) + ml_burst(env.num_layer, 2, 6) + ml_burst(env.num_layer, 2, 6),
        num_layer=env.num_layer,
        fit_mode=FIT_ML,
    )
    drops = tml.DropMonitor(dut)
    stream, packets = await run_frames(env, [frame], [ChannelConfig(snr_db=30, seed=SEED)], ready_percent=20)
    stream_frame = stream.frames[0]
    samples = await front_end_samples(env, stream)
    shift = await frame_start_shift(env, stream, stream_frame)
    assert shift == 0, f"frame start found {shift} samples from the model's"
    dropped = {symbol for _, symbol in drops.dropped}
    lost = {
        n
        for n, (first, last) in enumerate(frame.bursts())
        if any(first <= i <= last and frame.symbols[i].kind == KIND_PREAMBLE for i in dropped)
    }
    dut._log.info("dropped symbols %s, bursts that lost a preamble %s", sorted(dropped), sorted(lost))
    await tml.check_llrs(
        env, packets, stream, stream_frame, dropped=dropped, no_bank=lost, samples=samples, window_start=stream_frame.window_start
    )

    check_sure_decisions(dut, packets, stream_frame, samples, env.num_ant, lambda p: True)


def check_sure_decisions(dut, packets, stream_frame, samples, num_ant, frame_count_of):
    """Hard decisions of an ML frame where the floating-point receiver on the
    same samples decides with at least EDGE_LLR nats must equal the sent bits,
    and at most EDGE_FRACTION of the bits may fall below. ML smoothing
    attenuates the estimate at the last subcarriers of the allocation, so a
    bit there can sit on the decision boundary. Returns the data symbols
    seen."""
    frame = stream_frame.frame
    floating = FloatReceiver(frame, num_ant).run(samples, stream_frame.window_start)
    layout = frame.layout
    rows = frame.burst_symbol_index()
    excluded = 0
    total = 0
    places = set()
    seen = set()
    for packet in packets:
        if packet.symbol not in floating or not frame_count_of(packet):
            continue
        if packet.layer >= frame.num_layer or packet.erase:
            continue
        res = packet_data_res(layout, rows[packet.symbol] % layout.period, packet.cluster)
        sent = stream_frame.signal.bits[packet.symbol][packet.layer][res].reshape(-1)
        sure = np.abs(floating[packet.symbol].llr[packet.layer][res].reshape(-1)) >= EDGE_LLR
        hard = (np.array(packet.llrs) < 0).astype(int)
        wrong = np.flatnonzero((hard != sent) & sure)
        assert not wrong.size, f"symbol {packet.symbol} cluster {packet.cluster} layer {packet.layer}: bits {wrong}"
        excluded += int(np.sum(~sure))
        total += sure.size
        seen.add(packet.symbol)
        if not sure.all():
            width = MOD_BITS[frame.symbols[packet.symbol].mod[packet.layer]]
            places.update((packet.cluster, int(bit) // width) for bit in np.flatnonzero(~sure))
    report_figure(dut, f"ML burst bits below {EDGE_LLR} nats in the float receiver", f"{excluded} of {total}")
    dut._log.info("(cluster, RE in cluster) of those bits: %s", sorted(places))
    assert total and excluded <= EDGE_FRACTION * total, f"{excluded} of {total} bits below {EDGE_LLR} nats"
    return seen


@top_test
async def throughput(dut):
    """4096 points, guard N/8, every cluster allocated, two 256-QAM layers and
    the sink ready on a random 70% of cycles, over a slot of 2*LA + 4 data
    symbols with LA = 0. No sample or symbol is lost, every LLR equals the
    bit-true model, and the latency of the throughput case is reported."""
    env = TopEnv(dut, memory=False)
    await env.reset()
    frame = Frame(
        fft_log2=12,
        guard=1,
        layout=full_layout(12, 2),
        symbols=skip_symbols(1) + data_burst(4, mod=(3, 3)),
        num_layer=2,
        lookback=4,
        lookahead=0,
    )
    channel = ChannelConfig(profile="flat", snr_db=40, seed=SEED)
    stream, sync = make_stream(env, [frame], [channel])
    stream, packets = await run_frames(
        env, [frame], [channel], ready_percent=70, stream=stream, budget=stream_budget(stream, [frame])
    )
    figures = latency_figures(env, packets, stream)
    text = ", ".join(f"{symbol}: {periods:.3f}" for _, symbol, periods, _ in figures)
    report_figure(dut, "throughput latency (symbol periods)", text)
    assert await no_drop_events(env) == {}
    assert check_hard_decisions(packets, stream.frames[0], lambda p: True) == set(stream.frames[0].signal.bits)
    await check_against_bittrue(env, packets, stream, stream.frames[0], env.frame_shift(frame), 4, 1)
    assert max(periods for _, _, periods, _ in figures) <= 2.0, f"latency {text}"


@top_test
async def channel_mse(dut):
    """Channel estimates on the mrx_ffit to mrx_eq link against the float
    model on the same fe samples, each compared with the channel the samples
    went through. Four users back to back at 30, 20, 10 and 0 dB, with Jakes
    fading, a frequency offset and a timing offset. The MSE of the design
    is within 0.3 dB of the float model's at every SNR."""
    env = TopEnv(dut, memory=False)
    await env.reset()
    profile = os.environ.get("MRX_PROFILE", "pedestrian")
    snrs = (30, 20, 10, 0)
    frame = default_frame(7, env.num_layer, bursts=(5, 5, 5, 5))
    frame.symbols = skip_symbols(1)
    for user in range(len(snrs)):
        frame.symbols += data_burst(5, mod=(0, 0), user=user)
    timing = 3
    channels = [
        ChannelConfig(profile=profile, snr_db=snr, seed=SEED + user, cfo_subcarriers=0.3, timing_offset=timing)
        for user, snr in enumerate(snrs)
    ]
    users = {user: user for user in range(len(snrs))}
    monitor = ChannelMonitor(dut, env.num_ant, env.num_layer)
    stream, packets = await run_frames(env, [frame], channels, user_channel=users)
    monitor.task.cancel()
    samples = await front_end_samples(env, stream)
    stream_frame = stream.frames[0]
    shift = await frame_start_shift(env, stream, stream_frame)
    assert shift == 0, f"frame start found {shift} samples from the model's"
    count = packets[0].frame_count

    floating = FloatReceiver(frame, env.num_ant)
    results = floating.run(samples, stream_frame.window_start)
    size = frame.fft_size
    scale = 2.0 ** env.frame_shift(frame) / np.sqrt(size)
    error = {user: [0.0, 0.0, 0, 0.0, 0.0] for user in users}
    for index, result in results.items():
        user = frame.symbols[index].user
        channel = stream.channels[users[user]]
        useful = stream_frame.offset + int(stream_frame.signal.symbol_start[index]) + frame.guard_size
        window = int(stream_frame.window_start[index])
        reference = channel.response(useful, window - timing) * stream.gain
        span = np.arange(window, window + size)
        rotation = np.mean(np.exp(2j * np.pi * 0.3 * (span - timing) / size) * derotation(env, span))
        reference = reference[:, :, result.data_sc].transpose(2, 0, 1) * rotation
        records = monitor.records.get((count, index), [])
        assert [sc for _, sc, _, _, _ in records] == list(result.data_sc), f"symbol {index}: RE order on the link"
        design = np.array([h for _, _, h, _, _ in records]) * scale
        error[user][0] += float(np.sum(np.abs(design - reference) ** 2))
        error[user][1] += float(np.sum(np.abs(result.channel - reference) ** 2))
        error[user][2] += reference.size
        error[user][3] += float(np.sum(np.abs(reference) ** 2))
        error[user][4] += float(np.sum(np.abs(design - result.channel) ** 2))

    # MSE normalized by the channel power, and the design's distance from
    # the float estimate, which the fit's model error does not mask
    lines = []
    for user, snr in enumerate(snrs):
        design, floating, _, power, distance = error[user]
        design_db = 10 * np.log10(design / power)
        float_db = 10 * np.log10(floating / power)
        lines.append((snr, design_db, float_db, design_db - float_db, 10 * np.log10(distance / power)))
    text = "; ".join(
        f"{snr} dB: design {d:.2f}, float {f:.2f}, excess {e:+.2f}, design to float {x:.1f} dB"
        for snr, d, f, e, x in lines
    )
    report_figure(dut, f"channel MSE {profile}", text)
    assert all(abs(excess) <= 0.3 for _, _, _, excess, _ in lines), text


@top_test
async def noiseless_evm(dut):
    """A noiseless static flat channel: EVM of the equalized symbols on the
    mrx_eq to mrx_llr link against the sent points is at most -40 dB."""
    env = TopEnv(dut, memory=False)
    await env.reset()
    frame = default_frame(7, env.num_layer, bursts=(4,))
    monitor = SymbolMonitor(dut, env.num_layer)
    channel = ChannelConfig(profile="flat", static=True, seed=SEED)
    stream, packets = await run_frames(env, [frame], [channel], capture=False)
    monitor.task.cancel()
    signal = stream.frames[0].signal
    count = packets[0].frame_count
    figures = []
    for layer in range(env.num_layer):
        error = power = 0.0
        for index, bits in signal.bits.items():
            width = MOD_BITS[frame.symbols[index].mod[layer]]
            sent = qam_map(bits[layer], width)
            got = np.array([symbols[layer] for symbols, _, _ in monitor.records[(count, index)]])
            assert len(got) == len(sent), f"symbol {index}: {len(got)} REs on the link for {len(sent)}"
            error += float(np.sum(np.abs(got - sent) ** 2))
            power += float(np.sum(np.abs(sent) ** 2))
        figures.append(10 * np.log10(error / power))
    report_figure(dut, "noiseless EVM per layer (dB)", ", ".join(f"{value:.1f}" for value in figures))
    assert max(figures) <= -40.0, f"EVM {figures} dB"


@top_test
async def band_edge_cluster(dut):
    """Clusters over the whole band with only the last one allocated, so its
    last subcarrier is N - 1. LLRs equal the bit-true model."""
    env = TopEnv(dut, memory=False)
    await env.reset()
    size = 1 << 7
    if env.num_layer == 2:
        count = size // 16
        layout = two_layer_layout(size, count, first_sc=0, allocated=[False] * (count - 1) + [True])
        mod = (1, 1)
    else:
        count = size // 14
        first = size - 14 * count
        layout = worked_layout(size, count, first_sc=first, allocated=[False] * (count - 1) + [True])
        mod = (1, 0)
    frame = Frame(
        fft_log2=7,
        guard=1,
        layout=layout,
        symbols=skip_symbols(1) + data_burst(4, mod=mod),
        num_layer=env.num_layer,
        lookback=4,
        lookahead=2,
    )
    stream, packets = await run_frames(env, [frame], [ChannelConfig(snr_db=30, seed=SEED)])
    assert {p.cluster for p in packets} == {count - 1}
    assert check_hard_decisions(packets, stream.frames[0], lambda p: True) == set(stream.frames[0].signal.bits)
    await check_against_bittrue(env, packets, stream, stream.frames[0], env.frame_shift(stream.frames[0].frame), 4, 1)


@top_test
async def size_and_pattern_change(dut):
    """A 256-point frame and a 128-point frame with another cluster size,
    pattern and period right after it, under traffic. Every LLR of both
    frames equals the bit-true model of its own set."""
    env = TopEnv(dut, memory=False)
    await env.reset()
    first = default_frame(8, env.num_layer, bursts=(3, 2))
    second = Frame(
        fft_log2=7,
        guard=1,
        layout=comb_layout(128, 6, env.num_layer),
        symbols=skip_symbols(1) + data_burst(4, mod=(1, 0) if env.num_layer == 1 else (1, 2)),
        num_layer=env.num_layer,
        lookback=4,
        lookahead=2,
    )
    frames = [first, second]
    stream, packets = await run_frames(env, frames, [ChannelConfig(snr_db=30, seed=SEED)], preload=True)
    assert await no_drop_events(env) == {}
    await check_frames_against_bittrue(env, packets, stream)


@top_test
async def short_bursts_noise(dut):
    """A 5-symbol burst, then bursts of two, three, four and two symbols,
    shorter than the 7-symbol fit window, in a layout with a pilot of every
    stream in every symbol, at 20 dB. Every LLR equals the bit-true model.
    On the mrx_ffit link, a cluster whose window has a residual carries an
    estimate within the datasheet's 1 % of the mean least-squares residual
    per degree of freedom (numpy.linalg.lstsq on the raw pilots). A cluster
    without one keeps the last such estimate of its cluster index. The mean
    estimate of every burst is within NOISE_TOLERANCE_DB of the true noise
    power."""
    env = TopEnv(dut, memory=False)
    await env.reset()
    snr = 20
    layout = comb_layout(128, 6, env.num_layer)
    symbols = skip_symbols(1)
    for length in (5, 2, 3, 4, 2):
        symbols += data_burst(length, mod=(0, 0)) + skip_symbols(1)
    frame = Frame(
        fft_log2=7, guard=1, layout=layout, symbols=symbols, num_layer=env.num_layer, lookback=4, lookahead=2
    )
    monitor = ChannelMonitor(dut, env.num_ant, env.num_layer)
    channel = ChannelConfig(profile="pedestrian", snr_db=snr, seed=SEED)
    stream, packets = await run_frames(env, [frame], [channel])
    monitor.task.cancel()
    chain, results = await check_against_bittrue(env, packets, stream, stream.frames[0], env.frame_shift(frame), 4, 1)

    count = packets[0].frame_count
    true_noise = 10 ** (-snr / 10) * stream.gain**2 * frame.fft_size / 4 ** env.frame_shift(frame)
    streams = stream_list(layout)
    kept = {}
    worst = 0.0
    ratios = []
    for number, (first, last) in enumerate(frame.bursts()):
        burst = []
        for index in range(first, last + 1):
            lb = min(frame.lookback, index - first)
            la = min(frame.lookahead, last - index)
            times = np.arange(-lb, la + 1)
            per_cluster = {}
            for cluster, _, _, noise, _ in monitor.records[(count, index)]:
                per_cluster.setdefault(cluster, noise)
            for cluster in layout.allocated_clusters():
                scs = layout.cluster_scs(cluster)
                got = per_cluster[cluster]
                burst.append(got / true_noise)
                if len(times) < 3:
                    assert got == kept.get(cluster, 1), f"symbol {index} cluster {cluster}: {got}, kept {kept.get(cluster)}"
                    continue
                terms = []
                design = np.stack([times, np.ones(len(times))], axis=1)
                for position, stream_layer in streams:
                    for ant in range(env.num_ant):
                        pilots = np.array([complex(*chain.history[(index + t, ant)][scs[position]]) for t in times])
                        _, residual, _, _ = np.linalg.lstsq(design, pilots, rcond=None)
                        terms.append(float(residual[0]) * layout.boost[stream_layer] ** 2 / (len(times) - 2))
                expected = float(np.mean(terms))
                worst = max(worst, abs(got / expected - 1))
                assert abs(got / expected - 1) <= 0.01, f"symbol {index} cluster {cluster}: {got} against {expected:.1f}"
                kept[cluster] = got
        ratios.append((last - first + 1, 10 * np.log10(np.mean(burst))))
    text = ", ".join(f"{length}-symbol burst {value:+.2f} dB" for length, value in ratios)
    report_figure(dut, "noise estimate against the true noise", f"{text}; worst against lstsq {worst:.4f}")
    assert all(abs(value) <= NOISE_TOLERANCE_DB for _, value in ratios), text


@top_test
async def commit_frame_start(dut):
    """Frame starts forced between firmware writes. Frame 2 starts after its
    set was committed and a further shadow write was refused, and runs on the
    committed set. Frame 3 starts after the first of two writes of another
    set that is never committed, and runs on the reused active set. Every
    LLR of the three frames equals the bit-true model of its set."""
    env = TopEnv(dut, memory=False)
    await env.reset()
    regs = env.regs
    first = default_frame(7, env.num_layer, bursts=(3,))
    second = Frame(
        fft_log2=7,
        guard=1,
        layout=comb_layout(128, 6, env.num_layer),
        symbols=skip_symbols(1) + data_burst(4, mod=(1, 0) if env.num_layer == 1 else (1, 2)),
        num_layer=env.num_layer,
        lookback=4,
        lookahead=2,
    )
    frames = [first, second, second]
    stream, sync = make_stream(env, frames, [ChannelConfig(snr_db=30, seed=SEED)])
    committed = env.setup(second, 1, sync, sync_frame_offset(stream, stream.frames[1], len(sync)), follow=True)
    await env.load_tables(committed)
    await start_acquisition(env, stream, sync)
    env.accept_times = []
    env.feed(stream.received)
    watchdog = cocotb.start_soon(env.watchdog(stream_budget(stream, frames)))
    expected = sum(data_symbol_count(frame) for frame in frames)
    receiving = cocotb.start_soon(env.collect(expected, modulation_lookup(frames)))

    # with commit: a write to the committed set is refused until frame 2 takes it
    await wait_frame_starts(env, 1)
    await env.load_registers(committed)
    await env.firmware.write(regs["FRAME_NOISE"], 77, error_expected=True)
    assert await env.firmware.event_count(EVT_FRAME_START) == 1, "frame 2 started before the writes ended"

    # without commit: frame 3 starts between two writes of another set
    await wait_frame_starts(env, 2)
    other = env.setup(default_frame(7, env.num_layer, guard=3, lookahead=1), 0, sync, 0).registers()
    await env.firmware.write(regs["FRAME_FFT"], other[regs["FRAME_FFT"]])
    assert await env.firmware.event_count(EVT_FRAME_START) == 2, "frame 3 started before the first write"
    await wait_frame_starts(env, 3)
    await env.firmware.write(regs["FRAME_FIT"], other[regs["FRAME_FIT"]])

    packets = await receiving
    watchdog.cancel()
    words = committed.registers()
    for name in ("FRAME_FFT", "FRAME_CLUSTER", "FRAME_FIT"):
        assert await env.firmware.read(regs[name] + 0x100) == words[regs[name]], f"active {name}"
    await check_frames_against_bittrue(env, packets, stream)


@top_test
async def lookahead_decrease(dut):
    """A frame that lowers LA from 3 to 1 right after a frame with LA = 3.
    With two leading skip symbols it starts and every LLR of both frames
    equals the model. With one it is rejected (REJECT), no LLR of it leaves,
    and the first frame is unaffected."""
    env = TopEnv(dut, memory=False)
    await env.reset()
    skips = int(os.environ.get("MRX_SKIPS", "2"))
    first = default_frame(7, env.num_layer, bursts=(4,), lookahead=3)
    second = default_frame(7, env.num_layer, bursts=(4,), lookahead=1)
    second.symbols = skip_symbols(skips) + second.symbols[1:]
    frames = [first, second]
    channel = ChannelConfig(snr_db=30, seed=SEED)
    if skips >= 2:
        stream, packets = await run_frames(env, frames, [channel], preload=True)
        assert await env.firmware.event_count(EVT_REJECT) == 0
        await check_frames_against_bittrue(env, packets, stream)
        return

    stream, sync = make_stream(env, frames, [channel])
    setup = env.setup(second, 1, sync, sync_frame_offset(stream, stream.frames[1], len(sync)))
    await env.load_tables(setup)
    await start_acquisition(env, stream, sync)
    env.feed(stream.received)
    watchdog = cocotb.start_soon(env.watchdog(stream_budget(stream, frames)))
    await wait_frame_starts(env, 1)
    await env.load_registers(setup)
    packets = await env.collect(data_symbol_count(first), modulation_lookup([first]))
    await env.feeding_done()
    await ClockCycles(dut.clk, 8 * 4 * second.symbol_length)
    watchdog.cancel()
    sample_event("REJECT")
    assert await env.firmware.event_count(EVT_REJECT) >= 1
    assert await env.firmware.event_count(EVT_FRAME_START) == 1
    assert env.sink.empty(), "LLRs of the rejected frame"
    first_count = packets[0].frame_count
    assert all(p.frame_count == first_count for p in packets)
    await check_against_bittrue(env, packets, stream, stream.frames[0], env.frame_shift(stream.frames[0].frame), 4, 1)


@top_test
async def size_sequence_guard32(dut):
    """4096, 128 and 4096 points back to back at guard N/32 under traffic:
    no sample or symbol is dropped and every LLR equals the model."""
    env = TopEnv(dut, memory=False)
    await env.reset()
    large = default_frame(12, env.num_layer, bursts=(2,), lookahead=1, guard=3)
    small = default_frame(7, env.num_layer, bursts=(6,), lookahead=1, guard=3)
    frames = [large, small, large]
    channel = ChannelConfig(snr_db=30, seed=SEED)
    stream, _ = make_stream(env, frames, [channel])
    stream, packets = await run_frames(
        env, frames, [channel], preload=True, stream=stream, budget=stream_budget(stream, frames)
    )
    assert await no_drop_events(env) == {}
    await check_frames_against_bittrue(env, packets, stream)


@top_test
async def size_decrease_traffic(dut):
    """4096 points followed at once by a smaller size under traffic: no
    sample or symbol is dropped and every LLR of both frames equals the
    model."""
    env = TopEnv(dut, memory=False)
    await env.reset()
    small_log2 = int(os.environ.get("MRX_SMALL_LOG2", "11"))
    large = default_frame(12, env.num_layer, bursts=(2,), lookahead=1)
    small = default_frame(small_log2, env.num_layer, bursts=(4,), lookahead=1)
    frames = [large, small]
    channel = ChannelConfig(snr_db=30, seed=SEED)
    stream, _ = make_stream(env, frames, [channel])
    stream, packets = await run_frames(
        env, frames, [channel], preload=True, stream=stream, budget=stream_budget(stream, frames)
    )
    assert await no_drop_events(env) == {}
    await check_frames_against_bittrue(env, packets, stream)


@top_test
async def fft_size_decrease(dut):
    """4096 points with LA = 6 then a smaller size right after a burst end (128
    points and 100 symbols unless MRX_SMALL_LOG2 and MRX_SMALL_BURST say
    otherwise): no symbol is dropped."""
    env = TopEnv(dut, memory=False)
    await env.reset()
    small_log2 = int(os.environ.get("MRX_SMALL_LOG2", "7"))
    small_burst = int(os.environ.get("MRX_SMALL_BURST", "100"))
    large = default_frame(12, env.num_layer, bursts=(8,), lookahead=6, lookback=4)
    small = default_frame(small_log2, env.num_layer, bursts=(small_burst,), lookahead=6, lookback=4)
    frames = [large, small]
    channel = ChannelConfig(snr_db=30, seed=SEED)
    stream, _ = make_stream(env, frames, [channel])
    stream, packets = await run_frames(
        env, frames, [channel], preload=True, capture=False, stream=stream, budget=stream_budget(stream, frames, 4)
    )
    events = await env.events([EVT_CP_DROP, EVT_MAP_DROP])
    assert events == {EVT_CP_DROP: 0, EVT_MAP_DROP: 0}


@top_test
async def map_overhead(dut):
    """mrx_map at its largest per-frame overhead: 128 points, G = N/32, every
    subcarrier allocated in 8-subcarrier clusters with the most pilots the
    rules allow, every antenna. No symbol is lost, the FFT drops no output
    write, and every LLR equals the model."""
    env = TopEnv(dut, memory=False)
    await env.reset()
    frame = Frame(
        fft_log2=7,
        guard=3,
        layout=narrow_layout(128, env.num_layer),
        symbols=skip_symbols(1) + data_burst(12, mod=(1, 1)),
        num_layer=env.num_layer,
        lookback=4,
        lookahead=2,
    )
    stream, packets = await run_frames(env, [frame], [ChannelConfig(snr_db=30, seed=SEED)])
    assert await no_drop_events(env) == {}
    assert await env.firmware.unit_status(UNIT_FFT, FFT_STATUS_DROPPED) == 0, "FFT output writes dropped"
    await check_against_bittrue(env, packets, stream, stream.frames[0], env.frame_shift(stream.frames[0].frame), 4, 1)


@top_test
async def idle_core_reset(dut):
    """One frame on a single antenna leaves every slot pointer one frame on.
    Once every unit from mrx_fft to mrx_llr is idle, rst_n alone is pulsed,
    and a new frame on every antenna is received with every LLR equal to
    the model."""
    env = TopEnv(dut, memory=False)
    await env.reset()
    await env.firmware.write(env.regs["ANT_ACTIVE"], 1)
    frame = default_frame(7, env.num_layer, bursts=(1,))
    await run_frames(env, [frame], [ChannelConfig(snr_db=30, seed=SEED)], capture=False)

    # idle: no gate of mrx_fft to mrx_llr is enabled over a symbol period
    await ClockCycles(dut.clk, 4 * 4 * frame.symbol_length)
    gates = range(12, 19)
    before = [await env.firmware.gate_count(index) for index in gates]
    await ClockCycles(dut.clk, 4 * frame.symbol_length)
    after = [await env.firmware.gate_count(index) for index in gates]
    assert before == after, f"gates still enabled: {before} then {after}"

    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 8)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await apb_ok_first_cycle(env, dut.pclk)
    env.packets = []
    frame = default_frame(7, env.num_layer, bursts=(3,))
    stream, packets = await run_frames(env, [frame], [ChannelConfig(snr_db=30, seed=SEED + 3)])
    assert await no_drop_events(env) == {}
    await check_against_bittrue(env, packets, stream, stream.frames[0], env.frame_shift(stream.frames[0].frame), 4, 1)


async def hold_sink(env, cycles):
    """Hold tready low for cycles clocks from the first LLR beat, then keep
    it high."""
    await RisingEdge(env.dut.m_axis_llr_tvalid)
    env.sink.set_pause_generator(itertools.chain(itertools.repeat(True, cycles), itertools.repeat(False)))


@top_test
async def backpressure_drop(dut):
    """The sink holds tready low for many symbol periods from its first LLR,
    so a slot of mrx_map runs out and symbols are dropped. At 128 points the
    burst is longer than the history slots that mrx_map hands out. Drops are
    whole symbols, counted by MAP_DROP, with no LLR for them, and every other
    symbol's LLRs equal the model run with the same drops."""
    env = TopEnv(dut, memory=False)
    await env.reset()
    fft_log2 = frame_size()
    length = int(os.environ.get("MRX_BURST", "40"))
    periods = int(os.environ.get("MRX_HOLD", "24"))
    frame = default_frame(fft_log2, env.num_layer, bursts=(length,))
    channel = ChannelConfig(snr_db=30, seed=SEED)
    stream, sync = make_stream(env, [frame], [channel])
    await start_acquisition(env, stream, sync)
    cocotb.start_soon(hold_sink(env, periods * 4 * frame.symbol_length))
    env.feed(stream.received)
    watchdog = cocotb.start_soon(env.watchdog(stream_budget(stream, [frame], periods + 12)))

    # the resource that ran out, from the map status words at the first drop
    while (await env.firmware.event_count(EVT_MAP_DROP)) == 0:
        await ClockCycles(dut.clk, 200)
    history = await env.firmware.unit_status(UNIT_MAP, MAP_STATUS_HISTORY) & 0xFFFF
    report_figure(dut, "history slots in use at the first MAP_DROP", str(history))
    sample_event("MAP_DROP")
    await env.feeding_done()
    await ClockCycles(dut.clk, 8 * 4 * frame.symbol_length)
    dropped_count = await env.firmware.event_count(EVT_MAP_DROP)
    expected = data_symbol_count(frame) - dropped_count
    packets = await env.collect(expected, modulation_lookup([frame]))
    await ClockCycles(dut.clk, 4 * frame.symbol_length)
    watchdog.cancel()
    assert env.sink.empty(), "more symbols than MAP_DROP leaves"
    assert await env.firmware.event_count(EVT_CP_DROP) == 0

    delivered = check_hard_decisions(packets, stream.frames[0], lambda p: True)
    dropped = sorted(set(stream.frames[0].signal.bits) - delivered)
    assert len(dropped) == dropped_count, f"MAP_DROP {dropped_count}, symbols missing {dropped}"
    per_symbol = {}
    for packet in packets:
        per_symbol.setdefault(packet.symbol, []).append(packet)
    clusters = len(frame.layout.allocated_clusters())
    for symbol, group in per_symbol.items():
        assert len(group) == clusters * env.num_layer, f"symbol {symbol}: {len(group)} packets"
        assert group[-1].eos and sum(p.eos for p in group) == 1, f"symbol {symbol} is not whole"
    report_figure(dut, "dropped symbols", str(dropped))
    await check_against_bittrue(env, packets, stream, stream.frames[0], env.frame_shift(frame), 4, 1, dropped=dropped)


class PathProbe:
    """Times of the handshakes on the latency path, for the breakdown of the
    worst symbol: per antenna the FFT entry taken by mrx_map, the START,
    first pilot and END beats to mrx_ls, the frame opened to mrx_tfit and
    its first pilot written, the first history read of cluster 0 of the
    frame's slot, the first cluster of a stream slot fitted for
    every antenna, the last tfit_ls beat of each antenna, the CPE offered to
    mrx_eq and the first H beat offered by mrx_ffit. The fit, tfit_ls and
    CPE events carry no descriptor, so they are matched to the data symbols
    in the order of the records of mrx_tfit. times maps (frame count,
    symbol) to a dict of event times in ns."""

    def __init__(self, dut, num_ant):
        self.dut = dut
        self.num_ant = num_ant
        self.times = {}
        self.records = []
        self.beats = []
        self.cpes = []
        self.task = cocotb.start_soon(self.run())

    def mark(self, key, name, first=False):
        if key is None:
            return
        entry = self.times.setdefault(key, {})
        if first and name in entry:
            return
        entry[name] = cocotb.utils.get_sim_time("ns")

    def resolve(self):
        """Attach the events kept in symbol order to their symbols."""
        for index, key in enumerate(self.records):
            entry = self.times.setdefault(key, {})
            if index < len(self.cpes):
                entry["cpe"] = self.cpes[index]
            if index < len(self.beats):
                entry.update(self.beats[index])

    async def run(self):
        dut = self.dut
        edge = RisingEdge(dut.clk)
        slots = [None, None]
        done = 0
        cpe_shown = False
        beats = {}
        offered = None
        slot_keys = {}
        mapped = opened = fitting = None
        while True:
            await edge
            now = cocotb.utils.get_sim_time("ns")
            if int(dut.fft_map_valid.value) and int(dut.map_fft_ready.value):
                desc = int(dut.fft_map_desc.value)
                self.mark((desc & 0xFF, desc >> 8 & 0xFF), f"fft_take{int(dut.fft_map_ant.value)}")
            if int(dut.map_ls_valid.value):
                kind = int(dut.map_ls_type.value)
                if kind in (1, 2):
                    desc = int(dut.map_ls_desc.value)
                    key = (desc & 0xFF, desc >> 8 & 0xFF)
                    ant = int(dut.map_ls_ant.value)
                    self.mark(key, f"{'map_start' if kind == 1 else 'map_end'}{ant}")
                    if kind == 1:
                        slot_keys[int(dut.map_ls_slot.value)] = key
                        mapped = (key, ant)
                elif kind == 0 and mapped is not None:
                    self.mark(mapped[0], f"map_pilot{mapped[1]}", first=True)
            if int(dut.ls_tfit_open.value):
                desc = int(dut.ls_tfit_desc.value)
                opened = ((desc & 0xFF, desc >> 8 & 0xFF), int(dut.ls_tfit_ant.value))
                self.mark(opened[0], f"ls_open{opened[1]}")
            if int(dut.ls_tfit_pilot.value) and opened is not None:
                self.mark(opened[0], f"ls_pilot{opened[1]}", first=True)
            if int(dut.tfit_hist_rd_en.value) and int(dut.tfit_hist_rd_cluster.value) == 0:
                key = slot_keys.get(int(dut.tfit_hist_rd_slot.value))
                ant = int(dut.tfit_hist_rd_ant.value)
                self.mark(key, f"hist_read{ant}", first=True)
                if ant == self.num_ant - 1:
                    fitting = key
            if fitting is not None and int(dut.u_tfit.cluster_wr_en.value):
                self.mark(fitting, "cluster_word", first=True)
            if fitting is not None and int(dut.ffit_tfit_rd_en.value):
                self.mark(fitting, "ffit_read", first=True)
            if int(dut.tfit_ffit_valid.value) and int(dut.ffit_tfit_ready.value):
                desc = int(dut.tfit_ffit_desc.value)
                info = int(dut.tfit_ffit_info.value)
                if not info & 1:
                    key = (desc & 0xFF, desc >> 8 & 0xFF)
                    slots[info >> 2 & 1] = key
                    self.records.append(key)
            counts = int(dut.tfit_ffit_done.value)
            for slot in range(2):
                if (counts >> (10 * slot)) & 0x3FF and not (done >> (10 * slot)) & 0x3FF:
                    self.mark(slots[slot], "fit_first", first=True)
            done = counts
            if int(dut.tfit_ls_valid.value) and int(dut.tfit_ls_last.value):
                ant = int(dut.tfit_ls_ant.value)
                beats[f"tfit_ls_last{ant}"] = now
                if ant == self.num_ant - 1:
                    self.beats.append(beats)
                    beats = {}
            valid = int(dut.ls_eq_cpe_valid.value)
            if valid and not cpe_shown:
                self.cpes.append(now)
            cpe_shown = valid and not int(dut.eq_ls_cpe_ready.value)
            if int(dut.ffit_eq_valid.value) and int(dut.ffit_eq_sos.value):
                desc = int(dut.ffit_eq_desc.value)
                key = (desc & 0xFF, desc >> 8 & 0xFF)
                if key != offered:
                    self.mark(key, "ffit_offer")
                    offered = key


@top_test
async def latency_sink_ready(dut):
    """One FFT size, four frames back to back at guards N/4, N/8, N/16 and
    N/32, every cluster allocated, the sink always ready. The last LLR of
    symbol n leaves within two symbol periods after the last sample of
    symbol period n + LA is accepted. The last symbol of each burst is also
    reported against its own last sample."""
    env = TopEnv(dut, memory=False)
    await env.reset()
    fft_log2 = frame_size()
    mod = (3, 3) if env.num_layer == 2 else (3, 0)
    pilots = os.environ.get("MRX_ROW_PILOTS")
    frames = []
    for guard in range(4):
        if pilots is None:
            layout = full_layout(fft_log2, env.num_layer)
        else:
            layout = dense_layout(fft_log2, env.num_layer, int(pilots))
        frame = Frame(
            fft_log2=fft_log2,
            guard=guard,
            layout=layout,
            symbols=skip_symbols(1) + data_burst(4 if fft_log2 < 11 else 3, mod=mod),
            num_layer=env.num_layer,
            lookback=4,
            lookahead=1,
        )
        frames.append(frame)
    channel = ChannelConfig(snr_db=30, seed=SEED)
    stream, _ = make_stream(env, frames, [channel])
    probe = StageProbe(dut) if fft_log2 <= 8 else None
    path = PathProbe(dut, env.num_ant) if fft_log2 <= 8 else None
    stream, packets = await run_frames(
        env, frames, [channel], preload=True, capture=False, stream=stream, budget=stream_budget(stream, frames)
    )
    figures = latency_figures(env, packets, stream)
    case = f"{1 << fft_log2} points"
    if pilots is not None:
        case += f" with {pilots} pilots per cluster and row"

    # where the worst symbol spent its time, in clocks from its reference sample
    if probe is not None:
        probe.task.cancel()
        number, symbol, periods, _ = max(figures, key=lambda figure: figure[2])
        frame = frames[number]
        reference = packets[0].frame_count + number
        ends = {p.symbol: p.time_ns for p in packets if p.eos and p.frame_count == reference}
        start = ends[symbol] - periods * 4 * frame.symbol_length * 2
        stages = probe.times.get((reference, symbol), {})
        steps = [f"{name} {(stages[name] - start) / 2:.0f}" for name in StageProbe.STAGES if name in stages]
        steps.append(f"llr_eos {(ends[symbol] - start) / 2:.0f}")
        later = probe.times.get((reference, symbol + frame.lookahead), {})
        if "map_end" in later:
            steps.insert(0, f"map_end of symbol n + LA {(later['map_end'] - start) / 2:.0f}")
        report_figure(dut, f"worst latency at {case}, clocks after the reference sample", ", ".join(steps))
        path.task.cancel()
        path.resolve()
        for name, key in (("n + LA", (reference, symbol + frame.lookahead)), ("n", (reference, symbol))):
            events = sorted(path.times.get(key, {}).items(), key=lambda item: item[1])
            text = ", ".join(f"{event} {(time - start) / 2:.0f}" for event, time in events)
            report_figure(dut, f"path of symbol {name} at {case}, clocks after the reference sample", text)
    names = ("N/4", "N/8", "N/16", "N/32")
    lines = []
    for number, name in enumerate(names):
        values = [(periods, clipped) for frame, _, periods, clipped in figures if frame == number]
        lines.append(f"{name}: " + " ".join(f"{value:.3f}" for value, _ in values) + f" (last from its own end {values[-1][1]:.3f})")
    text = "; ".join(lines)
    report_figure(dut, f"latency at {case} (symbol periods)", text)
    assert await no_drop_events(env) == {}
    assert max(periods for _, _, periods, _ in figures) <= 2.0, text


# ----------------------------------------------------------------------------
# pytest entries
# ----------------------------------------------------------------------------
BUILDS = ["large", "small"]


@pytest.mark.parametrize("build", BUILDS)
@pytest.mark.parametrize("fft_log2", [7, 8, 9])
def test_end_to_end(build, fft_log2):
    run_top("end_to_end", build, fft_log2)


@pytest.mark.parametrize("build", BUILDS)
def test_worked_layout(build):
    run_top("worked_layout_window", build, 7)


@pytest.mark.parametrize("build", BUILDS)
def test_backpressure_random(build):
    run_top("backpressure_random", build, 7)


@pytest.mark.parametrize(
    "build,fft_log2,burst,hold", [("large", 7, 150, 140), pytest.param("small", 11, 18, 14, marks=pytest.mark.long)]
)
def test_backpressure_drop(build, fft_log2, burst, hold):
    run_top("backpressure_drop", build, fft_log2, extra_env={"MRX_BURST": str(burst), "MRX_HOLD": str(hold)})


@pytest.mark.parametrize("build", BUILDS)
def test_two_users_back_to_back(build):
    run_top("two_users_back_to_back", build, 7)


@pytest.mark.parametrize("build", BUILDS)
def test_bursts_before_skip(build):
    run_top("bursts_before_skip", build, 7)


@pytest.mark.parametrize("build", BUILDS)
def test_lookahead_zero_short_bursts(build):
    run_top("lookahead_zero_short_bursts", build, 7)


@pytest.mark.parametrize("build", BUILDS)
def test_core_reset_mid_traffic(build):
    run_top("core_reset_mid_traffic", build, 7)


@pytest.mark.parametrize("build", BUILDS)
def test_apb_reset_mid_traffic(build):
    run_top("apb_reset_mid_traffic", build, 7)


@pytest.mark.parametrize("build", BUILDS)
def test_one_cycle_core_reset_during_apb(build):
    run_top("one_cycle_core_reset_during_apb", build)


@pytest.mark.parametrize("build", BUILDS)
def test_gates_open_in_reset(build):
    run_top("gates_open_in_reset", build, 7)


@pytest.mark.parametrize("offset", ["2.45", "2.55", "-3.5"])
def test_frequency_offset_half_subcarrier(offset):
    run_top("frequency_offset_half_subcarrier", "large", extra_env={"MRX_CFO": offset})


def test_rank_deficient_channel():
    run_top("rank_deficient_channel", "large", 7)


@pytest.mark.long
def test_fft_size_decrease():
    run_top("fft_size_decrease", "large")


@pytest.mark.long
def test_fft_size_decrease_2048():
    run_top("fft_size_decrease", "large", extra_env={"MRX_SMALL_LOG2": "11", "MRX_SMALL_BURST": "12"})


def test_ml_burst_with_drop():
    run_top("ml_burst_with_drop", "large")


LATENCY_CASES = [pytest.param(build, size, None, id=f"{build}-{size}") for build, size in
                 (("large", 7), ("large", 8), ("large", 9), ("large", 10), ("small", 7), ("small", 9))]
LATENCY_CASES += [pytest.param(build, size, None, id=f"{build}-{size}", marks=pytest.mark.long)
                  for build, size in (("large", 11), ("large", 12), ("small", 11))]
# Every cluster allocated at 128 points with one or two pilots per row, or
# with pilot-free odd rows. In the large build the LLR port needs two beats per
# data RE, so the last LLR cannot leave before the first RE plus 2 D clocks,
# and the first H beat of the worst symbol comes too late for that
# (Malambo-RX Interface Datasheet, section 10.7.11).
DENSE_MISS = {
    0: "missed latency target: 2.047 symbol periods at G = N/32 with 128 data REs (1,081 clocks, target 1,056)",
    1: "missed latency target: 2.015 symbol periods at G = N/32 with 120 data REs (1,064 clocks, target 1,056)",
    2: "missed latency target: 2.002 symbol periods at G = N/32 with 112 data REs (1,057 clocks, target 1,056)",
}
LATENCY_CASES += [pytest.param("large", 7, pilots, id=f"large-7-pilots{pilots}",
                               marks=pytest.mark.xfail(strict=True, reason=DENSE_MISS[pilots]))
                  for pilots in (0, 1, 2)]
LATENCY_CASES += [pytest.param("small", 7, pilots, id=f"small-7-pilots{pilots}") for pilots in (0, 1, 2)]


@pytest.mark.parametrize("build,fft_log2,pilots", LATENCY_CASES)
def test_latency_sink_ready(build, fft_log2, pilots):
    extra_env = {} if pilots is None else {"MRX_ROW_PILOTS": str(pilots)}
    run_top("latency_sink_ready", build, fft_log2, extra_env=extra_env)


def test_throughput():
    run_top("throughput", "large")


@pytest.mark.parametrize("profile", ["pedestrian", "vehicular_a"])
@pytest.mark.parametrize("build", BUILDS)
def test_channel_mse(build, profile):
    run_top("channel_mse", build, extra_env={"MRX_PROFILE": profile})


@pytest.mark.parametrize("build", BUILDS)
def test_noiseless_evm(build):
    run_top("noiseless_evm", build)


@pytest.mark.parametrize("build", BUILDS)
def test_band_edge_cluster(build):
    run_top("band_edge_cluster", build)


@pytest.mark.parametrize("build", BUILDS)
def test_size_and_pattern_change(build):
    run_top("size_and_pattern_change", build)


@pytest.mark.parametrize("build", BUILDS)
def test_short_bursts_noise(build):
    run_top("short_bursts_noise", build)


def test_commit_frame_start():
    run_top("commit_frame_start", "large")


@pytest.mark.parametrize("skips", ["1", "2"])
def test_lookahead_decrease(skips):
    run_top("lookahead_decrease", "large", extra_env={"MRX_SKIPS": skips})


def test_size_sequence_guard32():
    run_top("size_sequence_guard32", "large")


def test_size_decrease_traffic():
    run_top("size_decrease_traffic", "large", extra_env={"MRX_SMALL_LOG2": "11"})


def test_map_overhead():
    run_top("map_overhead", "large")


@pytest.mark.parametrize("build", BUILDS)
def test_idle_core_reset(build):
    run_top("idle_core_reset", build)
