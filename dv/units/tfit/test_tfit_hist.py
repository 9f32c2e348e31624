# ============================================================================
# test_tfit_hist.py : mrx_tfit cases with history read holds
# ============================================================================

import os
import random
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import FallingEdge, RisingEdge

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[1] / "lib"))

import tfit_harness  # noqa: E402

# The history may hold reads
READY_RATE = float(os.environ.get("MRX_HIST_READY_RATE", "0.8"))

_idle_inputs = tfit_harness.TfitHarness.idle_inputs
_history_responder = tfit_harness.TfitHarness.history_responder


def idle_inputs(self):
    _idle_inputs(self)
    self.dut.ls_hist_rd_ready.value = 1


async def history_ready(self):
    """Random read holds, held for one to four cycles, as the write queues give them."""
    dut = self.dut
    rng = random.Random(int(os.environ.get("MRX_SEED", "1")))
    hold = 0
    granted = True
    while True:
        # Driven after the edge like a register, so the responder's sample
        # at the falling edge sees the settled request
        await RisingEdge(dut.clk)
        granted = bool(int(dut.ls_hist_rd_ready.value))
        if hold:
            hold -= 1
        elif rng.random() > READY_RATE:
            hold = rng.randrange(1, 5)
        dut.ls_hist_rd_ready.value = int(hold == 0)
        await FallingEdge(dut.clk)
        # The ready of the cycle before grants the request of this one
        if int(dut.tfit_hist_rd_en.value) and not granted:
            self.errors.append("history read in a cycle after ls_hist_rd_ready was low")


async def history_responder(self):
    cocotb.start_soon(history_ready(self))
    await _history_responder(self)


tfit_harness.TfitHarness.idle_inputs = idle_inputs
tfit_harness.TfitHarness.history_responder = history_responder

import test_tfit  # noqa: E402
from test_tfit import (  # noqa: E402, F401
    long_run,
    open_frame_release,
    reset_under_traffic,
    short_bursts,
    worked_layout,
)

CASES = ["worked_layout", "open_frame_release", "short_bursts", "reset_under_traffic", "long_run"]


def run_build(params, name, testcase):
    import mrx_runner

    extra_env = {"MRX_NUM_ANT": str(params["NUM_ANT"]), "MRX_FFT_LOG2_MAX": str(params["FFT_LOG2_MAX"])}
    mrx_runner.run(
        toplevel="mrx_tfit",
        sources=test_tfit.sources(),
        test_module=sys.modules[__name__],
        build_name=name,
        parameters=params,
        checkers=["dv/sva/mrx_tfit_checker.sv"],
        testcase=testcase,
        extra_env=extra_env,
    )


@pytest.mark.parametrize("testcase", CASES)
def test_tfit_hist_large(testcase):
    import mrx_runner

    run_build(mrx_runner.LARGE, "tfit_large", testcase)


@pytest.mark.parametrize("testcase", CASES[:4])
def test_tfit_hist_small(testcase):
    import mrx_runner

    run_build(mrx_runner.SMALL, "tfit_small", testcase)
