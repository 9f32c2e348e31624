# ============================================================================
# test_map_rate.py : mapper frame rate against the symbol period
# ============================================================================

import os
import random
import sys
from pathlib import Path

import cocotb
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

import mrx_runner  # noqa: E402
from model_map import KIND_DATA, RE_DATA, RE_PILOT0  # noqa: E402
from test_map import (  # noqa: E402
    CHECKERS,
    SOURCES,
    MapBench,
    antennas,
    compare_beats,
    make_desc,
    random_bins,
    random_layout,
)

SEED = int(os.environ.get("MRX_SEED", "1"))
TAKE_TO_READ = 5


async def load_full_layout(bench, rng, log2n, bank):
    """Every 16-subcarrier cluster of an N-point frame allocated, with a
    random one-row pattern whose position 0 is not a pilot, loaded into bank."""
    n = 1 << log2n
    layout = random_layout(rng, bench.tables, bank, log2n, bench.num_layer, size=16, period=1)
    layout["num_clusters"] = n // 16
    layout["first_sc"] = 0
    bench.tables.cluster[bank] = 0
    bench.tables.cluster[bank, : n // 16] = 1
    if bench.tables.pattern[bank, 0, 0] >= RE_PILOT0:
        bench.tables.pattern[bank, 0, 0] = RE_DATA
    await bench.load_tables(bank)
    return layout


@cocotb.test()
async def map_frame_rate(dut):
    """Back-to-back frames at 128 points, every subcarrier allocated, against the symbol period."""
    bench = MapBench(dut, 2_000_000)
    rng = random.Random(SEED + 8)
    await bench.reset()
    bench.start_agents()
    log2n = 7
    n = 1 << log2n
    bank = 0
    layout = await load_full_layout(bench, rng, log2n, bank)
    mask = (1 << bench.num_ant) - 1
    symbols = 8
    bench.rd_ptr = 0
    for index in range(symbols):
        desc = make_desc(layout, 0, index, log2n, bank, mask, KIND_DATA, index, 0)
        for ant in antennas(mask):
            bench.queue_frame(desc, ant, random_bins(rng, n))
    bench.done_cycles = []
    await bench.wait_frames(symbols * len(antennas(mask)))
    assert bench.drop_events == 0
    frames = len(bench.done_cycles)
    per_frame = (bench.done_cycles[-1] - bench.done_cycles[0]) / (frames - 1)
    for divider in (4, 8, 16, 32):
        budget = 4 * (n + n // divider) / len(antennas(mask))
        dut._log.info(f"N={n}, G=N/{divider}: {per_frame:.1f} cycles per frame, budget {budget:.1f}")
    budget = 4 * (n + n // 32) / len(antennas(mask))
    assert per_frame <= budget, f"{per_frame:.1f} cycles per frame exceed {budget:.1f} at G=N/32"
    # A frame whose first RE is not a pilot follows the frame before after one cycle
    assert per_frame <= n + 1, f"{per_frame:.1f} cycles per frame, more than {n + 1}"


@cocotb.test()
async def map_take_to_read(dut):
    """An idle mapper reads a 128-point frame of 16-subcarrier clusters
    TAKE_TO_READ cycles after its take, and the frame's beats match the model."""
    bench = MapBench(dut, 200_000)
    rng = random.Random(SEED + 9)
    await bench.reset()
    bench.start_agents()
    log2n = 7
    n = 1 << log2n
    bank = 0
    layout = await load_full_layout(bench, rng, log2n, bank)
    mask = (1 << bench.num_ant) - 1
    bench.rd_ptr = 0
    symbols = 2
    expected = []
    for index in range(symbols):
        desc = make_desc(layout, 0, index, log2n, bank, mask, KIND_DATA, index, 0)
        bins = random_bins(rng, n)
        bench.queue_frame(desc, 0, bins)
        expected += bench.model.frame(desc, 0, False, bins, bench.tables, bench.rd_ptr)[0]
        await bench.wait_frames(index + 1)
    assert bench.drop_events == 0
    takes = bench.take_cycles
    reads = bench.read_cycles
    assert len(takes) == symbols and len(reads) == symbols, (takes, reads)
    # a take is seen after its edge and a read request after the edge that raises it
    delays = [read - take + 1 for take, read in zip(takes, reads)]
    dut._log.info(f"take to first read request: {delays} cycles")
    assert max(delays) <= TAKE_TO_READ, f"{delays} cycles from take to first read, at most {TAKE_TO_READ}"
    compare_beats(bench.beats, expected)


# ----------------------------------------------------------------------------
# pytest entry points
# ----------------------------------------------------------------------------
@pytest.mark.parametrize("build", ["large", "small"])
def test_map_frame_rate(build):
    parameters = mrx_runner.LARGE if build == "large" else mrx_runner.SMALL
    mrx_runner.run(
        toplevel="mrx_map",
        sources=SOURCES,
        test_module=sys.modules[__name__],
        build_name=f"map_{build}",
        parameters=parameters,
        checkers=CHECKERS,
        testcase="map_frame_rate",
    )


@pytest.mark.parametrize("build", ["large", "small"])
def test_map_take_to_read(build):
    parameters = mrx_runner.LARGE if build == "large" else mrx_runner.SMALL
    mrx_runner.run(
        toplevel="mrx_map",
        sources=SOURCES,
        test_module=sys.modules[__name__],
        build_name=f"map_{build}",
        parameters=parameters,
        checkers=CHECKERS,
        testcase="map_take_to_read",
    )
