# ============================================================================
# test_lzc_product.py : leading zeros of products held in array registers
# ============================================================================

import os
import random

import cocotb
from cocotb.triggers import FallingEdge

import mrx_bench
import mrx_runner

SEED = int(os.environ.get("MRX_SEED", "1"))
THIS = __import__(__name__)
SOURCES = ["rtl/common/mrx_lzc.v", "dv/units/common/mrx_lzc_product_harness.v"]
CYCLES = 4000

# Inputs driven after falling edge n are sampled at the next rising edge, so
# the product register holds them after falling edge n + 2 and the count
# register after falling edge n + 3.
PRODUCT_DELAY = 2
COUNT_DELAY = 3


def leading_zeros(value, width):
    return width - value.bit_length()


async def run_products(dut):
    """Drive random operands, half of them with both top bits set so that
    products of 2^31 and above are common, and compare every registered
    product and count with Python's. Returns the mismatches as text lines
    per kind: product, array count, plain count."""
    lanes = int(dut.LANES.value)
    width = int(dut.OPERAND_W.value)
    product_w = 2 * width
    mask = (1 << product_w) - 1
    await mrx_bench.start(dut, CYCLES + 100)
    rng = random.Random(SEED)
    sent = []
    misses = {"product": [], "array": [], "plain": []}
    await FallingEdge(dut.clk)
    for cycle in range(CYCLES):
        if cycle >= COUNT_DELAY:
            products = int(dut.out_product.value)
            counts = int(dut.out_count.value)
            for lane in range(lanes):
                a, b = sent[cycle - PRODUCT_DELAY][lane]
                held = (products >> (product_w * lane)) & mask
                if held != a * b:
                    misses["product"].append(f"cycle {cycle} lane {lane}: {held:#x} against {a * b:#x}")
                a, b = sent[cycle - COUNT_DELAY][lane]
                count = (counts >> (6 * lane)) & 0x3F
                if count != leading_zeros(a * b, product_w):
                    misses["array"].append(
                        f"cycle {cycle} lane {lane}: {count} for {a * b:#x}, expected {leading_zeros(a * b, product_w)}"
                    )
            a, b = sent[cycle - COUNT_DELAY][0]
            count = int(dut.out_plain_count.value)
            if count != leading_zeros(a * b, product_w):
                misses["plain"].append(f"cycle {cycle}: {count} for {a * b:#x}")

        operands = []
        for _ in range(lanes):
            top = int(rng.random() < 0.5) << (width - 1)
            operands.append((rng.getrandbits(width) | top, rng.getrandbits(width) | top))
        sent.append(operands)
        dut.in_a.value = sum(a << (width * lane) for lane, (a, _) in enumerate(operands))
        dut.in_b.value = sum(b << (width * lane) for lane, (_, b) in enumerate(operands))
        await FallingEdge(dut.clk)
    checked = CYCLES - COUNT_DELAY
    for kind, lines in misses.items():
        dut._log.info(f"{kind}: {len(lines)} mismatches in {checked} cycles")
        for line in lines[:5]:
            dut._log.info(f"  {line}")
    return misses


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
@cocotb.test()
async def plain_lane_count(dut):
    misses = await run_products(dut)
    assert not misses["plain"], f"{len(misses['plain'])} wrong counts, first {misses['plain'][0]}"


@cocotb.test()
async def array_lane_count(dut):
    misses = await run_products(dut)
    wrong = misses["product"] + misses["array"]
    assert not wrong, (
        f"{len(misses['product'])} wrong products and {len(misses['array'])} wrong counts, first {wrong[0]}"
    )


def run(testcase):
    mrx_runner.run(
        "mrx_lzc_product_harness",
        SOURCES,
        THIS,
        "common_lzc_product",
        testcase=testcase,
    )


def test_lzc_product_plain():
    run("plain_lane_count")


def test_lzc_product_array():
    run("array_lane_count")
