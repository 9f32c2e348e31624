# ============================================================================
# test_sync_freq.py : coarse frequency angle and sequence acceptance
# ============================================================================

import math
import os
import random
import sys
from pathlib import Path

import pytest

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "lib"))

import mrx_bench  # noqa: E402
import mrx_runner  # noqa: E402

SEED = int(os.environ.get("MRX_SEED", "1"))
SEGMENTS = 8
SEG_W = 14
PART_SHIFT = 4
VECTOR_BITS = 17
TIMEOUT = 200
TRIALS = 60

IDLE_INPUTS = {
    "start": 0,
    "seen": 0,
    "peak_metric": 0,
    "peak_energy": 0,
    "threshold": 0,
    "segment_count": 0,
    "peak_lanes": 0,
    "peak_segments": 0,
}


def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


# ----------------------------------------------------------------------------
# Reference
# ----------------------------------------------------------------------------
def progression(segments, lanes, count):
    """F of the datasheet's integer offset section: the pair products of the
    used antennas and segments, each part shifted right by four."""
    total_re = 0
    total_im = 0
    for ant, sums in enumerate(segments):
        if not lanes >> ant & 1:
            continue
        for s in range(count - 1):
            early_re, early_im = sums[s]
            late_re, late_im = sums[s + 1]
            total_re += (late_re * early_re + late_im * early_im) >> PART_SHIFT
            total_im += (late_im * early_re - late_re * early_im) >> PART_SHIFT
    return total_re, total_im


def scaled(total_re, total_im):
    """F shifted right by max(0, 17 - z) ahead of the CORDIC."""
    magnitude = (total_re ^ (total_re >> 63)) | (total_im ^ (total_im >> 63))
    leading = 32 - magnitude.bit_length()
    drop = max(0, VECTOR_BITS - leading)
    return total_re >> drop, total_im >> drop


def angle_error(got, re, im):
    """Distance in 2^-16 turn between the design's angle and atan2, and the
    CORDIC's stated bound for a vector of that length."""
    expected = math.atan2(im, re) / (2 * math.pi) * 65536
    error = (got - expected + 32768) % 65536 - 32768
    bound = 2 + 2 * 65536 / (2 * math.pi * math.hypot(re, im))
    return error, bound


def pack(segments):
    word = 0
    for ant, sums in enumerate(segments):
        for s, (re, im) in enumerate(sums):
            base = (ant * SEGMENTS + s) * 2 * SEG_W
            word |= (re & ((1 << SEG_W) - 1)) << base
            word |= (im & ((1 << SEG_W) - 1)) << (base + SEG_W)
    return word


# ----------------------------------------------------------------------------
# Bench
# ----------------------------------------------------------------------------
async def search(dut, segments, lanes, count, metric, energy, threshold, seen=1):
    """One acceptance and angle pass; returns found and the angle."""
    dut.seen.value = seen
    dut.peak_metric.value = metric
    dut.peak_energy.value = energy
    dut.threshold.value = threshold
    dut.segment_count.value = count
    dut.peak_lanes.value = lanes
    dut.peak_segments.value = pack(segments)
    dut.start.value = 1
    await RisingEdge(dut.clk)
    dut.start.value = 0
    for _ in range(TIMEOUT):
        await ReadOnly()
        if int(dut.done.value):
            break
        await RisingEdge(dut.clk)
    else:
        raise AssertionError(f"no done within {TIMEOUT} cycles")
    found = int(dut.found.value)
    await RisingEdge(dut.clk)
    await ReadOnly()
    angle = int(dut.coarse_angle.value)
    await RisingEdge(dut.clk)
    return found, angle


def random_segments(rng, num_ant, magnitude):
    return [
        [(rng.randint(-magnitude, magnitude), rng.randint(-magnitude, magnitude)) for _ in range(SEGMENTS)]
        for _ in range(num_ant)
    ]


def tone_segments(rng, num_ant, magnitude, turn):
    """Segment sums of a tone that advances by turn per segment."""
    segments = []
    for _ in range(num_ant):
        phase = rng.random()
        sums = []
        for s in range(SEGMENTS):
            angle = 2 * math.pi * (phase + turn * s)
            sums.append((round(magnitude * math.cos(angle)), round(magnitude * math.sin(angle))))
        segments.append(sums)
    return segments


async def check_angle(dut, segments, lanes, count, label):
    found, angle = await search(dut, segments, lanes, count, metric=1 << 20, energy=4, threshold=1)
    assert found == 1, f"{label}: peak not accepted"
    re, im = scaled(*progression(segments, lanes, count))
    error, bound = angle_error(to_signed(angle, 16), re, im)
    assert abs(error) <= bound, f"{label}: angle {to_signed(angle, 16)}, F scaled ({re}, {im}), error {error:.1f} > {bound:.1f}"


@cocotb.test()
async def short_sequence_one_lane(dut):
    """Two segments on one antenna with small sums: the pairs past the
    sequence and of the other antennas add nothing to F."""
    await mrx_bench.start(dut, 40000, idle=IDLE_INPUTS)
    rng = random.Random(SEED)
    num_ant = len(dut.peak_lanes)
    for trial in range(TRIALS // 2):
        lanes = 1 << rng.randrange(num_ant)
        count = rng.choice([2, 3])
        segments = tone_segments(rng, num_ant, rng.randint(40, 120), rng.uniform(-0.4, 0.4))
        await check_angle(dut, segments, lanes, count, f"trial {trial} lanes {lanes:b} S {count}")


@cocotb.test()
async def random_sums(dut):
    """Random lanes, lengths and sums of every size, up to the full width."""
    await mrx_bench.start(dut, 40000, idle=IDLE_INPUTS)
    rng = random.Random(SEED + 1)
    num_ant = len(dut.peak_lanes)
    for trial in range(TRIALS):
        lanes = rng.randrange(1, 1 << num_ant)
        count = rng.randint(2, SEGMENTS)
        magnitude = rng.choice([30, 300, 3000, (1 << (SEG_W - 1)) - 1])
        if rng.random() < 0.5:
            segments = tone_segments(rng, num_ant, magnitude, rng.uniform(-0.5, 0.5))
        else:
            segments = random_segments(rng, num_ant, magnitude)
        if progression(segments, lanes, count) == (0, 0):
            continue
        await check_angle(dut, segments, lanes, count, f"trial {trial} lanes {lanes:b} S {count}")


@cocotb.test()
async def acceptance(dut):
    """A peak is accepted when seen and M >= (E >> 2) * XC_THRESH, with the
    limit met exactly, missed by one and not seen."""
    await mrx_bench.start(dut, 40000, idle=IDLE_INPUTS)
    rng = random.Random(SEED + 2)
    num_ant = len(dut.peak_lanes)
    segments = tone_segments(rng, num_ant, 500, 0.1)
    lanes = (1 << num_ant) - 1
    for trial in range(40):
        energy = rng.randrange(1 << 18)
        threshold = rng.randrange(1 << 16)
        limit = (energy >> 2) * threshold
        metric = min((1 << 32) - 1, max(0, limit + rng.choice([-1, 0, 1, rng.randint(-1000, 1000)])))
        seen = int(rng.random() < 0.8)
        found, _ = await search(dut, segments, lanes, SEGMENTS, metric, energy, threshold, seen)
        assert found == int(seen and metric >= limit), f"trial {trial}: M {metric}, limit {limit}, seen {seen}"
    await ClockCycles(dut.clk, 2)


# ----------------------------------------------------------------------------
# pytest entries
# ----------------------------------------------------------------------------
PARAMETERS = {"large": {"NUM_ANT": 4}, "small": {"NUM_ANT": 2}}


@pytest.mark.parametrize("build", PARAMETERS)
def test_sync_freq(build):
    mrx_runner.run(
        toplevel="mrx_sync_freq",
        sources=["rtl/common/mrx_lzc.v", "rtl/common/mrx_cordic.v", "rtl/sync/mrx_sync_freq.v"],
        test_module=sys.modules[__name__],
        build_name=f"sync_freq_{build}",
        parameters=PARAMETERS[build],
    )
