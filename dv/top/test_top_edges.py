# ============================================================================
# test_top_edges.py : top-level tests of cut bursts, antennas and G = N/32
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

import test_top as top  # noqa: E402
import test_top_ml as tml  # noqa: E402
from model.bittrue.chain import BitTrueChain  # noqa: E402
from model.channel import ChannelConfig  # noqa: E402
from model.frame import KIND_DATA, Frame, data_burst, ml_burst, skip_symbols, worked_layout  # noqa: E402

SEED = top.SEED
EVT_ML_DROP = 6
DESC_KIND = 34
DESC_SEG_START = 47
DESC_ANT_MASK = 65
DESC_DROP = 76


def frame_size():
    return int(os.environ.get("MRX_FFT_LOG2", "7"))


# ----------------------------------------------------------------------------
# Descriptor monitor
# ----------------------------------------------------------------------------
class MaskMonitor:
    """ANT_MASK and SEG_START of every data symbol on the ffit_eq link, by
    frame count and symbol."""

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
                if (desc >> DESC_KIND) & 3 != KIND_DATA or (desc >> DESC_DROP) & 1:
                    continue
                key = (desc & 0xFF, (desc >> 8) & 0xFF)
                self.fields[key] = ((desc >> DESC_ANT_MASK) & 0xF, bool((desc >> DESC_SEG_START) & 1))


def check_packets(env, packets, expected, frame, frame_count):
    """Packets of one frame against expected (symbol, cluster, layer, eos,
    erase, llrs), in order."""
    layers = frame.num_layer
    got = [
        (p.symbol, p.cluster, p.layer, p.eos, p.erase, p.llrs)
        for p in packets
        if p.frame_count == frame_count and p.layer < layers and p.symbol < len(frame.symbols)
    ]
    for want, seen in zip(expected, got):
        assert want == seen, f"symbol {want[0]} cluster {want[1]} layer {want[2]}: expected {want[3:]} seen {seen[3:]}"
    assert len(got) == len(expected), f"{len(got)} packets against {len(expected)} expected"


# ----------------------------------------------------------------------------
# ML bursts cut by a frame end
# ----------------------------------------------------------------------------
def cut_ml_frames(fft_log2, num_layer):
    """Three continued ML frames. Frames 1 and 3 hold two bursts back to back
    (M = 1), which need both ML banks, and end after the first data symbol
    of the second. Frame 2 (M = 2) ends after the first preamble of its
    second burst. No cut symbol carries BURST_END. Frame 3 repeats the
    tables of frame 1, so it is loaded into the same bank without a table
    write while frame 1 may still be in flight."""
    frames = []
    for number in range(3):
        frame = tml.ml_frame(fft_log2, num_layer, 2 if number == 1 else 1, bursts=1, data_length=2 if number != 1 else 1)
        frames.append(frame)
    for number in (0, 2):
        cut = ml_burst(num_layer, 1, 1, user=1)
        cut[-1].burst_end = False
        frames[number].symbols = frames[number].symbols[:-1] + cut
    cut = ml_burst(num_layer, 2, 1, user=2)[:1]
    cut[0].burst_end = False
    frames[1].symbols += cut
    return frames


@top.top_test
async def ml_cut_by_frame_end(dut):
    """ML bursts cut by the frame end without BURST_END, in their data and in
    their preambles, followed by further ML bursts in continued frames. No
    preamble is dropped, no symbol is erased, and every LLR of every frame
    equals the bit-true model."""
    env = top.TopEnv(dut, memory=False)
    await env.reset()
    frames = cut_ml_frames(frame_size(), env.num_layer)
    config = ChannelConfig(profile="flat", static=True, snr_db=30, seed=SEED)
    stream, packets = await top.run_frames(env, frames, [config], preload=True)
    samples = await top.front_end_samples(env, stream)
    shift = await top.frame_start_shift(env, stream, stream.frames[0])
    assert shift == 0, f"frame start found {shift} samples from the model's"

    events = await env.events([EVT_ML_DROP, top.EVT_MAP_DROP, top.EVT_CP_DROP, top.EVT_ERASE])
    assert not any(events.values()), f"drop or erase events {events}"
    erased = sorted((p.frame_count, p.symbol) for p in packets if p.erase)
    assert not erased, f"erased symbols {erased}"
    cpe = iter(env.cpe)
    for number, stream_frame in enumerate(stream.frames):
        seen = top.check_sure_decisions(
            dut, packets, stream_frame, samples, env.num_ant, lambda p, n=number: p.frame_count == n + 1
        )
        assert seen == tml.data_indices(stream_frame), f"frame {number}: symbols {sorted(seen)}"
        await tml.check_llrs(
            env,
            packets,
            stream,
            stream_frame,
            frame_count=number + 1,
            cpe=cpe,
            samples=samples,
            window_start=stream_frame.window_start,
        )


# ----------------------------------------------------------------------------
# One active antenna, with the others powered up and down
# ----------------------------------------------------------------------------
def one_layer_frame(fft_log2, length):
    """Every subcarrier allocated in the worked layout's clusters, one
    16-QAM layer, so one antenna can carry the frame alone."""
    size = 1 << fft_log2
    layout = worked_layout(size, size // 14, first_sc=size - 14 * (size // 14))
    return Frame(
        fft_log2=fft_log2,
        guard=1,
        layout=layout,
        symbols=skip_symbols(1) + data_burst(length, mod=(1, 1)) + skip_symbols(1),
        num_layer=1,
        lookback=4,
        lookahead=2,
    )


async def write_at_symbol(env, stream, stream_frame, symbol, value):
    """Write ANT_ACTIVE once antenna 0 has taken the middle sample of symbol."""
    frame = stream_frame.frame
    middle = stream_frame.offset + top.stream_delay(stream) + int(stream_frame.signal.symbol_start[symbol])
    middle += frame.symbol_length // 2
    while env.position[0] < middle:
        await ClockCycles(env.dut.clk, 8)
    await env.firmware.write(env.regs["ANT_ACTIVE"], value)


async def start_on_antennas(env, stream, sync, mask):
    """start_acquisition with the correlators summing over mask only."""
    await env.configure(stream.frames[0].frame, 0, sync, top.sync_frame_offset(stream, stream.frames[0], len(sync)))
    await env.firmware.enable_framing()
    setup = top.acquisition_setup(stream, env.num_ant)
    setup.ant_mask = mask
    await env.firmware.configure_sync(setup)
    env.start_capture(stream.received.shape[1])
    cocotb.start_soon(top.stop_search(env, setup))


def mask_segments(masks, first, last):
    """(first, last, mask) runs of equal ANT_MASK over the data symbols."""
    runs = []
    for index in range(first, last + 1):
        if runs and runs[-1][2] == masks[index]:
            runs[-1][1] = index
        else:
            runs.append([index, index, masks[index]])
    return [tuple(run) for run in runs]


@top.top_test
async def one_antenna_active(dut):
    """One antenna of the build active at the rated input rate, every
    subcarrier allocated. The others are powered up in the middle of symbol
    3 and down again in the middle of symbol 6. ANT_MASK changes only at the
    next symbol boundaries (the power-up at most one symbol later, while the
    lanes join), every change starts a fit segment, and every LLR equals the
    bit-true model run per segment on exactly the antennas of its mask."""
    env = top.TopEnv(dut, memory=False)
    await env.reset()
    everyone = (1 << env.num_ant) - 1
    await env.firmware.write(env.regs["ANT_ACTIVE"], 1)
    frame = one_layer_frame(frame_size(), 10)
    stream, sync = top.make_stream(env, [frame], [ChannelConfig(profile="flat", snr_db=30, seed=SEED)])
    stream_frame = stream.frames[0]
    masks = MaskMonitor(dut)
    await start_on_antennas(env, stream, sync, 1)
    env.stream = stream
    env.feed(stream.received)
    up, down = 3, 6
    cocotb.start_soon(write_at_symbol(env, stream, stream_frame, up, everyone))
    cocotb.start_soon(write_at_symbol(env, stream, stream_frame, down, 1))
    watchdog = cocotb.start_soon(env.watchdog(4 * stream.received.shape[1] * 3 + 200000))
    packets = await env.collect(top.data_symbol_count(frame), top.modulation_lookup([frame]))
    watchdog.cancel()
    await env.feeding_done()
    await ClockCycles(dut.clk, 200)

    # masks and segments seen on the ffit_eq link
    data = [i for i, s in enumerate(frame.symbols) if s.kind == KIND_DATA]
    seen = {symbol: masks.fields[(1, symbol)] for symbol in data}
    mask_of = {symbol: mask for symbol, (mask, _) in seen.items()}
    dut._log.info("ANT_MASK per symbol %s", {s: hex(m) for s, m in mask_of.items()})
    assert all(mask_of[s] == 1 for s in data if s <= up), f"masks before the power-up {mask_of}"
    assert mask_of[up + 2] == everyone, f"antennas not in ANT_MASK two symbols after the power-up: {mask_of}"
    assert mask_of[up + 1] in (1, everyone), f"symbol {up + 1} mask {mask_of[up + 1]:#x}"
    assert all(mask_of[s] == everyone for s in data if up + 2 <= s <= down), f"masks before the power-down {mask_of}"
    assert all(mask_of[s] == 1 for s in data if s > down), f"masks after the power-down {mask_of}"
    segments = mask_segments(mask_of, data[0], data[-1])
    for first, _, _ in segments:
        assert seen[first][1], f"symbol {first}: no SEG_START at a change of ANT_MASK"
    for symbol in data:
        if symbol not in [first for first, _, _ in segments]:
            assert not seen[symbol][1], f"symbol {symbol}: SEG_START without a change"
    status = await env.firmware.read(env.regs["ANT_STATUS"])
    assert env.regs.get("ANT_STATUS", "APPLIED", status) == 1, f"ANT_STATUS {status:#x} after the power-down"

    # expected values per segment, on the antennas of its mask
    samples = env.fe_samples
    cpe = iter(env.cpe)
    kept_noise = {}
    expected = []
    for first, last, mask in segments:
        antennas = [a for a in range(env.num_ant) if mask >> a & 1]
        for symbol in range(first, last + 1):
            start = stream_frame.window_start[symbol]
            window = env.fe_seen[antennas, start : start + frame.fft_size]
            assert np.all(window), f"symbol {symbol}: fe link missed samples of antennas {antennas}"
        chain = BitTrueChain(frame, len(antennas), env.frame_shift(frame), noise_floor=env.noise_floor, kept_noise=kept_noise)
        chain.segment_spans = [(first, last)]
        results = chain.run(samples[antennas], stream_frame.window_start)
        for index in sorted(results):
            angle, phasor = next(cpe)
            x, y = results[index].cpe_sums
            error = (angle - np.arctan2(y, x) * 65536 / (2 * np.pi) + 32768) % 65536 - 32768
            assert abs(error) <= top.CPE_ANGLE_TOLERANCE, f"symbol {index}: CPE angle {angle} off by {error:.2f} LSB"
            chain.equalize(results[index], phasor)
            for cluster, layer, eos, llrs in results[index].packets:
                expected.append((index, cluster, layer, eos and frame.num_layer == env.num_layer, False, llrs))
    check_packets(env, packets, expected, frame, 1)
    top.check_hard_decisions(packets, stream_frame, lambda p: True)


# ----------------------------------------------------------------------------
# Acquisition and framing at 128 points, G = N/32
# ----------------------------------------------------------------------------
@top.top_test
async def acquisition_guard32(dut):
    """Acquisition from reset at 128 points and G = N/32 (a 4-sample prefix)
    with an offset of 1.3 subcarriers and a timing offset, and a continued
    second frame of another schedule. The frame start is found on the
    model's sample, the NCO takes up the offset within 0.05 subcarrier, and
    every LLR of both frames equals the bit-true model with hard decisions
    equal to the sent bits. Frame 2's tables are written before the
    acquisition, because a whole table load takes longer than frame 1."""
    env = top.TopEnv(dut, memory=False)
    await env.reset()
    frames = [top.default_frame(7, env.num_layer, bursts=bursts, guard=3) for bursts in ((3, 4), (5,))]
    for frame in frames:
        for symbol in frame.symbols:
            symbol.mod = (1, 1)
    config = ChannelConfig(profile="flat", snr_db=30, seed=SEED, cfo_subcarriers=1.3, timing_offset=5)
    stream, packets = await top.run_frames(env, frames, [config], preload=True)
    await top.check_frames_against_bittrue(env, packets, stream)
    first = packets[0].frame_count
    for number, stream_frame in enumerate(stream.frames):
        seen = top.check_hard_decisions(packets, stream_frame, lambda p, n=number: p.frame_count == (first + n) & 0xFF)
        assert seen == set(stream_frame.signal.bits), f"frame {number}: symbols {sorted(seen)}"
    _, freq, _ = env.nco
    found = ((freq + (1 << 31)) % (1 << 32) - (1 << 31)) * 128 / 2**32
    dut._log.info("NCO frequency %.4f subcarriers for an offset of 1.3", found)
    assert abs(found - 1.3) <= 0.05, f"NCO frequency {found:.3f} subcarriers for an offset of 1.3"


# ----------------------------------------------------------------------------
# pytest entries
# ----------------------------------------------------------------------------
@pytest.mark.parametrize("build", top.BUILDS)
def test_ml_cut_by_frame_end(build):
    top.run_top("ml_cut_by_frame_end", build, 7, module=sys.modules[__name__])


@pytest.mark.parametrize("build", top.BUILDS)
def test_one_antenna_active(build):
    top.run_top("one_antenna_active", build, 7, module=sys.modules[__name__])


@pytest.mark.parametrize("build", top.BUILDS)
def test_acquisition_guard32(build):
    top.run_top("acquisition_guard32", build, 7, module=sys.modules[__name__])
