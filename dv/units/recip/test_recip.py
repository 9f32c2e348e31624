# ============================================================================
# test_recip.py : mrx_recip against its bit-true model and float
# ============================================================================

import os
import sys
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import ReadOnly, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "lib"))

import mrx_bench  # noqa: E402
import model_recip  # noqa: E402

LATENCY = 7
WIDTH = 32


IDLE_INPUTS = {"in_valid": 0, "in_value": 0, "in_floor": 0}


async def run_vectors(dut, values, floors):
    """Drive one operand per clock and compare every result in order."""
    mantissa, shift, norm, low = model_recip.recip(values, floors, WIDTH)
    results = []

    async def monitor():
        while len(results) < len(values):
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.out_valid.value):
                results.append(
                    (
                        int(dut.out_mantissa.value),
                        int(dut.out_shift.value),
                        int(dut.out_norm.value),
                        int(dut.out_low.value),
                    )
                )

    monitor_task = cocotb.start_soon(monitor())
    for value, floor in zip(values, floors):
        dut.in_valid.value = 1
        dut.in_value.value = int(value)
        dut.in_floor.value = int(floor)
        await RisingEdge(dut.clk)
    dut.in_valid.value = 0
    for _ in range(LATENCY + 2):
        await RisingEdge(dut.clk)
    monitor_task.cancel()
    assert len(results) == len(values), f"{len(results)} results for {len(values)} operands"
    got = np.array(results, dtype=np.int64)
    # Mantissa and norm are unspecified for a zero operand, which is flagged low
    live = values > 0
    for column, (name, expected) in enumerate(
        [("mantissa", mantissa), ("shift", shift), ("norm", norm), ("low", low.astype(np.int64))]
    ):
        mismatch = got[:, column] != expected
        if name in ("mantissa", "norm"):
            mismatch &= live
        bad = np.nonzero(mismatch)[0]
        assert bad.size == 0, (
            f"{name} mismatch at {bad[:5]}: value {values[bad[:5]]} "
            f"got {got[bad[:5], column]} expected {expected[bad[:5]]}"
        )
    return got


@cocotb.test()
async def every_mantissa(dut):
    """All 2^15 normalized mantissas, bit-exact and within the error bound."""
    await mrx_bench.start(dut, 40000, reset_cycles=3, idle=IDLE_INPUTS)
    values = np.arange(1 << 15, 1 << 16, dtype=np.int64) << 16
    got = await run_vectors(dut, values, np.ones_like(values))
    approx = got[:, 0] * 2.0 ** (-got[:, 1].astype(np.float64))
    rel = np.abs(approx * values - 1.0)
    dut._log.info("largest relative error %.3e", rel.max())
    assert rel.max() < model_recip.REL_ERROR_BOUND


@cocotb.test()
async def random_operands(dut):
    """Random operands of every magnitude, zero, and the range floor."""
    await mrx_bench.start(dut, 20000, reset_cycles=3, idle=IDLE_INPUTS)
    rng = np.random.default_rng(int(os.environ.get("MRX_SEED", "1")))
    exponents = rng.integers(0, 32, 4000)
    values = (rng.integers(0, 1 << 32, 4000, dtype=np.int64) >> (31 - exponents)) & 0xFFFFFFFF
    values = np.concatenate([values, [0, 1, 2, 3, 0xFFFFFFFF, 0x80000000, 0x7FFFFFFF]])
    floors = np.where(rng.random(values.size) < 0.3, rng.integers(0, 1 << 20, values.size), 1)
    got = await run_vectors(dut, values, floors)
    live = values > 0
    approx = got[live, 0] * 2.0 ** (-got[live, 1].astype(np.float64))
    rel = np.abs(approx * values[live] - 1.0)
    assert rel.max() < model_recip.REL_ERROR_BOUND
    assert np.all(got[values < floors, 3] == 1)
    assert np.all(got[values == 0, 3] == 1)


@cocotb.test()
async def reset_mid_stream(dut):
    """A reset in mid-stream clears every valid, and the first operand after it is served."""
    await mrx_bench.start(dut, 2000, reset_cycles=3, idle=IDLE_INPUTS)
    dut.in_valid.value = 1
    dut.in_value.value = 12345
    dut.in_floor.value = 1
    for _ in range(4):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    dut.in_valid.value = 0
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    for _ in range(LATENCY + 2):
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert int(dut.out_valid.value) == 0, "stale result after reset"
    await RisingEdge(dut.clk)
    await run_vectors(dut, np.array([777, 1 << 31]), np.array([1, 1]))


def test_recip():
    import mrx_runner

    mrx_runner.run(
        toplevel="mrx_recip",
        sources=[
            "rtl/common/mrx_lzc.v",
            "rtl/common/mrx_recip_seed.v",
            "rtl/common/mrx_recip.v",
        ],
        test_module=sys.modules[__name__],
        build_name="recip_default",
    )
