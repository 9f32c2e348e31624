# ============================================================================
# test_top_waived.py : top-level cases for rarely reached cover bins
# ============================================================================

import sys
from pathlib import Path

import numpy as np
import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent))
sys.path.insert(0, str(HERE))

import cocotb  # noqa: E402
from cocotb.triggers import ClockCycles  # noqa: E402

import test_top as top  # noqa: E402
from model.channel import ChannelConfig  # noqa: E402
from model.firmware import TBL, UNIT_FE  # noqa: E402

SEED = top.SEED

# Event indices and status words
EVT_ERASE = 7
EVT_DC_CLIP = 18
UNIT_FFIT = 7
FFIT_STATUS_ERASED = 1
FE_STATUS_DC = 4

# Guards of the frames at each large size, the first one acquired. Every
# frame of a case has the same tables, so each later one is loaded into its
# bank before the acquisition or while the frame two before it runs.
SIZE_GUARDS = {11: (3, 0, 2), 12: (2, 0)}

# DC filter set-up
DC_SHIFT = 2
DC_LEVEL = 30000
DC_HIGH_SAMPLES = 24
DC_LOW_SAMPLES = 12
DC_TAIL_SAMPLES = 28
DC_OTHER_LANE = complex(5000, -7000)


# ----------------------------------------------------------------------------
# Frame sizes and guards
# ----------------------------------------------------------------------------
@top.top_test
async def size_guards(dut):
    """One frame of the size under test at each guard of SIZE_GUARDS, back to
    back under traffic, each a skip symbol and a one-symbol burst. No sample
    or symbol is dropped and every LLR of every frame equals the bit-true
    model."""
    env = top.TopEnv(dut, memory=False)
    await env.reset()
    fft_log2 = top.frame_size()
    frames = []
    for guard in SIZE_GUARDS[fft_log2]:
        frame = top.default_frame(fft_log2, env.num_layer, bursts=(1,), lookahead=1, guard=guard)
        frame.symbols = frame.symbols[:-1]
        frames.append(frame)
    channel = ChannelConfig(snr_db=30, seed=SEED)
    stream, _ = top.make_stream(env, frames, [channel])
    stream, packets = await top.run_frames(
        env, frames, [channel], preload=True, stream=stream, budget=top.stream_budget(stream, frames)
    )
    assert await top.no_drop_events(env) == {}
    await top.check_frames_against_bittrue(env, packets, stream)


# ----------------------------------------------------------------------------
# DC removal clipping
# ----------------------------------------------------------------------------
def dc_filter(samples, shift):
    """Output, subtracted value and clip flag of every sample of one lane,
    from the DC filter rules of the front-end section, starting from a zero
    accumulator."""
    accumulator = [0, 0]
    outputs, subtracted, clipped = [], [], []
    for sample in samples:
        parts = (int(sample.real), int(sample.imag))
        result, value, clip = [], [], False
        for index, x in enumerate(parts):
            d = ((accumulator[index] >> shift) + 0x8000) % 0x10000 - 0x8000
            y = x - d
            clip |= not -32768 <= y <= 32767
            result.append(min(max(y, -32768), 32767))
            value.append(d)
            total = accumulator[index] + x - (accumulator[index] >> shift)
            accumulator[index] = (total + (1 << 31)) % (1 << 32) - (1 << 31)
        outputs.append(complex(*result))
        subtracted.append(tuple(value))
        clipped.append(clip)
    return outputs, subtracted, clipped


def dc_lanes(num_ant):
    """Lane 0 holds a step from +DC_LEVEL to -DC_LEVEL in I, which clips
    while the filter follows it, and then a zero tail. The other lanes hold a
    constant that never clips."""
    step = [complex(DC_LEVEL, 1000)] * DC_HIGH_SAMPLES + [complex(-DC_LEVEL, 1000)] * DC_LOW_SAMPLES
    lanes = [step + [0j] * DC_TAIL_SAMPLES]
    length = len(lanes[0])
    lanes += [[DC_OTHER_LANE] * length for _ in range(1, num_ant)]
    return np.array(lanes)


@top.top_test
async def dc_clip(dut):
    """A 128-point frame with DC removal off, every LLR equal to the bit-true
    model. Then DC removal is turned on with k = DC_SHIFT and a short stream
    follows in which lane 0 steps from full positive to full negative DC.
    DC_CLIP counts exactly the samples that the filter model clips, and the
    DC status word of every lane equals the model's value for its last
    sample."""
    env = top.TopEnv(dut, memory=False)
    await env.reset()
    frame = top.default_frame(7, env.num_layer, bursts=(2,))
    stream, packets = await top.run_frames(env, [frame], [ChannelConfig(snr_db=30, seed=SEED)])
    assert await top.no_drop_events(env) == {}
    await top.check_against_bittrue(env, packets, stream, stream.frames[0], env.frame_shift(frame), 4, 1)
    assert await env.firmware.event_count(EVT_DC_CLIP) == 0, "DC_CLIP with DC removal off"

    # DC removal on, keeping the power window length
    address = env.regs.unit_cfg(UNIT_FE, 0)
    control = await env.firmware.read(address)
    await env.firmware.write(address, (control & ~0xF1) | 1 | DC_SHIFT << 4)
    await ClockCycles(dut.clk, 20)

    lanes = dc_lanes(env.num_ant)
    env.feed(lanes)
    await env.feeding_done()
    await ClockCycles(dut.clk, 200)
    clips = await env.firmware.event_count(EVT_DC_CLIP)
    expected_clips = sum(dc_filter(lanes[0], DC_SHIFT)[2])
    assert expected_clips > 0
    assert clips == expected_clips, f"DC_CLIP counted {clips}, the filter model clips {expected_clips} samples"
    for ant in range(env.num_ant):
        _, subtracted, clipped = dc_filter(lanes[ant], DC_SHIFT)
        if ant:
            assert not any(clipped)
        real, imag = subtracted[-1]
        expected = (real & 0xFFFF) | (imag & 0xFFFF) << 16
        word = await env.firmware.unit_status(UNIT_FE, FE_STATUS_DC + ant)
        assert word == expected, f"DC[{ant}] {word:#010x}, model {expected:#010x}"


# ----------------------------------------------------------------------------
# Cluster erasure
# ----------------------------------------------------------------------------
class ErasedSetup:
    """A frame set whose FFIT_MASK entries of layer 0 are written invalid, so
    no present-stream mask of that layer finds a weight set."""

    def __init__(self, setup, regs):
        self.setup = setup
        first = regs.table(setup.bank, TBL["FFIT_MASK"], 0)
        self.masks = range(first, first + 4 * 256, 4)

    def writes(self):
        return [(address, 0 if address in self.masks else word) for address, word in self.setup.writes()]


@top.top_test
async def erased_frame(dut):
    """Two 128-point frames back to back. The first is loaded as usual and
    every LLR equals the bit-true model. The second has no valid FFIT_MASK
    entry for layer 0, so every cluster of its data symbols is erased: its
    packets are those of the model with the erase flag set and every LLR
    zero, and ERASE and the erased-cluster count of mrx_ffit each rise by
    one per cluster and symbol."""
    env = top.TopEnv(dut, memory=False)
    await env.reset()
    frames = [top.default_frame(7, env.num_layer, bursts=(2,)) for _ in range(2)]
    stream, sync = top.make_stream(env, frames, [ChannelConfig(snr_db=30, seed=SEED)])
    offset = top.sync_frame_offset(stream, stream.frames[1], len(sync))
    erased = ErasedSetup(env.setup(frames[1], 1, sync, offset), env.regs)
    await env.load_tables(erased)
    await top.start_acquisition(env, stream, sync)
    env.feed(stream.received)
    watchdog = cocotb.start_soon(env.watchdog(top.stream_budget(stream, frames)))
    expected_symbols = sum(top.data_symbol_count(frame) for frame in frames)
    receiving = cocotb.start_soon(env.collect(expected_symbols, top.modulation_lookup(frames)))
    await top.wait_frame_starts(env, 1)
    top.sample_frame(frames[1])
    await env.load_registers(erased)
    packets = await receiving
    watchdog.cancel()
    assert await top.no_drop_events(env) == {}

    # first frame against the model
    first_count = packets[0].frame_count
    shift = env.frame_shift(frames[0])
    _, results = await top.check_against_bittrue(
        env, packets, stream, stream.frames[0], shift, env.llr_shift, env.noise_floor, frame_count=first_count
    )
    assert not any(p.erase for p in packets if p.frame_count == first_count), "erase flag in the first frame"

    # second frame erased, packet for packet
    samples = await top.front_end_samples(env, stream)
    _, second_results, expected = top.bittrue_packets(
        env, samples, stream.frames[1], shift, env.llr_shift, env.noise_floor, env.cpe[len(results) :]
    )
    second = [p for p in packets if p.frame_count == (first_count + 1) & 0xFF]
    got = [(p.symbol, p.cluster, p.layer, p.eos, p.llrs) for p in second]
    zeros = [(symbol, cluster, layer, eos, [0] * len(llrs)) for symbol, cluster, layer, eos, llrs in expected]
    assert got == zeros, "erased frame packets"
    assert all(p.erase for p in second), "erase flag missing in the second frame"
    clusters = len(frames[1].layout.allocated_clusters()) * len(second_results)
    assert await env.firmware.event_count(EVT_ERASE) == clusters
    assert await env.firmware.unit_status(UNIT_FFIT, FFIT_STATUS_ERASED) == clusters


# ----------------------------------------------------------------------------
# pytest entries
# ----------------------------------------------------------------------------
@pytest.mark.long
@pytest.mark.parametrize("fft_log2", sorted(SIZE_GUARDS))
def test_size_guards(fft_log2):
    top.run_top("size_guards", "large", fft_log2, module=sys.modules[__name__])


def test_dc_clip():
    top.run_top("dc_clip", "large", module=sys.modules[__name__])


@pytest.mark.parametrize("build", top.BUILDS)
def test_erased_frame(build):
    top.run_top("erased_frame", build, module=sys.modules[__name__])
