# ============================================================================
# test_tfit_gate.py : mrx_tfit clock gate wake-up tests
# ============================================================================

import sys
from pathlib import Path

import cocotb
import numpy as np
import pytest
from cocotb.triggers import FallingEdge, ReadOnly

sys.path.insert(0, str(Path(__file__).resolve().parent))

from model_tfit import make_time_tables  # noqa: E402
from test_tfit import (  # noqa: E402
    TBL_TFIT_RECIP,
    TBL_TFIT_SCALE,
    TBL_TFIT_SHAPE,
    TBL_TFIT_WEIGHT,
    all_ants,
    default_alloc,
    run_scenario,
    sources,
)
from tfit_harness import TfitHarness, env_params, make_symbols, worked_pattern  # noqa: E402
import mrx_bench  # noqa: E402

READ_DELAY = 300

# Inputs that must open the gate in their own cycle
WAKE_SOURCES = ("ls_tfit_open", "ls_tfit_pilot", "ls_tfit_valid", "tbl_req_valid", "ffit_tfit_rd_en",
                "ffit_tfit_crd_en", "ffit_tfit_free")


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
@cocotb.test()
async def reads_wake_idle_unit(dut):
    """Every input reaches the unit with its gate closed: frames opened and
    pilots written slowly by mrx_ls, notices far apart, table requests after
    a pause, and reads and frees of mrx_ffit, which reads each final stream
    slot only after a long wait. Records, beats and every value read equal
    the model, and table reads return what was written."""
    num_ant, fft_log2_max = env_params()
    pattern = worked_pattern()
    harness = TfitHarness(dut, num_ant, fft_log2_max)
    await harness.start()
    await harness.load_tables(pattern, make_time_tables(pattern, 2, 5, 4), default_alloc())
    wakes = {name: 0 for name in WAKE_SOURCES}
    misses = {name: 0 for name in WAKE_SOURCES}
    watcher = cocotb.start_soon(mrx_bench.count_wakes(dut, WAKE_SOURCES, wakes, misses))
    harness.read_delay = READ_DELAY

    # notices alone, then frames streamed pilot by pilot, which end in a notice
    symbols = make_symbols([3], lb=5, la=4, ant_mask=all_ants(), clusters=6)
    await run_scenario(dut, symbols, default_alloc(), harness=harness, spacing=200,
                       hold_cycles=READ_DELAY, seed=21)
    harness.stream_pilots = True
    harness.pilot_gap = (20, 40)
    symbols = make_symbols([3], lb=5, la=4, ant_mask=all_ants(), clusters=6, frame=1)
    await run_scenario(dut, symbols, default_alloc(), harness=harness, spacing=200,
                       hold_cycles=READ_DELAY, seed=24)

    # table writes and reads after a pause, in a bank the fits do not use
    cases = [(TBL_TFIT_WEIGHT, 7 * 32 + 3, 24, True), (TBL_TFIT_SHAPE, 129, 8, False),
             (TBL_TFIT_SCALE, 17, 18, False), (TBL_TFIT_RECIP, 5, 20, False)]
    rng = np.random.default_rng(23)
    for table_id, index, width, signed in cases:
        word = int(rng.integers(0, 1 << width))
        for _ in range(40):
            await FallingEdge(dut.clk)
        await harness.table_write_many(table_id, {index: word}, 1)
        for _ in range(40):
            await FallingEdge(dut.clk)
        answers = await harness.table_read(table_id, index, 1)
        if signed and word >> (width - 1):
            word |= 0xFFFFFFFF ^ ((1 << width) - 1)
        assert [data for _, data in answers] == [word], \
            f"table {table_id:#x} entry {index}: answers {answers}, wrote {word:#x}"
    watcher.cancel()
    dut._log.info("wakes of a closed gate: %s", wakes)
    assert not any(misses.values()), f"inputs high with the gate closed: {misses}"
    for name, count in wakes.items():
        assert count > 0, f"{name} never reached the unit with its gate closed"
    dut._log.info("gate open cycles while each read waited: %s", harness.delay_open)
    assert len(harness.delay_open) == 6, f"{len(harness.delay_open)} slots waited"
    opened, open_at_read = harness.delay_open[-1]
    assert open_at_read == 0, "gate still open when the reads of the last slot began"
    assert opened < READ_DELAY // 4, f"gate open on {opened} of {READ_DELAY} cycles before the last reads"


@cocotb.test()
async def record_offer_registered(dut):
    """A record waits while mrx_ffit is not ready, is offered with the gate
    open and is taken once, with every value equal to the model."""
    num_ant, fft_log2_max = env_params()
    pattern = worked_pattern()
    harness = TfitHarness(dut, num_ant, fft_log2_max)
    await harness.start()
    await harness.load_tables(pattern, make_time_tables(pattern, 2, 5, 4), default_alloc())
    harness.ready_probability = 0.05
    offered = []

    async def watch_offer():
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            offered.append((int(dut.tfit_ffit_valid.value), int(dut.gate_en.value)))

    watcher = cocotb.start_soon(watch_offer())
    symbols = make_symbols([4, ("drop",), 2], lb=5, la=4, ant_mask=all_ants(), clusters=6)
    await run_scenario(dut, symbols, default_alloc(), harness=harness, seed=22)
    watcher.cancel()
    waits = sum(valid for valid, _ in offered)
    assert waits > 20, f"records were offered on only {waits} cycles"
    assert all(gate for valid, gate in offered if valid), "a record was offered with the gate closed"


# ----------------------------------------------------------------------------
# pytest entry
# ----------------------------------------------------------------------------
TESTS = ["reads_wake_idle_unit", "record_offer_registered"]


def run_build(params, name, testcase):
    import mrx_runner

    extra_env = {"MRX_NUM_ANT": str(params["NUM_ANT"]), "MRX_FFT_LOG2_MAX": str(params["FFT_LOG2_MAX"])}
    mrx_runner.run(
        toplevel="mrx_tfit",
        sources=sources(),
        test_module=sys.modules[__name__],
        build_name=name,
        parameters=params,
        checkers=["dv/sva/mrx_tfit_checker.sv"],
        testcase=testcase,
        extra_env=extra_env,
    )


@pytest.mark.parametrize("testcase", TESTS)
def test_tfit_gate_large(testcase):
    import mrx_runner

    run_build(mrx_runner.LARGE, "tfit_large", testcase)


@pytest.mark.parametrize("testcase", TESTS)
def test_tfit_gate_small(testcase):
    import mrx_runner

    run_build(mrx_runner.SMALL, "tfit_small", testcase)
