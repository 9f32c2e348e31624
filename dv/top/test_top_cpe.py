# ============================================================================
# test_top_cpe.py : top-level tests of the CPE with faded antennas
# ============================================================================

import sys
from pathlib import Path

import numpy as np
import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent))
sys.path.insert(0, str(HERE))

import cocotb  # noqa: E402
from cocotb.triggers import ClockCycles  # noqa: E402

import test_top as top  # noqa: E402
import test_top_edges as edges  # noqa: E402
import test_top_ml as tml  # noqa: E402
from model.bittrue.chain import BitTrueChain  # noqa: E402
from model.channel import ChannelConfig  # noqa: E402
from model.frame import KIND_DATA, RE_DATA, single_pilot_frame  # noqa: E402
from model.tx import qam_map  # noqa: E402

SEED = top.SEED
FFT_LOG2 = 7
STRONG_SNR_DB = 40
FADE_DB = 40
PROBE_INTERVAL = 3
PROBE_PERIOD = 4

# The channel is static and the NCO takes up the offset, so a symbol on
# the eq_llr link turned by more than this from the sent points has a bad CPE.
ROTATION_LIMIT_DEG = 3.0


# ----------------------------------------------------------------------------
# Frames and stream
# ----------------------------------------------------------------------------
def faded_stream(env, frames):
    """A noiseless static flat stream, then the highest antenna at
    STRONG_SNR_DB and every lower antenna FADE_DB weaker. The noise has the
    power that ChannelConfig.snr_db gives, on every antenna."""
    stream, sync = top.make_stream(env, frames, [ChannelConfig(profile="flat", static=True, seed=SEED)])
    rng = np.random.default_rng(SEED)
    gains = np.full(env.num_ant, 10 ** (-FADE_DB / 20))
    gains[-1] = 1.0
    sigma = stream.gain * np.sqrt(10 ** (-STRONG_SNR_DB / 10) / 2)
    shape = stream.received.shape
    noisy = stream.received * gains[:, None] + sigma * (rng.standard_normal(shape) + 1j * rng.standard_normal(shape))
    real = np.clip(np.round(noisy.real), -32768, 32767)
    imag = np.clip(np.round(noisy.imag), -32768, 32767)
    stream.received = real + 1j * imag
    return stream, sync


# ----------------------------------------------------------------------------
# Checks
# ----------------------------------------------------------------------------
def bit_errors(packets, stream_frame, symbols=None):
    """Hard decisions against the sent bits: (errors, bits) over the data
    symbols in symbols, or all of them."""
    frame = stream_frame.frame
    layout = frame.layout
    errors = 0
    count = 0
    for packet in packets:
        if packet.symbol not in stream_frame.signal.bits or packet.layer >= frame.num_layer:
            continue
        if symbols is not None and packet.symbol not in symbols:
            continue
        row = frame.burst_symbol_index()[packet.symbol] % layout.period
        per_cluster = int(np.sum(layout.pattern[row, : layout.cluster_size] == RE_DATA))
        ordinal = layout.allocated_clusters().index(packet.cluster)
        sent = stream_frame.signal.bits[packet.symbol][packet.layer][ordinal * per_cluster : (ordinal + 1) * per_cluster]
        hard = (np.array(packet.llrs) < 0).astype(int)
        errors += int(np.sum(hard != sent.reshape(-1)))
        count += sent.size
    return errors, count


def rotations(equalizer, packets, stream_frame, symbols):
    """Mean turn in degrees of the equalized symbols on the eq_llr link
    against the sent QPSK points, per data symbol of layer 0."""
    count = packets[0].frame_count
    turns = {}
    for index in sorted(symbols):
        beats = equalizer.symbols.get((count, index), [])
        design = np.array([complex(*layers[0][0]) / 4096 for _, layers, _ in beats])
        sent = qam_map(stream_frame.signal.bits[index][0], 2)
        assert len(design) == len(sent), f"symbol {index}: {len(design)} equalizer beats for {len(sent)} REs"
        turns[index] = float(np.degrees(np.angle(np.vdot(sent, design))))
    return turns


def compare(chain, results, cpe, num_layer, packets, frame):
    """Design CPE against the model's sums, then every LLR. Returns the
    symbols whose angle is out of tolerance and the first mismatching
    packet. A symbol with a bad angle is equalized with the model's own
    phasor, so the LLR comparison still runs."""
    angles = []
    expected = []
    for index in sorted(results):
        angle, phasor = next(cpe)
        x, y = results[index].cpe_sums
        exact = np.arctan2(y, x)
        error = (angle - exact * 65536 / (2 * np.pi) + 32768) % 65536 - 32768
        if abs(error) > top.CPE_ANGLE_TOLERANCE:
            angles.append((index, angle, (x, y), round(float(error), 1)))
        else:
            chain.equalize(results[index], phasor)
        for cluster, layer, eos, llrs in results[index].packets:
            expected.append((index, cluster, layer, eos and frame.num_layer == num_layer, llrs))
    got = [(p.symbol, p.cluster, p.layer, p.eos, p.llrs) for p in packets if p.symbol in results and p.layer < frame.num_layer]
    mismatch = None
    for want, seen in zip(expected, got):
        if want == seen:
            continue
        where = next((k for k, (a, b) in enumerate(zip(want[4], seen[4])) if a != b), 0)
        mismatch = (want[:4], seen[:4], where, want[4][where : where + 1], seen[4][where : where + 1])
        break
    if mismatch is None and len(got) != len(expected):
        mismatch = (f"{len(got)} packets against {len(expected)} expected", None, None, None)
    return angles, mismatch


def report(dut, name, errors, count, angles, mismatch, turns):
    dut._log.info("%s: %d bit errors of %d", name, errors, count)
    dut._log.info("%s: turn of the equalized symbols (degrees) %s", name, {k: round(v, 1) for k, v in turns.items()})
    if angles:
        dut._log.info("%s: CPE angles off the model (symbol, angle, model X and Y, LSB off): %s", name, angles[:6])
    if mismatch:
        dut._log.info("%s: first packet mismatch (model and design header, LLR index, model, design): %s", name, mismatch)
    top.report_figure(dut, f"{name} bit errors", f"{errors} of {count}")


def verdict(errors, angles, mismatch, turns):
    turned = {k: round(v, 1) for k, v in turns.items() if abs(v) > ROTATION_LIMIT_DEG}
    assert not errors and not angles and mismatch is None and not turned, (
        f"{errors} bit errors, {len(angles)} CPE angles off the model (first {angles[:1]}), first LLR mismatch "
        f"{mismatch}, symbols turned by more than {ROTATION_LIMIT_DEG} degrees {turned}"
    )


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
@top.top_test
async def faded_lower_antennas(dut):
    """Every antenna active, the highest at 40 dB SNR and the others 40 dB
    weaker. Every LLR equals the bit-true model, and the hard decisions
    equal the sent bits."""
    env = top.TopEnv(dut, memory=False)
    await env.reset()
    frame = single_pilot_frame(FFT_LOG2, 11, seed=SEED)
    equalizer = tml.EqualizerMonitor(dut, env.num_layer)
    stream, _ = faded_stream(env, [frame])
    stream, packets = await top.run_frames(env, [frame], None, stream=stream)
    stream_frame = stream.frames[0]
    samples = await top.front_end_samples(env, stream)
    shift = await top.frame_start_shift(env, stream, stream_frame)
    assert shift == 0, f"frame start found {shift} samples from the model's"

    errors, count = bit_errors(packets, stream_frame)
    chain = BitTrueChain(frame, env.num_ant, env.frame_shift(frame), noise_floor=env.noise_floor, llr_shift=env.llr_shift)
    results = chain.run(samples, stream_frame.window_start)
    assert len(results) == 11 and count == 11 * 2 * 15 * 6, f"{len(results)} symbols, {count} bits"
    angles, mismatch = compare(chain, results, iter(env.cpe), env.num_layer, packets, frame)
    turns = rotations(equalizer, packets, stream_frame, results)
    report(dut, "faded lower antennas", errors, count, angles, mismatch, turns)
    verdict(errors, angles, mismatch, turns)


async def write_selection(env):
    regs = env.regs
    await env.firmware.write(
        regs["ANT_SEL"], regs.field("ANT_SEL", "ENABLE", 1) | regs.field("ANT_SEL", "MIN_ACTIVE", 1)
    )
    await env.firmware.write(
        regs["ANT_PROBE"],
        regs.field("ANT_PROBE", "INTERVAL", PROBE_INTERVAL) | regs.field("ANT_PROBE", "PERIOD", PROBE_PERIOD),
    )


@top.top_test
async def faded_probe(dut):
    """Antenna selection keeps the strong highest antenna, and every probe
    adds the weak lower one. ANT_MASK is read per symbol, the model runs
    per run of equal masks on exactly its antennas, every LLR equals it and
    the probe symbols carry no bit error."""
    env = top.TopEnv(dut, memory=False)
    await env.reset()
    everyone = (1 << env.num_ant) - 1
    strong = 1 << (env.num_ant - 1)
    frame = single_pilot_frame(FFT_LOG2, 16, seed=SEED)
    stream, sync = faded_stream(env, [frame])
    stream_frame = stream.frames[0]
    masks = edges.MaskMonitor(dut)
    equalizer = tml.EqualizerMonitor(dut, env.num_layer)
    await write_selection(env)
    await top.start_acquisition(env, stream, sync)
    env.stream = stream
    env.feed(stream.received)
    watchdog = cocotb.start_soon(env.watchdog(4 * stream.received.shape[1] * 3 + 200000))
    packets = await env.collect(top.data_symbol_count(frame), top.modulation_lookup([frame]))
    watchdog.cancel()
    await env.feeding_done()
    await ClockCycles(dut.clk, 200)

    count = packets[0].frame_count
    data = [i for i, s in enumerate(frame.symbols) if s.kind == KIND_DATA]
    mask_of = {symbol: masks.fields[(count, symbol)][0] for symbol in data}
    dut._log.info("ANT_MASK per symbol %s", {s: hex(m) for s, m in mask_of.items()})
    probes = [s for s in data if mask_of[s] == everyone]
    selected = [s for s in data if mask_of[s] == strong]
    assert selected and any(s > selected[0] for s in probes), f"no probe after a selection of the strong antenna: {mask_of}"

    samples = env.fe_samples
    cpe = iter(env.cpe)
    kept_noise = {}
    angles = []
    mismatch = None
    for first, last, mask in edges.mask_segments(mask_of, data[0], data[-1]):
        antennas = [a for a in range(env.num_ant) if mask >> a & 1]
        for symbol in range(first, last + 1):
            start = stream_frame.window_start[symbol]
            window = env.fe_seen[antennas, start : start + frame.fft_size]
            assert np.all(window), f"symbol {symbol}: fe link missed samples of antennas {antennas}"
        chain = BitTrueChain(
            frame,
            len(antennas),
            env.frame_shift(frame),
            noise_floor=env.noise_floor,
            llr_shift=env.llr_shift,
            kept_noise=kept_noise,
        )
        chain.segment_spans = [(first, last)]
        results = chain.run(samples[antennas], stream_frame.window_start)
        seen = [p for p in packets if first <= p.symbol <= last]
        segment_angles, segment_mismatch = compare(chain, results, cpe, env.num_layer, seen, frame)
        angles += segment_angles
        mismatch = mismatch or segment_mismatch

    errors, bits = bit_errors(packets, stream_frame, set(probes))
    turns = rotations(equalizer, packets, stream_frame, probes)
    report(dut, f"faded probe ({len(probes)} probe symbols)", errors, bits, angles, mismatch, turns)
    verdict(errors, angles, mismatch, turns)


@top.top_test
async def faded_lower_antennas_ml(dut):
    """An ML burst (FIT_MODE 2) with the highest antenna at 40 dB SNR and
    the others 40 dB weaker. Every LLR equals the bit-true model, and the
    hard decisions equal the sent bits."""
    env = top.TopEnv(dut, memory=False)
    await env.reset()
    frame = tml.ml_frame(FFT_LOG2, env.num_layer, 1, bursts=1, data_length=6)
    equalizer = tml.EqualizerMonitor(dut, env.num_layer)
    stream, _ = faded_stream(env, [frame])
    stream, packets = await top.run_frames(env, [frame], None, stream=stream)
    stream_frame = stream.frames[0]
    samples = await top.front_end_samples(env, stream)
    shift = await top.frame_start_shift(env, stream, stream_frame)
    assert shift == 0, f"frame start found {shift} samples from the model's"

    errors, count = bit_errors(packets, stream_frame, tml.data_indices(stream_frame))
    chain, results = await tml.bittrue_results(env, stream, stream_frame, samples=samples, window_start=stream_frame.window_start)
    assert len(results) == 6 and count, f"{len(results)} symbols, {count} bits"
    assert not any(getattr(result, "erased", False) for result in results.values()), "ML burst erased"
    angles, mismatch = compare(chain, results, iter(env.cpe), env.num_layer, packets, frame)
    turns = rotations(equalizer, packets, stream_frame, results)
    report(dut, "faded lower antennas ML", errors, count, angles, mismatch, turns)
    verdict(errors, angles, mismatch, turns)


# ----------------------------------------------------------------------------
# pytest entries
# ----------------------------------------------------------------------------
@pytest.mark.parametrize("build", top.BUILDS)
def test_faded_lower_antennas(build):
    top.run_top("faded_lower_antennas", build, FFT_LOG2, module=sys.modules[__name__])


def test_faded_probe():
    top.run_top("faded_probe", "small", FFT_LOG2, module=sys.modules[__name__])


def test_faded_lower_antennas_ml():
    top.run_top("faded_lower_antennas_ml", "small", FFT_LOG2, module=sys.modules[__name__])
