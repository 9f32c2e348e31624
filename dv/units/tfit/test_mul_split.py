# ============================================================================
# test_mul_split.py : split multiplier against Python integer products
# ============================================================================

import os
import random
import sys

import cocotb
import pytest
from cocotb.triggers import FallingEdge, RisingEdge

LATENCY = 2


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


@cocotb.test()
async def products(dut):
    """Random and extreme operands, with enable gaps, against exact products."""
    a_width = int(os.environ["MRX_A_W"])
    b_width = int(os.environ["MRX_B_W"])
    rng = random.Random(int(os.environ.get("MRX_SEED", "1")))
    import mrx_bench

    await mrx_bench.start(dut, 20000, idle={"enable": 0, "a": 0, "b": 0})

    extremes_a = [0, 1, -1, (1 << (a_width - 1)) - 1, -(1 << (a_width - 1))]
    extremes_b = [0, 1, -1, (1 << (b_width - 1)) - 1, -(1 << (b_width - 1)), (1 << (b_width // 2)) - 1]
    operands = [(a, b) for a in extremes_a for b in extremes_b]
    for _ in range(4000):
        operands.append(
            (rng.randrange(-(1 << (a_width - 1)), 1 << (a_width - 1)), rng.randrange(-(1 << (b_width - 1)), 1 << (b_width - 1)))
        )

    await RisingEdge(dut.clk)

    # The pipeline advances only on enabled edges, so each expected product
    # counts down enabled edges until it is due.
    pipeline = []
    checked = 0
    index = 0
    while index < len(operands) or pipeline:
        await FallingEdge(dut.clk)
        if pipeline and pipeline[0][1] == 0:
            expected = pipeline.pop(0)[0]
            got = signed(int(dut.product.value), a_width + b_width)
            assert got == expected, f"product {got} != {expected}"
            checked += 1
        enable = rng.random() < 0.8
        issue = enable and index < len(operands)
        if issue:
            a, b = operands[index]
            dut.a.value = a & ((1 << a_width) - 1)
            dut.b.value = b & ((1 << b_width) - 1)
        dut.enable.value = int(enable)
        await RisingEdge(dut.clk)
        if enable:
            if issue:
                pipeline.append([a * b, LATENCY])
                index += 1
            for entry in pipeline:
                entry[1] -= 1
    assert checked == len(operands)


@pytest.mark.parametrize("widths", [(24, 16), (24, 21), (28, 26), (19, 44), (21, 43)])
def test_mul_split(widths):
    import mrx_runner

    a_width, b_width = widths
    mrx_runner.run(
        toplevel="mrx_mul_split",
        sources=["rtl/common/mrx_mul_split.v"],
        test_module=sys.modules[__name__],
        build_name=f"tfit_mul_split_{a_width}x{b_width}",
        parameters={"A_W": a_width, "B_W": b_width},
        extra_env={"MRX_A_W": str(a_width), "MRX_B_W": str(b_width)},
    )
