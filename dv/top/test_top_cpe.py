# ============================================================================
# test_top_cpe.py : top-level tests of the early and late CPE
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
from model.float_rx import FloatReceiver  # noqa: E402
from model.frame import (  # noqa: E402
    KIND_DATA,
    MOD_BITS,
    RE_DATA,
    RE_PILOT0,
    Frame,
    comb_layout,
    data_burst,
    single_pilot_frame,
    skip_symbols,
)
from model.tx import bin_of, qam_map  # noqa: E402
from ref.ref_rx import ReferenceReceiver  # noqa: E402

SEED = top.SEED
FFT_LOG2 = 7
STRONG_SNR_DB = 40
FADE_DB = 40
PROBE_INTERVAL = 3
PROBE_PERIOD = 4

# The channel is static and the NCO takes up the offset, so a symbol on
# the eq_llr link turned by more than this from the sent points has a bad CPE.
ROTATION_LIMIT_DEG = 3.0

# A whole 256-QAM symbol turned by more than the angle at which its corner
# points cross a decision boundary is decoded wrong with confident LLRs.
DECISION_ANGLE_256_DEG = float(np.degrees(np.arctan(1 / 15)))

# Two-tap channel of the highest antenna: the second tap and its delay in
# samples. The notch lies 20 dB below the first tap alone.
NOTCH_TAP = 0.9
NOTCH_DELAY = 1

# Known common phase per data symbol of the 4,096-point case, in degrees
SYMBOL_TURNS_DEG = (3.0, -4.0, 5.0, -2.5, 4.0)

# The turn of a symbol after the design's CPE may differ from that of the
# float receiver's by the angle noise of a late CPE at 20 dB, far below this.
TURN_AGREEMENT_DEG = 0.5
TURN_LIMIT_DEG = 1.0

# At this SNR the lower antennas' fit power fails the first test of the
# early rule in every symbol, also at a burst start, where the fit window
# is cut to LA + 1 symbols and its residual is smaller.
LOW_SNR_DB = 8
LOW_SNR_LOOKAHEAD = 4

# Pilot-free odd rows between pilot rows: the faded case at 30 dB on the
# highest antenna, with a known common phase turn per data symbol
PILOT_FREE_SNR_DB = 30
PILOT_FREE_MOD = 3
PILOT_FREE_TURNS_DEG = (3.0, -4.0, 5.0, -2.5, 4.0, -3.0, 2.0, -5.0)

# Balanced antennas at this SNR fail the first test at a burst's first
# symbol with LA 4, so that CPE is late. The frame runs at G = N/32.
LATE_FIRST_SNR_DB = 10
LATE_FIRST_LOOKAHEAD = 4
LATE_FIRST_GUARD = 3
LATE_FIRST_SYMBOLS = 6
LATENCY_TARGET_PERIODS = 2.0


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


def shaped_stream(env, frames, snr_db, gains, notch_sc=None, turns=None, seed=SEED):
    """A static flat stream with every antenna's gain set to gains, noise at
    snr_db below the strongest of them on every antenna, and optionally a two-tap
    channel on the highest antenna whose notch lies on subcarrier notch_sc,
    and a common phase turn in degrees per data symbol of the first frame."""
    stream, sync = top.make_stream(env, frames, [ChannelConfig(profile="flat", static=True, seed=seed)])
    flat = stream.channels[0].gains[:, 0, 0, 0]
    received = stream.received * (np.asarray(gains) / np.abs(flat))[:, None]

    # phase turns, prefix included
    if turns is not None:
        stream_frame = stream.frames[0]
        frame = stream_frame.frame
        data = [i for i, s in enumerate(frame.symbols) if s.kind == KIND_DATA]
        for index, degrees in zip(data, turns):
            start = stream_frame.offset + int(stream_frame.signal.symbol_start[index])
            received[:, start : start + frame.symbol_length] *= np.exp(1j * np.radians(degrees))

    # notch on the highest antenna
    if notch_sc is not None:
        size = frames[0].fft_size
        phase = np.pi + 2 * np.pi * int(bin_of(notch_sc, size)) * NOTCH_DELAY / size
        highest = received[-1]
        delayed = np.concatenate([np.zeros(NOTCH_DELAY, dtype=complex), highest[:-NOTCH_DELAY]])
        received[-1] = highest + NOTCH_TAP * np.exp(1j * phase) * delayed

    rng = np.random.default_rng(seed)
    sigma = stream.gain * np.max(np.abs(gains)) * np.sqrt(10 ** (-snr_db / 10) / 2)
    shape = received.shape
    noisy = received + sigma * (rng.standard_normal(shape) + 1j * rng.standard_normal(shape))
    stream.received = np.clip(np.round(noisy.real), -32768, 32767) + 1j * np.clip(np.round(noisy.imag), -32768, 32767)
    return stream, sync


def faded_gains(env, level=0.5):
    gains = np.full(env.num_ant, level * 10 ** (-FADE_DB / 20))
    gains[-1] = level
    return gains


def comb_frame(fft_log2, bursts, mod, lookback=4, lookahead=2):
    """One layer with four pilots in every row of 16-subcarrier clusters
    over three quarters of the band, bursts back to back."""
    size = 1 << fft_log2
    symbols = skip_symbols(1)
    for length in bursts:
        symbols += data_burst(length, mod=(mod, 0))
    symbols += skip_symbols(1)
    return Frame(
        fft_log2=fft_log2,
        guard=1,
        layout=comb_layout(size, (size * 3 // 4) // 16, 1),
        symbols=symbols,
        num_layer=1,
        lookback=lookback,
        lookahead=lookahead,
    )


def pilot_free_frame(length, mod):
    """comb_frame of one burst with pattern row 1 free of pilots (P = 2),
    so every odd burst symbol carries data only."""
    frame = comb_frame(FFT_LOG2, (length,), mod)
    layout = frame.layout
    layout.period = 2
    layout.pattern = np.vstack([layout.pattern, np.full((1, layout.cluster_size), RE_DATA, dtype=np.int64)])
    return frame


async def receive(env, frame, stream):
    """Run one frame through the design and return its packets, fe samples
    and stream frame, with the frame start where the model puts it."""
    stream, packets = await top.run_frames(env, [frame], None, stream=stream)
    stream_frame = stream.frames[0]
    samples = await top.front_end_samples(env, stream)
    shift = await top.frame_start_shift(env, stream, stream_frame)
    assert shift == 0, f"frame start found {shift} samples from the model's"
    return packets, samples, stream_frame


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


def layer0_points(equalizer, packets, stream_frame, index, mod_bits=None):
    """Equalized layer-0 symbols of data symbol index on the eq_llr link and
    the sent points, of the symbol's own modulation unless mod_bits is given."""
    count = packets[0].frame_count
    beats = equalizer.symbols.get((count, index), [])
    design = np.array([complex(*layers[0][0]) / 4096 for _, layers, _ in beats])
    if mod_bits is None:
        mod_bits = MOD_BITS[stream_frame.frame.symbols[index].mod[0]]
    sent = qam_map(stream_frame.signal.bits[index][0], mod_bits)
    assert len(design) == len(sent), f"symbol {index}: {len(design)} equalizer beats for {len(sent)} REs"
    return design, sent


def rotations(equalizer, packets, stream_frame, symbols):
    """Mean turn in degrees of the equalized symbols on the eq_llr link
    against the sent QPSK points, per data symbol of layer 0."""
    found = {}
    for index in sorted(symbols):
        design, sent = layer0_points(equalizer, packets, stream_frame, index, mod_bits=2)
        found[index] = float(np.degrees(np.angle(np.vdot(sent, design))))
    return found


def turns(equalizer, packets, stream_frame, symbols):
    """Mean turn in degrees of the equalized layer-0 symbols on the eq_llr
    link against the sent points of any modulation, per data symbol."""
    found = {}
    for index in sorted(symbols):
        design, sent = layer0_points(equalizer, packets, stream_frame, index)
        found[index] = float(np.degrees(np.angle(np.vdot(sent, design))))
    return found


def float_turns(floating, stream_frame, symbols):
    frame = stream_frame.frame
    found = {}
    for index in sorted(symbols):
        sent = qam_map(stream_frame.signal.bits[index][0], MOD_BITS[frame.symbols[index].mod[0]])
        found[index] = float(np.degrees(np.angle(np.vdot(sent, floating[index].symbols[:, 0]))))
    return found


def evm_db(equalizer, packets, stream_frame, symbols):
    """EVM in dB of the equalized layer-0 symbols on the eq_llr link against
    the sent points, per data symbol."""
    found = {}
    for index in sorted(symbols):
        design, sent = layer0_points(equalizer, packets, stream_frame, index)
        found[index] = float(10 * np.log10(np.mean(np.abs(design - sent) ** 2)))
    return found


def float_checked_errors(packets, stream_frame, floating):
    """Hard decisions against the sent bits where the float receiver on the
    same samples decides right with at least top.EDGE_LLR. Returns the bits
    wrong there, the float receiver's own wrong bits, the bits it decides
    right with less than top.EDGE_LLR, and the bits compared."""
    frame = stream_frame.frame
    rows = frame.burst_symbol_index()
    wrong = 0
    float_wrong = 0
    unsure = 0
    total = 0
    for packet in packets:
        if packet.symbol not in floating or packet.layer >= frame.num_layer:
            continue
        res = top.packet_data_res(frame.layout, rows[packet.symbol] % frame.layout.period, packet.cluster)
        sent = stream_frame.signal.bits[packet.symbol][packet.layer][res].reshape(-1)
        soft = floating[packet.symbol].llr[packet.layer][res].reshape(-1)
        right = (soft < 0).astype(int) == sent
        sure = right & (np.abs(soft) >= top.EDGE_LLR)
        hard = (np.array(packet.llrs) < 0).astype(int)
        wrong += int(np.sum((hard != sent) & sure))
        float_wrong += int(np.sum(~right))
        unsure += int(np.sum(right & ~sure))
        total += sent.size
    return wrong, float_wrong, unsure, total


def decisions(results):
    return {index: result.cpe_decision.early for index, result in sorted(results.items())}


def undecided(results):
    """Symbols that the comparison with the model cannot check for their
    choice: a late CPE whose early and late sums give angles within twice
    the CPE tolerance of each other, or the first symbol of a run of early
    CPEs after a late one when every symbol of the run is so close."""
    close = set()
    for index, result in results.items():
        early = np.arctan2(*result.cpe_decision.early_sums[::-1])
        late = np.arctan2(*result.cpe_decision.late_sums[::-1])
        error = (early - late) * 65536 / (2 * np.pi)
        if abs((error + 32768) % 65536 - 32768) <= 2 * top.CPE_ANGLE_TOLERANCE:
            close.add(index)
    found = []
    run = None
    for index, result in sorted(results.items()):
        if result.cpe_decision.early:
            if run is not None:
                run.append(index)
            continue
        if run and all(symbol in close for symbol in run):
            found.append(run[0])
        if index in close:
            found.append(index)
        run = []
    if run and all(symbol in close for symbol in run):
        found.append(run[0])
    return found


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


@top.top_test
async def notched_highest_antenna(dut):
    """The lower antennas 40 dB down and the highest antenna in a two-tap
    channel whose notch, 20 dB below its first tap, lies on the first pilot
    of every row (four pilots per row, 256-QAM at 30 dB). Every CPE is late,
    every LLR equals the bit-true model, the hard decisions equal the sent
    bits wherever the float receiver decides them right, and no symbol is
    turned past the 256-QAM decision angle."""
    env = top.TopEnv(dut, memory=False)
    await env.reset()
    frame = comb_frame(FFT_LOG2, (6,), 3)
    layout = frame.layout
    first_pilot = int(layout.cluster_scs(layout.allocated_clusters()[0])[np.flatnonzero(layout.pattern[0] >= RE_PILOT0)[0]])
    equalizer = tml.EqualizerMonitor(dut, env.num_layer)
    stream, _ = shaped_stream(env, [frame], 30, faded_gains(env), notch_sc=first_pilot)
    packets, samples, stream_frame = await receive(env, frame, stream)

    chain = BitTrueChain(frame, env.num_ant, env.frame_shift(frame), noise_floor=env.noise_floor, llr_shift=env.llr_shift)
    results = chain.run(samples, stream_frame.window_start)
    floating = FloatReceiver(frame, env.num_ant).run(samples, stream_frame.window_start)
    assert len(results) == 6, f"{len(results)} symbols"
    assert not any(decisions(results).values()), f"model CPE decisions (True is early) {decisions(results)}"
    assert not any(result.cpe_early for result in floating.values()), "the float receiver chose an early CPE"
    angles, mismatch = compare(chain, results, iter(env.cpe), env.num_layer, packets, frame)
    wrong, float_wrong, unsure, total = float_checked_errors(packets, stream_frame, floating)
    design_turns = turns(equalizer, packets, stream_frame, results)
    errors, count = bit_errors(packets, stream_frame)
    report(dut, "notched highest antenna", errors, count, angles, mismatch, design_turns)
    top.report_figure(dut, "notched highest antenna float receiver bit errors", f"{float_wrong} of {total}")
    top.report_figure(dut, "notched highest antenna bits wrong where the float receiver is right", f"{wrong} of {total}")
    dut._log.info("notched highest antenna: float receiver right with less than %d nats on %d bits", top.EDGE_LLR, unsure)
    turned = {k: round(v, 2) for k, v in design_turns.items() if abs(v) > DECISION_ANGLE_256_DEG}
    assert not angles and mismatch is None and not wrong and not turned, (
        f"{len(angles)} CPE angles off the model (first {angles[:1]}), first LLR mismatch {mismatch}, {wrong} bits "
        f"wrong where the float receiver is right, symbols turned past {DECISION_ANGLE_256_DEG:.2f} degrees {turned}"
    )


async def run_faded_turns(dut):
    """Run the 4,096-point burst of faded_turns_4096 and return the model's
    late symbols and the turns left in the design's equalized symbols."""
    env = top.TopEnv(dut, memory=False)
    await env.reset()
    frame = comb_frame(12, (len(SYMBOL_TURNS_DEG),), 1, lookback=2, lookahead=1)
    equalizer = tml.EqualizerMonitor(dut, env.num_layer)
    stream, sync = shaped_stream(env, [frame], 20, faded_gains(env), turns=SYMBOL_TURNS_DEG)
    budget = top.stream_budget(stream, [frame])
    stream, packets = await top.run_frames(env, [frame], None, stream=stream, budget=budget)
    stream_frame = stream.frames[0]
    samples = await top.front_end_samples(env, stream)
    shift = await top.frame_start_shift(env, stream, stream_frame)
    assert shift == 0, f"frame start found {shift} samples from the model's"

    chain = BitTrueChain(frame, env.num_ant, env.frame_shift(frame), noise_floor=env.noise_floor, llr_shift=env.llr_shift)
    results = chain.run(samples, stream_frame.window_start)
    floating = FloatReceiver(frame, env.num_ant).run(samples, stream_frame.window_start)
    assert len(results) == len(SYMBOL_TURNS_DEG), f"{len(results)} symbols"
    model = decisions(results)
    dut._log.info("faded turns 4096: CPE decisions (True is early) %s", model)
    late = [index for index, early in model.items() if not early]
    assert late == sorted(results)[1:], f"model CPE decisions {model}, the case needs every symbol late but the first"
    assert [floating[i].cpe_early for i in sorted(results)] == list(model.values()), "the float receiver decides otherwise"
    angles, mismatch = compare(chain, results, iter(env.cpe), env.num_layer, packets, frame)
    design_turns = turns(equalizer, packets, stream_frame, results)
    reference_turns = float_turns(floating, stream_frame, results)
    errors, count = bit_errors(packets, stream_frame)
    report(dut, "faded turns 4096", errors, count, angles, mismatch, design_turns)
    dut._log.info("faded turns 4096: float receiver turns (degrees) %s", {k: round(v, 2) for k, v in reference_turns.items()})
    dut._log.info("faded turns 4096: float receiver CPE (degrees) %s", {k: round(float(np.degrees(r.cpe)), 2) for k, r in floating.items()})
    apart = {k: round(design_turns[k] - v, 2) for k, v in reference_turns.items() if abs(design_turns[k] - v) > TURN_AGREEMENT_DEG}
    widest = max(abs(design_turns[k] - v) for k, v in reference_turns.items())
    top.report_figure(dut, "faded turns 4096 largest turn off the float receiver", f"{widest:.2f} degrees")
    assert all(abs(reference_turns[i]) <= TURN_LIMIT_DEG for i in late), f"float receiver turns {reference_turns}"
    assert not angles and mismatch is None and not apart, (
        f"{len(angles)} CPE angles off the model (first {angles[:1]}), first LLR mismatch {mismatch}, symbols turned "
        f"more than {TURN_AGREEMENT_DEG} degrees from the float receiver {apart}"
    )
    return late, design_turns


@top.top_test
async def faded_turns_4096(dut):
    """4,096 points with the lower antennas 40 dB down, 20 dB on the highest
    and a known common phase turn of a few degrees per data symbol. The
    first symbol's window holds two terms, so its fits pass through its own
    pilots and its CPE is early. Every other CPE is late, the last one
    through the bound P_L >= 64 * E_L of its cut window. Every LLR equals the
    bit-true model, the float receiver makes the same choices, every
    equalized symbol keeps the float receiver's turn, and the symbols with a
    late CPE are turned back onto the sent points."""
    await run_faded_turns(dut)


@top.top_test
async def faded_turns_4096_edges(dut):
    """The same burst, checking that the first and last data symbols, whose
    fit windows are cut, are turned back onto the sent points as well."""
    _, design_turns = await run_faded_turns(dut)
    data = sorted(design_turns)
    edges_left = {k: round(design_turns[k], 2) for k in (data[0], data[-1]) if abs(design_turns[k]) > TURN_LIMIT_DEG}
    assert not edges_left, f"edge symbols left turned (degrees) {edges_left}"


async def low_snr_burst(dut, bursts, expected):
    """Every antenna at the same gain and LOW_SNR_DB, QPSK over the bursts
    given, back to back. The model's CPE decisions are those of expected
    (True for early), the float and reference receivers decide alike, every
    LLR equals the model and every bit the float receiver decides right
    with confidence is right."""
    env = top.TopEnv(dut, memory=False)
    await env.reset()
    frame = comb_frame(FFT_LOG2, bursts, 0, lookahead=LOW_SNR_LOOKAHEAD)
    stream, _ = shaped_stream(env, [frame], LOW_SNR_DB, np.full(env.num_ant, 0.5))
    packets, samples, stream_frame = await receive(env, frame, stream)

    chain = BitTrueChain(frame, env.num_ant, env.frame_shift(frame), noise_floor=env.noise_floor, llr_shift=env.llr_shift)
    results = chain.run(samples, stream_frame.window_start)
    floating = FloatReceiver(frame, env.num_ant).run(samples, stream_frame.window_start)
    reference = ReferenceReceiver(frame, env.num_ant, env.frame_shift(frame)).run(samples, stream_frame.window_start)
    data = sorted(results)
    model = decisions(results)
    dut._log.info("CPE decisions (True is early): model %s", model)
    assert list(model.values()) == expected, f"model CPE decisions {model}, the case needs {expected}"
    assert [floating[i].cpe_early for i in data] == expected, "the float receiver decides otherwise"
    assert [reference[i].cpe_early for i in data] == expected, "the reference receiver decides otherwise"
    assert not undecided(results), f"early and late CPE within the angle tolerance at symbols {undecided(results)}"

    angles, mismatch = compare(chain, results, iter(env.cpe), env.num_layer, packets, frame)
    wrong, float_wrong, unsure, total = float_checked_errors(packets, stream_frame, floating)
    errors, count = bit_errors(packets, stream_frame)
    name = f"low SNR bursts {bursts}"
    top.report_figure(dut, f"{name} bit errors", f"{errors} of {count}")
    dut._log.info("%s: float receiver %d wrong and %d below %d nats of %d", name, float_wrong, unsure, top.EDGE_LLR, total)
    if angles:
        dut._log.info("%s: CPE angles off the model (symbol, angle, model X and Y, LSB off): %s", name, angles[:6])
    if mismatch:
        dut._log.info("%s: first packet mismatch (model and design header, LLR index, model, design): %s", name, mismatch)
    assert not angles and mismatch is None and not wrong, (
        f"{len(angles)} CPE angles off the model (first {angles[:1]}), first LLR mismatch {mismatch}, {wrong} bits "
        "wrong where the float receiver is right"
    )


@top.top_test
async def low_snr_one_burst(dut):
    """One burst of six symbols: the first CPE is late, and S keeps the
    others early."""
    await low_snr_burst(dut, (6,), [False] + [True] * 5)


@top.top_test
async def low_snr_new_burst(dut):
    """Two bursts of five symbols back to back: BURST_START breaks S, so the
    first CPE of each burst is late."""
    await low_snr_burst(dut, (5, 5), [False] + [True] * 4 + [False] + [True] * 4)


@top.top_test
async def low_snr_mask_change(dut):
    """One burst of eight symbols on balanced antennas at LOW_SNR_DB, with
    the highest antenna powered down in the middle of symbol 4. The first
    symbol of each ANT_MASK has no S, so its CPE is late, and the others are
    early. The model runs per run of equal masks on exactly their antennas
    and carries its S state across them. Every LLR equals it, and the float
    receiver decides alike."""
    env = top.TopEnv(dut, memory=False)
    await env.reset()
    everyone = (1 << env.num_ant) - 1
    fewer = everyone >> 1
    frame = comb_frame(FFT_LOG2, (8,), 0, lookahead=LOW_SNR_LOOKAHEAD)
    stream, sync = shaped_stream(env, [frame], LOW_SNR_DB, np.full(env.num_ant, 0.5))
    stream_frame = stream.frames[0]
    masks = edges.MaskMonitor(dut)
    await top.start_acquisition(env, stream, sync)
    env.stream = stream
    env.feed(stream.received)
    cocotb.start_soon(edges.write_at_symbol(env, stream, stream_frame, 4, fewer))
    watchdog = cocotb.start_soon(env.watchdog(4 * stream.received.shape[1] * 3 + 200000))
    packets = await env.collect(top.data_symbol_count(frame), top.modulation_lookup([frame]))
    watchdog.cancel()
    await env.feeding_done()
    await ClockCycles(dut.clk, 200)

    count = packets[0].frame_count
    data = [i for i, s in enumerate(frame.symbols) if s.kind == KIND_DATA]
    mask_of = {symbol: masks.fields[(count, symbol)][0] for symbol in data}
    dut._log.info("ANT_MASK per symbol %s", {s: hex(m) for s, m in mask_of.items()})
    segments = edges.mask_segments(mask_of, data[0], data[-1])
    assert [mask for _, _, mask in segments] == [everyone, fewer], f"masks {mask_of}"
    assert all(last > first for first, last, _ in segments), f"a mask held for one symbol only {segments}"

    samples = env.fe_samples
    cpe = iter(env.cpe)
    kept_noise = {}
    cpe_state = {}
    angles = []
    mismatch = None
    for first, last, mask in segments:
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
            ant_mask=mask,
            cpe_state=cpe_state,
        )
        chain.segment_spans = [(first, last)]
        results = chain.run(samples[antennas], stream_frame.window_start)
        floating = FloatReceiver(frame, len(antennas)).run(samples[antennas], stream_frame.window_start, [(first, last)])
        model = decisions(results)
        dut._log.info("CPE decisions (True is early) for mask %#x: model %s", mask, model)
        expected = [False] + [True] * (last - first)
        assert list(model.values()) == expected, f"model CPE decisions {model}, the case needs {expected}"
        assert [floating[i].cpe_early for i in sorted(results)] == expected, "the float receiver decides otherwise"
        assert not undecided(results), f"early and late CPE within the angle tolerance at symbols {undecided(results)}"
        seen = [p for p in packets if first <= p.symbol <= last]
        segment_angles, segment_mismatch = compare(chain, results, cpe, env.num_layer, seen, frame)
        angles += segment_angles
        mismatch = mismatch or segment_mismatch

    errors, bits = bit_errors(packets, stream_frame)
    top.report_figure(dut, "low SNR mask change bit errors", f"{errors} of {bits}")
    if angles:
        dut._log.info("CPE angles off the model (symbol, angle, model X and Y, LSB off): %s", angles[:6])
    if mismatch:
        dut._log.info("first packet mismatch (model and design header, LLR index, model, design): %s", mismatch)
    assert not angles and mismatch is None, (
        f"{len(angles)} CPE angles off the model (first {angles[:1]}), first LLR mismatch {mismatch}"
    )


@top.top_test
async def pilot_free_rows_faded(dut):
    """One burst of eight 256-QAM symbols whose odd rows carry no pilot, the
    lower antennas 40 dB down, 30 dB on the highest and a known common phase
    turn per data symbol. Every symbol after a pilot-free row fails the
    first test, so its CPE must be late through P_L' and P_H' of the row
    before the pilot-free one. Every LLR equals the bit-true model and the
    float receiver makes the same choices. Independently of the model, every
    symbol after a pilot-free row is turned back within TURN_LIMIT_DEG of the
    sent points and within TURN_AGREEMENT_DEG of the float receiver, and has
    no bit wrong where the float receiver decides it right with confidence."""
    env = top.TopEnv(dut, memory=False)
    await env.reset()
    frame = pilot_free_frame(len(PILOT_FREE_TURNS_DEG), PILOT_FREE_MOD)
    equalizer = tml.EqualizerMonitor(dut, env.num_layer)
    stream, _ = shaped_stream(env, [frame], PILOT_FREE_SNR_DB, faded_gains(env), turns=PILOT_FREE_TURNS_DEG)
    packets, samples, stream_frame = await receive(env, frame, stream)

    chain = BitTrueChain(frame, env.num_ant, env.frame_shift(frame), noise_floor=env.noise_floor, llr_shift=env.llr_shift)
    results = chain.run(samples, stream_frame.window_start)
    floating = FloatReceiver(frame, env.num_ant).run(samples, stream_frame.window_start)
    assert len(results) == len(PILOT_FREE_TURNS_DEG), f"{len(results)} symbols"
    rows = frame.burst_symbol_index()
    data = sorted(results)
    after = [index for index in data if rows[index] % 2 == 0 and rows[index] > 0]
    pilot_free = [index for index in data if rows[index] % 2]
    model = decisions(results)
    dut._log.info("pilot-free rows: CPE decisions (True is early) %s", model)
    for index in after:
        decision = results[index].cpe_decision
        assert decision.lower_count and not decision.power_test and not decision.early, (
            f"symbol {index} after a pilot-free row: the case needs a late CPE that fails the first test, "
            f"model decisions {model}"
        )
    assert all(model[index] and results[index].cpe_sums == (0, 0) for index in pilot_free), f"model decisions {model}"
    assert [floating[i].cpe_early for i in data] == list(model.values()), "the float receiver decides otherwise"

    angles, mismatch = compare(chain, results, iter(env.cpe), env.num_layer, packets, frame)
    design_turns = turns(equalizer, packets, stream_frame, results)
    reference_turns = float_turns(floating, stream_frame, results)
    design_evm = evm_db(equalizer, packets, stream_frame, after)
    wrong, float_wrong, unsure, total = float_checked_errors(packets, stream_frame, {i: floating[i] for i in after})
    errors, count = bit_errors(packets, stream_frame, set(after))
    name = "pilot-free rows faded"
    report(dut, name, errors, count, angles, mismatch, design_turns)
    dut._log.info("%s: float receiver turns (degrees) %s", name, {k: round(v, 2) for k, v in reference_turns.items()})
    top.report_figure(
        dut,
        f"{name} symbols after a pilot-free row, EVM (dB)",
        " ".join(f"{index}:{value:.1f}" for index, value in design_evm.items()),
    )
    top.report_figure(dut, f"{name} bits wrong where the float receiver is right", f"{wrong} of {total}")
    top.report_figure(
        dut,
        f"{name} turn left on the pilot-free rows (degrees)",
        " ".join(f"{index}:{design_turns[index]:.2f}" for index in pilot_free),
    )
    dut._log.info("%s: float receiver %d wrong and %d below %d nats of %d", name, float_wrong, unsure, top.EDGE_LLR, total)
    turned = {k: round(design_turns[k], 2) for k in after if abs(design_turns[k]) > TURN_LIMIT_DEG}
    offsets = {k: design_turns[k] - reference_turns[k] for k in after}
    apart = {k: round(v, 2) for k, v in offsets.items() if abs(v) > TURN_AGREEMENT_DEG}
    assert not turned and not apart and not wrong, (
        f"symbols after a pilot-free row turned more than {TURN_LIMIT_DEG} degrees {turned}, more than "
        f"{TURN_AGREEMENT_DEG} degrees from the float receiver {apart}, {wrong} bits wrong where the float receiver "
        "is right"
    )
    assert not angles and mismatch is None, (
        f"{len(angles)} CPE angles off the model (first {angles[:1]}), first LLR mismatch {mismatch}"
    )


@top.top_test
async def late_first_symbol_latency(dut):
    """One burst of 256-QAM symbols on balanced antennas at LATE_FIRST_SNR_DB,
    G = N/32 and LA 4. The first symbol's CPE fails the first test and has
    no S, so it is late and waits for the highest antenna's whole fit, and
    S keeps the others early. Every LLR equals the bit-true model, and the
    last LLR of every symbol n leaves within two symbol periods after the
    last sample of symbol period n + LA, as test_top_latency counts it."""
    env = top.TopEnv(dut, memory=False)
    await env.reset()
    frame = comb_frame(FFT_LOG2, (LATE_FIRST_SYMBOLS,), 3, lookahead=LATE_FIRST_LOOKAHEAD)
    frame.guard = LATE_FIRST_GUARD
    frame.symbols += skip_symbols(LATE_FIRST_LOOKAHEAD)
    stream, _ = shaped_stream(env, [frame], LATE_FIRST_SNR_DB, np.full(env.num_ant, 0.5))
    stream, packets = await top.run_frames(env, [frame], None, stream=stream, budget=top.stream_budget(stream, [frame]))
    assert await top.no_drop_events(env) == {}
    chains = await top.check_frames_against_bittrue(env, packets, stream)
    results = chains[0][1]
    model = decisions(results)
    dut._log.info("late first symbol: CPE decisions (True is early) %s", model)
    expected = [False] + [True] * (LATE_FIRST_SYMBOLS - 1)
    assert list(model.values()) == expected, f"model CPE decisions {model}, the case needs {expected}"

    figures = top.latency_figures(env, packets, stream)
    period = 4 * frame.symbol_length
    values = [(symbol, periods) for _, symbol, periods, _ in figures]
    first = values[0]
    text = (
        f"first symbol (late CPE) {first[1]:.3f} symbol periods ({first[1] * period:.0f} clocks of {period}), "
        "every symbol " + " ".join(f"{periods:.3f}" for _, periods in values)
    )
    top.report_figure(dut, "latency of a late first CPE at 128 points, G = N/32, LA 4", text)
    worst = max(periods for _, periods in values)
    assert worst <= LATENCY_TARGET_PERIODS, f"latency above {LATENCY_TARGET_PERIODS} symbol periods: {text}"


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


@pytest.mark.parametrize("build", top.BUILDS)
def test_notched_highest_antenna(build):
    top.run_top("notched_highest_antenna", build, FFT_LOG2, module=sys.modules[__name__])


def test_faded_turns_4096():
    top.run_top("faded_turns_4096", "large", 12, module=sys.modules[__name__])


def test_faded_turns_4096_edges():
    top.run_top("faded_turns_4096_edges", "large", 12, module=sys.modules[__name__])


def test_low_snr_one_burst():
    top.run_top("low_snr_one_burst", "large", FFT_LOG2, module=sys.modules[__name__])


def test_low_snr_new_burst():
    top.run_top("low_snr_new_burst", "large", FFT_LOG2, module=sys.modules[__name__])


def test_low_snr_mask_change():
    top.run_top("low_snr_mask_change", "large", FFT_LOG2, module=sys.modules[__name__])


@pytest.mark.parametrize("build", top.BUILDS)
def test_pilot_free_rows_faded(build):
    top.run_top("pilot_free_rows_faded", build, FFT_LOG2, module=sys.modules[__name__])


def test_late_first_symbol_latency():
    top.run_top("late_first_symbol_latency", "large", FFT_LOG2, module=sys.modules[__name__])
