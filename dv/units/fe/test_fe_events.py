# ============================================================================
# test_fe_events.py : mrx_fe stall events across a reset
# ============================================================================

import os
import sys
from pathlib import Path

import pytest

import cocotb
from cocotb.triggers import ClockCycles

sys.path.insert(0, str(Path(__file__).resolve().parent))

from test_fe import SOURCES, start  # noqa: E402


@cocotb.test()
async def stall_events_across_reset(dut):
    """STALL events match the stalled cycles seen at the inputs, before and after a reset in mid-stream."""
    seed = int(os.environ.get("MRX_SEED", "1")) + 11
    harness = await start(dut, seed, 20000, dc_enable=0, freq=0)
    num_ant = harness.num_ant

    # Lane 0 runs ahead and stalls
    harness.lockstep(40, period=1, jitter=0, antennas=[0])
    harness.lockstep(40, period=4, jitter=2, first=60, antennas=range(1, num_ant))
    await harness.drain()
    assert harness.stall_cycles[0] > 0, "lane 0 never stalled"

    # Reset under nominal traffic, which does not stall
    harness.lockstep(200, period=4, jitter=0, first=harness.cycle + 1)
    await ClockCycles(dut.clk, 300)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 3)
    for ant in range(num_ant):
        harness.queues[ant].clear()
    first = harness.cycle + 2
    harness.lockstep(100, period=4, jitter=0, first=first)
    harness.release_cycle = first
    await harness.drain()

    for ant in range(num_ant):
        assert harness.events[ant] == harness.stall_cycles[ant], (
            f"STALL{ant} counted {harness.events[ant]} of {harness.stall_cycles[ant]} stalled cycles"
        )


@pytest.mark.parametrize("num_ant", [4, 2], ids=["large", "small"])
def test_fe_events(num_ant):
    import mrx_runner

    mrx_runner.run(
        toplevel="mrx_fe",
        sources=SOURCES,
        test_module=sys.modules[__name__],
        build_name=f"fe_ant{num_ant}",
        parameters={"NUM_ANT": num_ant},
        checkers=["dv/sva/mrx_fe_checker.sv"],
    )
