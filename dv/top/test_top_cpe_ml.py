# ============================================================================
# test_top_cpe_ml.py : ML common phase error with faded lower antennas
# ============================================================================

import sys
from pathlib import Path

import numpy as np
import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent))
sys.path.insert(0, str(HERE))

import test_top as top  # noqa: E402
import test_top_cpe as cpe  # noqa: E402
import test_top_ml as tml  # noqa: E402
from model import float_ml  # noqa: E402
from model.bittrue import ml as bitml  # noqa: E402
from model.bittrue.chain import BitTrueChain  # noqa: E402
from model.channel import ChannelConfig  # noqa: E402
from model.firmware import frame_fft_shift  # noqa: E402
from model.float_rx import FloatReceiver  # noqa: E402
from model.frame import KIND_DATA, KIND_PREAMBLE, KIND_SKIP, MOD_BITS, RE_DATA, RE_PILOT0  # noqa: E402
from model.link import run_stream  # noqa: E402
from model.tx import qam_map  # noqa: E402

SEED = top.SEED
FFT_LOG2 = 8
FADE_DB = 40
EVM_LIMIT_DB = -40.0
NOISY_SNR_DB = 40
EDGE_MOD = 3
EDGE_DATA_SYMBOLS = 4
ROTATION_DATA_SYMBOLS = 8

# The transmitter turns every non-skip symbol by a phase drawn uniformly in
# this range from a generator seeded with SEED (model.link.run_stream).
PHASE_SPREAD = np.pi / 32

# Angle of the model's sums against the float receiver that sums every
# pilot of every antenna, in degrees. The fixed-point bank moves the angle by
# about 0.02 degrees on these cases, while leaving out the later pilots of
# the highest antenna turns the faded ones by more than a degree.
MODEL_ANGLE_TOLERANCE_DEG = 0.05


# ----------------------------------------------------------------------------
# Frames and stream
# ----------------------------------------------------------------------------
def edge_frame(num_layer, data_length, mod):
    """One ML burst (M = 1, Q 4, roll-off 0.5) whose RAMP centres the
    pedestrian delay span. The channel is a single path, so it sits at one
    end of that span and the smoothed channel turns near the allocation
    edges."""
    return tml.ml_frame(
        FFT_LOG2,
        num_layer,
        1,
        bursts=1,
        data_length=data_length,
        mod=(mod, mod),
        shift=tml.pedestrian_shift(FFT_LOG2),
    )


def lower_faded(num_ant):
    """Antenna gains with every antenna below the highest FADE_DB down."""
    gains = np.full(num_ant, 10 ** (-FADE_DB / 20))
    gains[-1] = 1.0
    return gains


def impair(received, gains, scale, snr_db, seed):
    """received scaled per antenna, with noise at snr_db on every antenna
    when given, rounded to 16 bits. scale is the stream's gain from unit
    power per RE."""
    out = received * gains[:, None]
    if snr_db is not None:
        rng = np.random.default_rng(seed)
        sigma = scale * np.sqrt(10 ** (-snr_db / 10) / 2)
        out = out + sigma * (rng.standard_normal(out.shape) + 1j * rng.standard_normal(out.shape))
    return np.clip(np.round(out.real), -32768, 32767) + 1j * np.clip(np.round(out.imag), -32768, 32767)


def faded_stream(env, frame, snr_db=None, rotate=False):
    """A static single-path stream with the lower antennas faded. With
    rotate, every symbol is turned by its own phase (rotations)."""
    phase = np.random.default_rng(SEED) if rotate else None
    channel = ChannelConfig(profile="flat", static=True, seed=SEED)
    stream, sync = top.make_stream(env, [frame], [channel], symbol_phase=phase)
    stream.received = impair(stream.received, lower_faded(env.num_ant), stream.gain, snr_db, SEED)
    return stream, sync


def rotations(frame):
    """Turn in radians of every data symbol against the preamble of layer 0
    of its burst, as the transmitter applied it."""
    phase = np.random.default_rng(SEED)
    turns = {}
    for index, symbol in enumerate(frame.symbols):
        if symbol.kind != KIND_SKIP:
            turns[index] = phase.uniform(-PHASE_SPREAD, PHASE_SPREAD)
    out = {}
    for first, last in frame.bursts():
        preamble = next(
            i for i in range(first, last + 1) if frame.symbols[i].kind == KIND_PREAMBLE and frame.symbols[i].pre_layer == 0
        )
        for index in range(first, last + 1):
            if frame.symbols[index].kind == KIND_DATA:
                out[index] = turns[index] - turns[preamble]
    return out


def first_pilots(frame):
    """Subcarrier of the first pilot of every data symbol."""
    layout = frame.layout
    rows = frame.burst_symbol_index()
    out = {}
    for index, symbol in enumerate(frame.symbols):
        if symbol.kind != KIND_DATA:
            continue
        row = rows[index] % layout.period
        out[index] = min(
            sc
            for cluster in layout.allocated_clusters()
            for position, sc in enumerate(layout.cluster_scs(cluster))
            if RE_PILOT0 <= layout.pattern[row, position] < RE_PILOT0 + frame.num_layer
        )
    return out


# ----------------------------------------------------------------------------
# Measures
# ----------------------------------------------------------------------------
def centre_evm(received, stream_frame):
    """EVM per layer in dB of equalized symbols against the sent points, over
    the data REs at least 2K + 1 subcarriers from the allocation edges, as
    test_top_ml measures it. received(index) gives a symbol's equalized
    values (REs x layers)."""
    frame = stream_frame.frame
    layout = frame.layout
    positions = np.concatenate([layout.cluster_scs(c) for c in layout.allocated_clusters()])
    centre = sorted(float_ml.centre_positions(positions, frame.ml_q, bitml.tap_values(frame)).tolist())
    assert centre, "no centre subcarrier"
    rows = frame.burst_symbol_index()
    figures = []
    for layer in range(frame.num_layer):
        error = power = 0.0
        for index, bits in stream_frame.signal.bits.items():
            if frame.symbols[index].kind != KIND_DATA:
                continue
            row = rows[index] % layout.period
            data_sc = [sc for sc in positions if layout.pattern[row][(sc - layout.first_sc) % layout.cluster_size] == RE_DATA]
            sent = qam_map(bits[layer], MOD_BITS[frame.symbols[index].mod[layer]])
            got = np.asarray(received(index))[:, layer]
            assert len(got) == len(sent) == len(data_sc), f"symbol {index}: {len(got)} REs on the link for {len(sent)}"
            keep = np.isin(data_sc, centre)
            error += float(np.sum(np.abs(got[keep] - sent[keep]) ** 2))
            power += float(np.sum(np.abs(sent[keep]) ** 2))
        figures.append(10 * np.log10(error / power))
    return figures


def errors_where_sure(packets, stream_frame, floating):
    """Bit errors of packets (symbol, cluster, layer, LLRs) on the bits that
    the float receiver decides right with at least EDGE_LLR nats, as
    (errors, such bits, every bit)."""
    frame = stream_frame.frame
    layout = frame.layout
    rows = frame.burst_symbol_index()
    errors = 0
    sure = 0
    total = 0
    for symbol, cluster, layer, llrs in packets:
        if symbol not in floating or layer >= frame.num_layer:
            continue
        res = top.packet_data_res(layout, rows[symbol] % layout.period, cluster)
        sent = stream_frame.signal.bits[symbol][layer][res].reshape(-1)
        llr = floating[symbol].llr[layer][res].reshape(-1)
        right = (np.abs(llr) >= top.EDGE_LLR) & ((llr < 0).astype(int) == sent)
        hard = (np.array(llrs) < 0).astype(int)
        errors += int(np.sum((hard != sent) & right))
        sure += int(np.sum(right))
        total += sent.size
    return errors, sure, total


async def run_faded(env, frame, snr_db=None, rotate=False):
    stream, _ = faded_stream(env, frame, snr_db, rotate)
    stream, packets = await top.run_frames(env, [frame], None, stream=stream)
    stream_frame = stream.frames[0]
    samples = await top.front_end_samples(env, stream)
    shift = await top.frame_start_shift(env, stream, stream_frame)
    assert shift == 0, f"frame start found {shift} samples from the model's"
    chain, results = await tml.bittrue_results(env, stream, stream_frame, samples=samples, window_start=stream_frame.window_start)
    assert not any(getattr(result, "erased", False) for result in results.values()), "ML burst erased"
    return stream_frame, packets, samples, chain, results


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
@top.top_test
async def ml_cpe_faded_edge(dut):
    """Noiseless ML burst with the lower antennas faded and the first pilot
    of some data symbols on the lowest allocated subcarrier, where the
    smoothed channel turns. The EVM of 256-QAM over the centre data REs is
    at most -40 dB, and every CPE and LLR equals the bit-true model."""
    env = top.TopEnv(dut, memory=False)
    await env.reset()
    frame = edge_frame(env.num_layer, EDGE_DATA_SYMBOLS, EDGE_MOD)
    lowest = min(frame.layout.cluster_scs(frame.layout.allocated_clusters()[0]))
    edge = [index for index, sc in first_pilots(frame).items() if sc == lowest]
    assert edge, f"no data symbol has its first pilot on subcarrier {lowest}"
    monitor = top.SymbolMonitor(dut, env.num_layer)
    stream_frame, packets, _, chain, results = await run_faded(env, frame)
    monitor.task.cancel()

    count = packets[0].frame_count
    model = centre_evm(lambda index: results[index].symbols, stream_frame)
    figures = centre_evm(lambda index: [symbols for symbols, _, _ in monitor.records[(count, index)]], stream_frame)
    angles, mismatch = cpe.compare(chain, results, iter(env.cpe), env.num_layer, packets, frame)
    text = ", ".join(f"{value:.1f}" for value in figures)
    top.report_figure(dut, "ML CPE faded lower antennas, centre EVM per layer (dB)", text)
    dut._log.info("centre EVM of the bit-true model with its own CPE (dB): %s", ", ".join(f"{value:.1f}" for value in model))
    dut._log.info("first pilot on the allocation edge in data symbols %s", edge)
    if angles:
        dut._log.info("CPE angles off the model (symbol, angle, model X and Y, LSB off): %s", angles[:6])
    if mismatch:
        dut._log.info("first packet mismatch (model and design header, LLR index, model, design): %s", mismatch)
    assert max(figures) <= EVM_LIMIT_DB and not angles and mismatch is None, (
        f"EVM {text} dB, {len(angles)} CPE angles off the model (first {angles[:1]}), first LLR mismatch {mismatch}"
    )


@top.top_test
async def ml_cpe_rotation(dut):
    """ML burst with the lower antennas faded, the highest antenna at 40 dB
    SNR and every symbol turned by a known phase, so the angle of each data
    symbol comes from the highest antenna's pilots. The design makes no bit
    error where the float receiver, which sums every pilot of every antenna,
    decides right with at least EDGE_LLR nats, and every CPE and LLR equals
    the bit-true model."""
    env = top.TopEnv(dut, memory=False)
    await env.reset()
    frame = edge_frame(env.num_layer, ROTATION_DATA_SYMBOLS, EDGE_MOD)
    stream_frame, packets, samples, chain, results = await run_faded(env, frame, NOISY_SNR_DB, rotate=True)

    floating = FloatReceiver(frame, env.num_ant).run(samples, stream_frame.window_start)
    turns = rotations(frame)
    design = {index: angle * 360 / 65536 for index, (angle, _) in zip(sorted(results), env.cpe)}
    table = {
        index: (
            round(float(np.degrees(turns[index])), 2),
            round((design[index] + 180) % 360 - 180, 2),
            round(float(np.degrees(np.arctan2(results[index].cpe_sums[1], results[index].cpe_sums[0]))), 2),
            round(float(np.degrees(floating[index].cpe)), 2),
        )
        for index in sorted(results)
    }
    dut._log.info("(sent turn, design, model and float CPE) in degrees per data symbol: %s", table)

    seen = [(p.symbol, p.cluster, p.layer, p.llrs) for p in packets if not p.erase]
    expected = [(index, cluster, layer, llrs) for index in sorted(results) for cluster, layer, _, llrs in results[index].packets]
    errors, sure, total = errors_where_sure(seen, stream_frame, floating)
    model_errors, _, _ = errors_where_sure(expected, stream_frame, floating)
    angles, mismatch = cpe.compare(chain, results, iter(env.cpe), env.num_layer, packets, frame)
    top.report_figure(dut, "ML CPE rotation, design bit errors where the float receiver is sure", f"{errors} of {sure} ({total} bits)")
    dut._log.info("bit errors of the bit-true model with its own CPE on those bits: %d", model_errors)
    if angles:
        dut._log.info("CPE angles off the model (symbol, angle, model X and Y, LSB off): %s", angles[:6])
    if mismatch:
        dut._log.info("first packet mismatch (model and design header, LLR index, model, design): %s", mismatch)
    assert sure, "the float receiver is sure of no bit"
    assert not errors and not angles and mismatch is None, (
        f"{errors} bit errors of {sure} sure bits, {len(angles)} CPE angles off the model (first {angles[:1]}), "
        f"first LLR mismatch {mismatch}"
    )


@top.top_test
async def ml_cpe_faded_sums(dut):
    """The noiseless burst of ml_cpe_faded_edge with the layers of the
    build: every CPE and LLR equals the bit-true model. With two layers the
    faded lower antennas leave the channel rank-deficient, so no EVM or bit
    error is checked."""
    env = top.TopEnv(dut, memory=False)
    await env.reset()
    frame = edge_frame(env.num_layer, EDGE_DATA_SYMBOLS, EDGE_MOD)
    _, packets, _, chain, results = await run_faded(env, frame)
    angles, mismatch = cpe.compare(chain, results, iter(env.cpe), env.num_layer, packets, frame)
    if angles:
        dut._log.info("CPE angles off the model (symbol, angle, model X and Y, LSB off): %s", angles[:6])
    if mismatch:
        dut._log.info("first packet mismatch (model and design header, LLR index, model, design): %s", mismatch)
    assert not angles and mismatch is None, (
        f"{len(angles)} CPE angles off the model (first {angles[:1]}), first LLR mismatch {mismatch}"
    )


# ----------------------------------------------------------------------------
# Model against the float receiver
# ----------------------------------------------------------------------------
MODEL_CASES = [
    pytest.param(2, 1, None, True, id="2ant-faded-noiseless"),
    pytest.param(2, 1, 30, True, id="2ant-faded-30db"),
    pytest.param(4, 2, None, True, id="4ant-faded-noiseless"),
    pytest.param(4, 2, 30, False, id="4ant-30db"),
]


@pytest.mark.parametrize("num_ant, num_layer, snr_db, faded", MODEL_CASES)
def test_ml_cpe_model_against_float(num_ant, num_layer, snr_db, faded):
    """The angle of the bit-true ML sums of every data symbol against the
    float receiver that sums every pilot of every antenna, on one turned
    stream through the models alone."""
    frame = edge_frame(num_layer, 4, 1)
    channel = ChannelConfig(profile="flat", static=True, seed=SEED)
    stream = run_stream([frame], num_ant, [channel], seed=SEED, symbol_phase=np.random.default_rng(SEED))
    gains = lower_faded(num_ant) if faded else np.ones(num_ant)
    received = impair(stream.received, gains, stream.gain, snr_db, SEED)
    window = stream.frames[0].window_start
    chain = BitTrueChain(frame, num_ant, frame_fft_shift(frame), noise_floor=1, llr_shift=4)
    chain.build_layers = num_layer
    results = chain.run(received, window)
    floating = FloatReceiver(frame, num_ant).run(received, window)
    assert sorted(results) == sorted(floating) and len(results) == 4
    for index, result in results.items():
        x, y = result.cpe_sums
        assert (x, y) != (0, 0), f"symbol {index}: no sums"
        off = np.degrees(np.angle(np.exp(1j * (np.arctan2(y, x) - floating[index].cpe))))
        assert abs(off) <= MODEL_ANGLE_TOLERANCE_DEG, f"symbol {index}: model angle {off:+.3f} degrees off the float receiver"


# ----------------------------------------------------------------------------
# pytest entries
# ----------------------------------------------------------------------------
# An ML burst carries preambles and data of every layer of the build, and two
# layers on one unfaded antenna are rank-deficient, so the EVM and bit error
# cases run in the small build only.
def test_ml_cpe_faded_edge():
    top.run_top("ml_cpe_faded_edge", "small", FFT_LOG2, module=sys.modules[__name__])


def test_ml_cpe_rotation():
    top.run_top("ml_cpe_rotation", "small", FFT_LOG2, module=sys.modules[__name__])


def test_ml_cpe_faded_sums_large():
    top.run_top("ml_cpe_faded_sums", "large", FFT_LOG2, module=sys.modules[__name__])
