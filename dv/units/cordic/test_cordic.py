# ============================================================================
# test_cordic.py : mrx_cordic against floating-point rotation and atan2
# ============================================================================

import math
import os
import sys
from pathlib import Path

import numpy as np
import pytest

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge, ReadOnly

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "lib"))

import mrx_bench  # noqa: E402

# ----------------------------------------------------------------------------
# Error bounds
# ----------------------------------------------------------------------------
# Components and magnitude within 2 LSB. The angle is within 2 LSB plus the
# data quantization seen through the vector length (2 LSB of data over |v|).
DATA_BOUND = 2.0
ANGLE_BOUND = 2.0
ANGLE_DATA_LSB = 2.0


def to_signed(value, width):
    value = int(value) & ((1 << width) - 1)
    return value - (1 << width) if value >> (width - 1) else value


def angle_error(measured, expected, angle_w):
    turn = 1 << angle_w
    return (measured - expected + turn / 2) % turn - turn / 2


def make_inputs(rng, count, width):
    """Random vectors over every quadrant, with near-zero and full-scale cases."""
    full = (1 << (width - 1)) - 1
    limit = full / math.sqrt(2.0)
    vectors = []
    for index in range(count):
        kind = index % 5
        if kind == 0:
            x, y = rng.integers(-4, 5, size=2)
        elif kind == 1:
            radius = rng.uniform(0, full * 0.99)
            phase = rng.uniform(-math.pi, math.pi)
            x, y = round(radius * math.cos(phase)), round(radius * math.sin(phase))
        elif kind == 2:
            x, y = rng.integers(-int(limit), int(limit), size=2)
        elif kind == 3:
            x = rng.choice([-full, full, -(full + 1), 0])
            y = rng.choice([0, 1, -1, 0])
        else:
            x, y = rng.integers(-64, 65, size=2)
        vectors.append((int(x), int(y)))
    return vectors


class Scoreboard:
    def __init__(self, dut):
        self.dut = dut
        self.width = int(dut.WIDTH.value)
        self.angle_w = int(dut.ANGLE_W.value)
        self.expected = []
        self.checked = 0
        self.worst = {"data": 0.0, "angle": 0.0}

    def push(self, cycle, vectoring, x, y, angle, tag):
        self.expected.append((cycle, vectoring, x, y, angle, tag))

    def check(self, cycle, out_x, out_y, out_angle, out_tag, latency):
        assert self.expected, "output with no input outstanding"
        in_cycle, vectoring, x, y, angle, tag = self.expected.pop(0)
        assert out_tag == tag, f"tag {out_tag} expected {tag}"
        assert cycle - in_cycle == latency, f"latency {cycle - in_cycle} expected {latency}"
        full = (1 << (self.width - 1)) - 1
        if vectoring:
            magnitude = math.hypot(x, y)
            expected_x = min(magnitude, full)
            error = abs(out_x - expected_x)
            self.worst["data"] = max(self.worst["data"], error)
            assert error <= DATA_BOUND, f"magnitude of ({x},{y}) {out_x} expected {magnitude:.2f}"
            if magnitude > 0:
                expected_angle = math.atan2(y, x) / (2 * math.pi) * (1 << self.angle_w)
                bound = ANGLE_BOUND + ANGLE_DATA_LSB / magnitude * (1 << self.angle_w) / (2 * math.pi)
                error = abs(angle_error(out_angle, expected_angle, self.angle_w))
                if magnitude >= 1024:
                    self.worst["angle"] = max(self.worst["angle"], error)
                assert error <= bound, (
                    f"angle of ({x},{y}) {out_angle} expected {expected_angle:.2f} bound {bound:.2f}"
                )
        else:
            phase = angle / (1 << self.angle_w) * 2 * math.pi
            rot_x = x * math.cos(phase) - y * math.sin(phase)
            rot_y = x * math.sin(phase) + y * math.cos(phase)
            for measured, exact in ((out_x, rot_x), (out_y, rot_y)):
                clipped = min(max(exact, -full - 1), full)
                error = abs(measured - clipped)
                self.worst["data"] = max(self.worst["data"], error)
                assert error <= DATA_BOUND, (
                    f"rotation of ({x},{y}) by {angle}: {out_x},{out_y} expected {rot_x:.2f},{rot_y:.2f}"
                )
        self.checked += 1


async def monitor(dut, board, latency):
    """Inputs seen after edge n are sampled at edge n+1, outputs after edge n are registered at n."""
    width = board.width
    cycle = 0
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        cycle += 1
        if dut.rst_n.value != 1:
            continue
        if dut.out_valid.value == 1:
            board.check(
                cycle,
                to_signed(dut.out_x.value, width),
                to_signed(dut.out_y.value, width),
                int(dut.out_angle.value),
                int(dut.out_tag.value),
                latency,
            )
        if dut.in_valid.value == 1:
            board.push(
                cycle,
                int(dut.in_vectoring.value),
                to_signed(dut.in_x.value, width),
                to_signed(dut.in_y.value, width),
                int(dut.in_angle.value),
                int(dut.in_tag.value),
            )


async def drive(dut, board, rng, vectors, density=0.8):
    width = board.width
    angle_w = board.angle_w
    tag_w = len(dut.in_tag)
    for sequence, (x, y) in enumerate(vectors):
        while rng.random() > density:
            dut.in_valid.value = 0
            await RisingEdge(dut.clk)
        vectoring = int(rng.integers(0, 2))
        angle = int(rng.integers(0, 1 << angle_w))
        tag = sequence % (1 << tag_w)
        dut.in_valid.value = 1
        dut.in_vectoring.value = vectoring
        dut.in_x.value = x & ((1 << width) - 1)
        dut.in_y.value = y & ((1 << width) - 1)
        dut.in_angle.value = angle
        dut.in_tag.value = tag
        await RisingEdge(dut.clk)
    dut.in_valid.value = 0


@cocotb.test()
async def random_vectors(dut):
    """Random rotations and vectorings in every quadrant, with a first-cycle input after reset."""
    seed = int(os.environ.get("MRX_SEED", "1"))
    rng = np.random.default_rng(seed)
    await mrx_bench.start(dut, 20000, idle={"in_valid": 0})
    latency = int(dut.STAGES.value) + 5
    board = Scoreboard(dut)
    cocotb.start_soon(monitor(dut, board, latency))
    await RisingEdge(dut.clk)
    vectors = make_inputs(rng, 4000, board.width)
    await drive(dut, board, rng, vectors)
    await ClockCycles(dut.clk, latency + 4)
    assert not board.expected, f"{len(board.expected)} inputs produced no output"
    assert board.checked == len(vectors)
    dut._log.info(f"worst data error {board.worst['data']:.3f} LSB, angle {board.worst['angle']:.3f} LSB")


@cocotb.test()
async def reset_under_traffic(dut):
    """A reset in mid-stream drops the inputs in flight, and the first input after it is served."""
    seed = int(os.environ.get("MRX_SEED", "1")) + 7
    rng = np.random.default_rng(seed)
    await mrx_bench.start(dut, 5000, idle={"in_valid": 0})
    latency = int(dut.STAGES.value) + 5
    board = Scoreboard(dut)
    await RisingEdge(dut.clk)
    vectors = make_inputs(rng, 12, board.width)
    await drive(dut, board, rng, vectors, density=1.0)
    dut.rst_n.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert dut.out_valid.value == 0, "out_valid during reset"
    cocotb.start_soon(monitor(dut, board, latency))
    await RisingEdge(dut.clk)
    board.expected.clear()
    dut.rst_n.value = 1
    vectors = make_inputs(rng, 20, board.width)
    await drive(dut, board, rng, vectors, density=1.0)
    await ClockCycles(dut.clk, latency + 4)
    assert board.checked == len(vectors) and not board.expected


# ----------------------------------------------------------------------------
# pytest entry points
# ----------------------------------------------------------------------------
@pytest.mark.parametrize(
    "parameters",
    [
        {"WIDTH": 16, "ANGLE_W": 16, "STAGES": 16, "TAG_W": 8},
        {"WIDTH": 12, "ANGLE_W": 14, "STAGES": 14, "TAG_W": 4},
    ],
    ids=["w16", "w12"],
)
def test_cordic(parameters):
    import mrx_runner

    name = "cordic_" + "_".join(f"{key}{value}" for key, value in parameters.items())
    mrx_runner.run(
        toplevel="mrx_cordic",
        sources=["rtl/common/mrx_cordic.v"],
        test_module=sys.modules[__name__],
        build_name=name,
        parameters=parameters,
    )
