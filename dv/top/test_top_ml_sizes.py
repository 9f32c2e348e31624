# ============================================================================
# test_top_ml_sizes.py : ML smoothing at larger FFT sizes
# ============================================================================

import os
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent))
sys.path.insert(0, str(HERE))

import test_top as top  # noqa: E402
import test_top_ml as ml_top  # noqa: E402
from model.channel import ChannelConfig  # noqa: E402

SEED = top.SEED

# Filter and averaging
ML_M = 4
ML_Q = 8
BURSTS = 3


@top.top_test
async def ml_size(dut):
    """Three ML bursts with M = 4 and Q = 8 (33 taps), the allocation from
    subcarrier 0 so the filter meets the lower band edge, and the banks
    taken in turn. Every H on the mrx_ffit link, every X and SINR word on
    the mrx_eq link and every LLR equal the bit-true model, and hard
    decisions equal the sent bits."""
    env = top.TopEnv(dut, memory=False)
    await env.reset()
    fft_log2 = int(os.environ.get("MRX_FFT_LOG2", "9"))
    size = 1 << fft_log2
    frame = ml_top.ml_frame(
        fft_log2,
        env.num_layer,
        ML_M,
        bursts=BURSTS,
        data_length=2,
        q=ML_Q,
        gap=0,
        layout=ml_top.ml_layout(size, env.num_layer, edge=0),
        shift=ml_top.pedestrian_shift(fft_log2),
    )
    config = ChannelConfig(profile="pedestrian", static=True, snr_db=30, seed=SEED)
    links = ml_top.ChannelMonitor(dut, env.num_ant, env.num_layer), ml_top.EqualizerMonitor(dut, env.num_layer)
    stream, packets = await top.run_frames(env, [frame], [config])

    seen = top.check_hard_decisions(packets, stream.frames[0], lambda p: True)
    assert seen == ml_top.data_indices(stream.frames[0])
    events = await env.events([top.EVT_MAP_DROP, top.EVT_CP_DROP, ml_top.EVT_ML_DROP])
    assert not any(events.values()), f"drop events {events}"
    await ml_top.check_llrs(
        env,
        packets,
        stream,
        stream.frames[0],
        frame_count=packets[0].frame_count,
        monitor=links[0],
        equalizer=links[1],
    )


# ----------------------------------------------------------------------------
# pytest entries
# ----------------------------------------------------------------------------
def run_size(testcase, build, fft_log2):
    from mrx_runner import LARGE, SMALL, run

    parameters = LARGE if build == "large" else SMALL
    run(
        toplevel="mrx_top",
        sources=top.sources(),
        test_module=sys.modules[__name__],
        build_name=f"top_{build}",
        parameters=parameters,
        checkers=ml_top.checkers(),
        testcase=testcase,
        extra_env={"MRX_FFT_LOG2": str(fft_log2), "PYTHONPATH": str(HERE.parent)},
    )


@pytest.mark.parametrize("build", top.BUILDS)
def test_ml_size(build):
    run_size("ml_size", build, 9)
