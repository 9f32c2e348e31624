# ============================================================================
# test_top_ml_span.py : ML smoothing across the loaded delay span
# ============================================================================

import os
import sys
from pathlib import Path

import numpy as np
import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent))
sys.path.insert(0, str(HERE))

import test_top as top  # noqa: E402
import test_top_dma as dma_top  # noqa: E402
import test_top_ml as ml_top  # noqa: E402
from top_env import signed16  # noqa: E402
from model import float_ml, report  # noqa: E402
from model.channel import PROFILES, REFERENCE_SPACING_HZ, ChannelConfig  # noqa: E402
from model.firmware import FrameSetup  # noqa: E402
from model.frame import KIND_DATA, comb_layout  # noqa: E402

SEED = top.SEED

# ----------------------------------------------------------------------------
# Case
# ----------------------------------------------------------------------------
ML_Q = 8
ML_ROLLOFF = 0.5
SNR_DB = 60
LATER_PATH_DB = -3.0
DATA_SYMBOLS = 2
CLUSTER_SIZE = 16
RING_SIZE = 64 * 1024
ERROR_LIMIT_DB = -40.0

TAP_ONE = 32768
TAPS_FIRST = 16


# ----------------------------------------------------------------------------
# Channel and filter
# ----------------------------------------------------------------------------
def path_delays(fft_size, paths):
    """Path delays in samples: one path, or two N/(4Q) samples apart."""
    return [0, fft_size // (4 * ML_Q)][:paths]


def span_profile(fft_size, delays):
    """Name of a static profile of paths at the delays, added to the channel
    model's profiles at the model's sample rate for the size.

    The later path is made 3 dB weaker so that acquisition finds the frame
    start on the first path, which is where RAMP places the span. With equal
    paths it can take the later one, which moves the span off the filter's
    centre by the path spacing."""
    name = f"span_{fft_size}_" + "_".join(str(d) for d in delays)
    rate = fft_size * REFERENCE_SPACING_HZ
    PROFILES[name] = {
        "power_db": (0.0,) + tuple(LATER_PATH_DB for _ in delays[1:]),
        "delay_us": tuple(1e6 * d / rate for d in delays),
        "doppler_hz": 0.0,
    }
    return name


def loaded_filter(env, frame):
    """Q, K and the taps as real values from the ML_TAPS words that the
    firmware loads for the frame."""
    words = FrameSetup(frame, 0, env.regs).tables()["ML_TAPS"]
    q = words[0] & 0x1F
    half = (words[0] >> 8) & 0x3F
    taps = np.array([signed16(words[TAPS_FIRST + t]) for t in range(2 * half + 1)], dtype=float) / TAP_ONE
    return q, half, taps


def true_channel(stream, stream_frame, symbol):
    """Channel of every antenna, layer and subcarrier of a data symbol in FFT
    output units, from the channel model alone."""
    frame = stream_frame.frame
    useful = int(stream_frame.offset + stream_frame.signal.symbol_start[symbol] + frame.guard_size)
    window = int(stream_frame.window_start[symbol])
    return stream.channels[-1].response(useful, window) * stream.gain * ml_top.rtl_scale(frame)


def relative_error_db(estimate, reference):
    """Error power against the channel power in dB, after the one complex
    gain that best fits the reference to the estimate (ml_top.matched)."""
    error = np.abs(estimate - ml_top.matched(estimate, reference)) ** 2
    return 10 * np.log10(np.sum(error) / np.sum(np.abs(reference) ** 2))


# ----------------------------------------------------------------------------
# Measurements
# ----------------------------------------------------------------------------
def link_errors(monitor, stream, stream_frame, frame_count, centre):
    """Error per layer of H on the ffit_eq link, every antenna and data
    symbol, over the centre subcarriers."""
    frame = stream_frame.frame
    estimate = {layer: [] for layer in range(frame.num_layer)}
    reference = {layer: [] for layer in range(frame.num_layer)}
    for index in ml_top.data_indices(stream_frame):
        beats = [b for b in monitor.symbols.get((frame_count, index), []) if b[1] in centre]
        assert beats, f"symbol {index}: no channel beat in the centre subcarriers"
        truth = true_channel(stream, stream_frame, index)
        for layer in range(frame.num_layer):
            estimate[layer] += [b[2][:, layer] for b in beats]
            reference[layer] += [truth[:, layer, b[1]] for b in beats]
    return [relative_error_db(np.ravel(estimate[n]), np.ravel(reference[n])) for n in range(frame.num_layer)]


def snapshot_entries(record, payload):
    words = [int.from_bytes(payload[4 * i : 4 * i + 4], "little") for i in range(record.count)]
    return np.array([complex(signed16(w), signed16(w >> 16)) for w in words])


def data_subcarriers(frame, index):
    clusters, positions = report.cluster_layout(frame, index)
    layout = frame.layout
    return [layout.first_sc + c * layout.cluster_size + p for c in clusters for p in positions]


async def snapshot_errors(env, monitor, stream, stream_frame, frame_count, ant, layer, centre):
    """Error of the channel snapshots in the report ring over the centre
    subcarriers, per data symbol. Every entry must equal H of its RE on the
    ffit_eq link."""
    frame = stream_frame.frame
    indices = sorted(ml_top.data_indices(stream_frame))
    await dma_top.dma_idle(env, len(indices))
    found, _ = await dma_top.read_ring(env, dma_top.RING_BASE, RING_SIZE)
    snapshots = {r.symbol: (r, p) for _, r, p in found if r.kind == report.KIND_SNAPSHOT and r.frame == frame_count}
    assert sorted(snapshots) == indices, f"snapshots of symbols {sorted(snapshots)}, {indices} expected"
    errors = {}
    for index in indices:
        record, payload = snapshots[index]
        assert not record.dropped, f"symbol {index}: snapshot cut"
        assert (record.ant, record.layer) == (ant, layer), f"symbol {index}: ANT {record.ant} LAYER {record.layer}"
        values = snapshot_entries(record, payload)
        subcarriers = data_subcarriers(frame, index)
        assert len(values) == len(subcarriers), f"symbol {index}: {len(values)} entries for {len(subcarriers)} data REs"
        beats = monitor.symbols.get((frame_count, index), [])
        link = np.array([b[2][ant, layer] for b in beats])
        assert [b[1] for b in beats] == subcarriers, f"symbol {index}: link subcarriers differ from the layout"
        assert np.array_equal(values, link), f"symbol {index}: snapshot differs from H on the ffit_eq link"
        keep = np.isin(subcarriers, sorted(centre))
        truth = true_channel(stream, stream_frame, index)[ant, layer, np.array(subcarriers)[keep]]
        errors[index] = relative_error_db(values[keep], truth)
    return errors


# ----------------------------------------------------------------------------
# Test
# ----------------------------------------------------------------------------
@top.top_test
async def ml_span(dut):
    """One ML burst over every cluster of 16 subcarriers, Q 8, roll-off 0.5,
    with the taps the firmware loads, through one path or two paths N/(4Q)
    samples apart that RAMP centres, at 60 dB SNR. The smoothed channel of
    every antenna and layer on the ffit_eq link, and of the snapshot's
    antenna and layer in the report ring, is within -40 dB of the true
    channel power in the centre subcarriers. Every snapshot entry, H on the
    link and every LLR equal the bit-true model."""
    env = top.TopEnv(dut)
    await env.reset()
    fft_log2 = top.frame_size()
    size = 1 << fft_log2
    ml_m = int(os.environ.get("MRX_ML_M", "1"))
    paths = int(os.environ.get("MRX_ML_PATHS", "2"))
    delays = path_delays(size, paths)

    # frame and channel
    layout = comb_layout(size, size // CLUSTER_SIZE, env.num_layer, first_sc=0)
    frame = ml_top.ml_frame(
        fft_log2,
        env.num_layer,
        ml_m,
        bursts=1,
        data_length=DATA_SYMBOLS,
        q=ML_Q,
        rolloff=ML_ROLLOFF,
        gap=0,
        layout=layout,
        shift=delays[-1] / 2,
    )
    for symbol in frame.symbols:
        if symbol.kind == KIND_DATA:
            symbol.report = report.REPORT_BIT[report.KIND_SNAPSHOT]
    q, half, taps = loaded_filter(env, frame)
    assert q == ML_Q, f"ML_TAPS carries Q {q}"
    config = ChannelConfig(profile=span_profile(size, delays), static=True, snr_db=SNR_DB, seed=SEED)

    # run
    ant = env.num_ant - 1
    layer = env.num_layer - 1
    await dma_top.dma_setup(env, dma_top.RING_BASE, RING_SIZE, ant, layer)
    links = ml_top.ChannelMonitor(dut, env.num_ant, env.num_layer), ml_top.EqualizerMonitor(dut, env.num_layer)
    stream, packets = await top.run_frames(env, [frame], [config])
    events = await env.events([top.EVT_REJECT, top.EVT_MAP_DROP, top.EVT_CP_DROP, ml_top.EVT_ML_DROP])
    assert not any(events.values()), f"events {events}"
    stream_frame = stream.frames[0]
    frame_count = packets[0].frame_count

    # error against the true channel
    positions = np.concatenate([layout.cluster_scs(c) for c in layout.allocated_clusters()])
    centre = set(float_ml.centre_positions(positions, q, taps).tolist())
    assert centre, "no centre subcarrier"
    shift = await top.frame_start_shift(env, stream, stream_frame)
    assert shift == 0, f"frame start found {shift} samples from the first path, so RAMP does not centre the span"
    per_layer = link_errors(links[0], stream, stream_frame, frame_count, centre)
    snapshots = await snapshot_errors(env, links[0], stream, stream_frame, frame_count, ant, layer, centre)
    case = f"M={ml_m} paths={paths} delays={delays} K={half}"
    text = (
        f"{case}: link per layer {', '.join(f'{e:.1f}' for e in per_layer)} dB, snapshot ANT {ant} LAYER {layer} "
        + ", ".join(f"{e:.1f}" for e in snapshots.values())
        + " dB"
    )
    top.report_figure(dut, "ML smoothing error against the true channel, centre subcarriers", text)

    # bit-true comparison
    await ml_top.check_llrs(
        env, packets, stream, stream_frame, frame_count=frame_count, monitor=links[0], equalizer=links[1]
    )

    assert max(per_layer) <= ERROR_LIMIT_DB, f"{case}: link error {max(per_layer):.1f} dB"
    assert max(snapshots.values()) <= ERROR_LIMIT_DB, f"{case}: snapshot error {max(snapshots.values()):.1f} dB"


# ----------------------------------------------------------------------------
# pytest entries
# ----------------------------------------------------------------------------
SPAN_CASES = [
    pytest.param("large", 9, 1, 2, id="large-512-m1-two"),
    pytest.param("large", 9, 2, 2, id="large-512-m2-two"),
    pytest.param("small", 10, 1, 2, id="small-1024-m1-two"),
    pytest.param("small", 10, 4, 2, id="small-1024-m4-two"),
    pytest.param("large", 9, 1, 1, id="large-512-m1-one"),
    pytest.param("small", 10, 1, 1, id="small-1024-m1-one"),
]


@pytest.mark.parametrize("build, fft_log2, ml_m, paths", SPAN_CASES)
def test_ml_span(build, fft_log2, ml_m, paths):
    from mrx_runner import LARGE, SMALL, run

    run(
        toplevel="mrx_top",
        sources=top.sources(),
        test_module=sys.modules[__name__],
        build_name=f"top_{build}",
        parameters=LARGE if build == "large" else SMALL,
        checkers=ml_top.checkers(),
        testcase="ml_span",
        extra_env={
            "MRX_FFT_LOG2": str(fft_log2),
            "MRX_ML_M": str(ml_m),
            "MRX_ML_PATHS": str(paths),
            "PYTHONPATH": str(HERE.parent),
        },
    )
