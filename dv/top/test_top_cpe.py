# ============================================================================
# test_top_cpe.py : top-level tests of the CPE choice of sums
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
from model.float_rx import FloatReceiver, cpe_deviation  # noqa: E402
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

# Names of the three choices of sums of the CPE rule
EVERY = "every antenna"
ALONE = "highest alone"
ZERO = "zero"

# The float and reference receivers may form a CPE of the highest antenna
# alone at another beat than the model only where the earlier of the two
# passed P_H^2 >= 2^28 * Q_H by less than this ratio.
PRECISION_SLACK = 1.1

# A symbol whose CPE rests on pilots of known SNR and channel power must be
# turned back within this many standard deviations of that CPE's angle,
# sqrt(s2 / (2 * P_H)) for noise variance s2 per raw estimate and fit
# power P_H.
TURN_SIGMAS = 4

# An ML CPE sums every pilot of every antenna, and the turn left on an ML
# symbol at 40 dB comes from the smoothing error near the allocation edges
# rather than from the noise of its CPE, so it has a fixed bound.
ML_TURN_LIMIT_DEG = 3.0

# A whole 256-QAM symbol turned by more than the angle at which its corner
# points cross a decision boundary is decoded wrong with confident LLRs.
DECISION_ANGLE_256_DEG = float(np.degrees(np.arctan(1 / 15)))

# Two-tap channel of the highest antenna: the second tap and its delay in
# samples. The notch lies 20 dB below the first tap alone.
NOTCH_TAP = 0.9
NOTCH_DELAY = 1
NOTCH_SNR_DB = 30

# Known common phase per data symbol of the 4,096-point case, in degrees
SYMBOL_TURNS_DEG = (3.0, -4.0, 5.0, -2.5, 4.0)
TURNS_SNR_DB = 20

# The turn of a symbol after the design's CPE may differ from that of the
# float receiver, which makes the same choice on the same samples, by the
# fixed-point error of the sums, far below this.
TURN_AGREEMENT_DEG = 0.5

# Fixed turn limit of the faded cases. The few pilots of a CPE of the
# highest antenna alone at 20 or 30 dB cannot meet it at TURN_SIGMAS, so
# only the xfail entries check it.
FIXED_TURN_LIMIT_DEG = 1.0

# Balanced antennas at this SNR, QPSK, LA 4, above the pilot SNR of about
# 7 dB from which the lower antennas pass P_L >= 8 * E_L
LOW_SNR_DB = 8
LOW_SNR_LOOKAHEAD = 4

# Pilot-free odd rows between pilot rows: the faded case at 30 dB on the
# highest antenna, with a known common phase turn per data symbol
PILOT_FREE_SNR_DB = 30
PILOT_FREE_MOD = 3
PILOT_FREE_TURNS_DEG = (3.0, -4.0, 5.0, -2.5, 4.0, -3.0, 2.0, -5.0)

# Latency cases at G = N/32 (guard code 3) against two symbol periods
LATENCY_GUARD = 3
LATENCY_TARGET_PERIODS = 2.0

# Balanced antennas at 10 dB, 256-QAM and LA 4, the first symbol of a
# burst measured for latency
FIRST_SYMBOL_SNR_DB = 10
FIRST_SYMBOL_LOOKAHEAD = 4
FIRST_SYMBOL_COUNT = 6

# Pilot-free odd rows on balanced antennas at 30 dB, one 256-QAM layer over
# five clusters and LA 1
ROW_LATENCY_SNR_DB = 30
ROW_LATENCY_CLUSTERS = 5
ROW_LATENCY_SYMBOLS = 8
ROW_LATENCY_LOOKAHEAD = 1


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


def faded_power(stream):
    """Channel power of the highest antenna of faded_stream against the
    level at which its SNR is set."""
    return float(np.abs(stream.channels[0].gains[-1, 0, 0, 0]) ** 2)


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


def notch_power(frame, sc, notch_sc):
    """Power of shaped_stream's two-tap channel at subcarrier sc against its
    first tap alone."""
    size = frame.fft_size
    turn = 2 * np.pi * (int(bin_of(notch_sc, size)) - int(bin_of(sc, size))) * NOTCH_DELAY / size
    return float(np.abs(1 + NOTCH_TAP * np.exp(1j * (np.pi + turn))) ** 2)


def faded_gains(env, level=0.5):
    gains = np.full(env.num_ant, level * 10 ** (-FADE_DB / 20))
    gains[-1] = level
    return gains


def comb_frame(fft_log2, bursts, mod, lookback=4, lookahead=2, clusters=None):
    """One layer with four pilots in every row of 16-subcarrier clusters
    over three quarters of the band unless clusters is given, bursts back
    to back."""
    size = 1 << fft_log2
    symbols = skip_symbols(1)
    for length in bursts:
        symbols += data_burst(length, mod=(mod, 0))
    symbols += skip_symbols(1)
    return Frame(
        fft_log2=fft_log2,
        guard=1,
        layout=comb_layout(size, clusters or (size * 3 // 4) // 16, 1),
        symbols=symbols,
        num_layer=1,
        lookback=lookback,
        lookahead=lookahead,
    )


def pilot_free_frame(length, mod, lookahead=2, clusters=None):
    """comb_frame of one burst with pattern row 1 free of pilots (P = 2),
    so every odd burst symbol carries data only."""
    frame = comb_frame(FFT_LOG2, (length,), mod, lookahead=lookahead, clusters=clusters)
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


# ----------------------------------------------------------------------------
# Choice of sums
# ----------------------------------------------------------------------------
def choices(results):
    """The bit-true model's choice per data symbol, and for a CPE of the
    highest antenna alone the beat that forms it: {index: (choice, n_H)}."""
    found = {}
    for index, result in sorted(results.items()):
        choice = result.cpe_choice
        if choice.empty_first:
            found[index] = (ZERO, 0)
        elif choice.every_antenna:
            found[index] = (EVERY, None)
        else:
            found[index] = (ALONE, choice.highest_beats)
    return found


def receiver_choices(results):
    """choices of the float or reference receiver of several antennas, from
    its choice flag and its (P_L, E_L, n_L, P_H, Q_H, n_H)."""
    found = {}
    for index, result in sorted(results.items()):
        if result.cpe_power is None:
            found[index] = (ZERO, 0)
        elif result.cpe_every_antenna:
            found[index] = (EVERY, None)
        else:
            found[index] = (ALONE, result.cpe_power[5])
    return found


def precision_margin(model, receiver, index):
    """P_H^2 / (2^28 * Q_H) at the forming beat of whichever of the model and
    a receiver formed a CPE of the highest antenna alone earlier."""
    choice = model[index].cpe_choice
    if choice.highest_beats <= receiver[index].cpe_power[5]:
        return choice.highest_power**2 / max(choice.highest_spread << 28, 1)
    power = receiver[index].cpe_power
    return power[3] ** 2 / max(4096 * power[4], 1e-30)


def check_choices(dut, name, results, expected, receivers):
    """The model's choice of every data symbol is expected(index), and the
    float and reference receivers in receivers make the same one. A CPE of
    the highest antenna alone is formed at the same beat, unless the one
    that formed it earlier passed the precision test by less than
    PRECISION_SLACK, where the rounding of the sums can decide."""
    model = choices(results)
    dut._log.info("%s: CPE choice (and beats of the highest antenna alone) %s", name, model)
    wanted = {index: expected(index) for index in model}
    got = {index: choice for index, (choice, _) in model.items()}
    assert got == wanted, f"model CPE choices {got}, the case needs {wanted}"
    for receiver, found in receivers.items():
        other = receiver_choices({index: found[index] for index in model})
        kinds = {index: choice for index, (choice, _) in other.items()}
        assert kinds == got, f"the {receiver} receiver chooses {other} against the model's {model}"
        for index in model:
            if other[index] == model[index]:
                continue
            margin = precision_margin(results, found, index)
            dut._log.info("%s: symbol %d formed at beat %s by the %s receiver and %s by the model, margin %.3f",
                          name, index, other[index][1], receiver, model[index][1], margin)
            assert margin < PRECISION_SLACK, (
                f"symbol {index}: the {receiver} receiver forms the CPE at beat {other[index][1]} and the model at "
                f"{model[index][1]}, with a precision margin of {margin:.3f}"
            )
    return model


def undecided(results):
    """Symbols whose two candidate sums, of every antenna and of the highest
    antenna alone, give angles within twice the CPE tolerance, so that the
    comparison with the model cannot tell which one the design took."""
    found = []
    for index, result in sorted(results.items()):
        choice = result.cpe_choice
        if choice.empty_first or choice.lower_beats == 0:
            continue
        every = np.arctan2(*choice.every_sums[::-1])
        alone = np.arctan2(*choice.alone_sums[::-1])
        error = (every - alone) * 65536 / (2 * np.pi)
        if abs((error + 32768) % 65536 - 32768) <= 2 * top.CPE_ANGLE_TOLERANCE:
            found.append(index)
    return found


def check_decided(results, firsts):
    """The comparison with the model tells the two candidate sums apart in
    every symbol of firsts and in all but at most one other symbol."""
    close = undecided(results)
    assert not set(close) & set(firsts) and len(close) <= 1, (
        f"both candidate sums within twice the angle tolerance at symbols {close}, first symbols {firsts}"
    )


def highest_pilots(frame, index, count):
    """Subcarriers of the first count pilots of the highest antenna of data
    symbol index, in beat order."""
    layout = frame.layout
    row = frame.burst_symbol_index()[index] % layout.period
    positions = np.flatnonzero(layout.pattern[row, : layout.cluster_size] >= RE_PILOT0)
    scs = [int(layout.cluster_scs(cluster)[position]) for cluster in layout.allocated_clusters() for position in positions]
    return scs[:count]


def turn_limits(frame, results, snr_db, power=lambda sc: 1.0):
    """TURN_SIGMAS standard deviations in degrees of the angle of every CPE
    of the highest antenna alone, from the SNR, the boost and the channel
    power(sc) of that antenna's pilots that the model summed."""
    limits = {}
    for index, result in sorted(results.items()):
        choice = result.cpe_choice
        if choice.empty_first or choice.every_antenna:
            continue
        summed = sum(power(sc) for sc in highest_pilots(frame, index, choice.highest_beats))
        limits[index] = TURN_SIGMAS * float(np.degrees(cpe_deviation(snr_db, frame.layout.boost[0], summed)))
    return limits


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


def report(dut, name, errors, count, angles, mismatch, turns, limits=None):
    dut._log.info("%s: %d bit errors of %d", name, errors, count)
    dut._log.info("%s: turn of the equalized symbols (degrees) %s", name, {k: round(v, 2) for k, v in turns.items()})
    if limits:
        dut._log.info("%s: turn limits (degrees) %s", name, {k: round(v, 2) for k, v in limits.items()})
    if angles:
        dut._log.info("%s: CPE angles off the model (symbol, angle, model X and Y, LSB off): %s", name, angles[:6])
    if mismatch:
        dut._log.info("%s: first packet mismatch (model and design header, LLR index, model, design): %s", name, mismatch)
    top.report_figure(dut, f"{name} bit errors", f"{errors} of {count}")


def past_limits(turns, limits):
    return {k: (round(turns[k], 2), round(limit, 2)) for k, limit in limits.items() if abs(turns[k]) > limit}


def verdict(errors, angles, mismatch, turns, limits):
    turned = past_limits(turns, limits)
    assert not errors and not angles and mismatch is None and not turned, (
        f"{errors} bit errors, {len(angles)} CPE angles off the model (first {angles[:1]}), first LLR mismatch "
        f"{mismatch}, symbols turned past TURN_SIGMAS standard deviations (turn, limit in degrees) {turned}"
    )


# ----------------------------------------------------------------------------
# Faded lower antennas
# ----------------------------------------------------------------------------
@top.top_test
async def faded_lower_antennas(dut):
    """Every antenna active, the highest at 40 dB SNR and the others 40 dB
    weaker. Every CPE leaves the lower antennas out, and the float and
    reference receivers choose alike. Every LLR equals the bit-true model,
    the hard decisions equal the sent bits, and every symbol is turned back
    within TURN_SIGMAS standard deviations of its CPE's angle."""
    env = top.TopEnv(dut, memory=False)
    await env.reset()
    frame = single_pilot_frame(FFT_LOG2, 11, seed=SEED)
    equalizer = tml.EqualizerMonitor(dut, env.num_layer)
    stream, _ = faded_stream(env, [frame])
    packets, samples, stream_frame = await receive(env, frame, stream)

    errors, count = bit_errors(packets, stream_frame)
    window = stream_frame.window_start
    chain = BitTrueChain(frame, env.num_ant, env.frame_shift(frame), noise_floor=env.noise_floor, llr_shift=env.llr_shift)
    results = chain.run(samples, window)
    floating = FloatReceiver(frame, env.num_ant).run(samples, window)
    reference = ReferenceReceiver(frame, env.num_ant, env.frame_shift(frame)).run(samples, window)
    assert len(results) == 11 and count == 11 * 2 * 15 * 6, f"{len(results)} symbols, {count} bits"
    name = "faded lower antennas"
    check_choices(dut, name, results, lambda index: ALONE, {"float": floating, "reference": reference})
    angles, mismatch = compare(chain, results, iter(env.cpe), env.num_layer, packets, frame)
    design_turns = rotations(equalizer, packets, stream_frame, results)
    limits = turn_limits(frame, results, STRONG_SNR_DB, lambda sc: faded_power(stream))
    report(dut, name, errors, count, angles, mismatch, design_turns, limits)
    verdict(errors, angles, mismatch, design_turns, limits)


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
    per run of equal masks on exactly its antennas, and every LLR equals
    it. Every probe symbol leaves the lower antenna out, as the float and
    reference receivers do, carries no bit error and is turned back within
    TURN_SIGMAS standard deviations of its CPE's angle."""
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
    window = stream_frame.window_start
    cpe = iter(env.cpe)
    kept_noise = {}
    angles = []
    mismatch = None
    limits = {}
    name = f"faded probe ({len(probes)} probe symbols)"
    for first, last, mask in edges.mask_segments(mask_of, data[0], data[-1]):
        antennas = [a for a in range(env.num_ant) if mask >> a & 1]
        for symbol in range(first, last + 1):
            start = window[symbol]
            covered = env.fe_seen[antennas, start : start + frame.fft_size]
            assert np.all(covered), f"symbol {symbol}: fe link missed samples of antennas {antennas}"
        chain = BitTrueChain(
            frame,
            len(antennas),
            env.frame_shift(frame),
            noise_floor=env.noise_floor,
            llr_shift=env.llr_shift,
            kept_noise=kept_noise,
        )
        chain.segment_spans = [(first, last)]
        results = chain.run(samples[antennas], window)
        if mask == everyone:
            floating = FloatReceiver(frame, len(antennas)).run(samples[antennas], window, [(first, last)])
            reference = ReferenceReceiver(frame, len(antennas), env.frame_shift(frame))
            reference = reference.run(samples[antennas], window, [(first, last)])
            receivers = {"float": floating, "reference": reference}
            check_choices(dut, name, results, lambda index: ALONE, receivers)
            limits.update(turn_limits(frame, results, STRONG_SNR_DB, lambda sc: faded_power(stream)))
        else:
            check_choices(dut, name, results, lambda index: EVERY, {})
        seen = [p for p in packets if first <= p.symbol <= last]
        segment_angles, segment_mismatch = compare(chain, results, cpe, env.num_layer, seen, frame)
        angles += segment_angles
        mismatch = mismatch or segment_mismatch

    errors, bits = bit_errors(packets, stream_frame, set(probes))
    design_turns = rotations(equalizer, packets, stream_frame, probes)
    report(dut, name, errors, bits, angles, mismatch, design_turns, limits)
    verdict(errors, angles, mismatch, design_turns, limits)


@top.top_test
async def faded_lower_antennas_ml(dut):
    """An ML burst (FIT_MODE 2) with the highest antenna at 40 dB SNR and
    the others 40 dB weaker. Every LLR equals the bit-true model, the hard
    decisions equal the sent bits, and no symbol is turned by more than
    ML_TURN_LIMIT_DEG."""
    env = top.TopEnv(dut, memory=False)
    await env.reset()
    frame = tml.ml_frame(FFT_LOG2, env.num_layer, 1, bursts=1, data_length=6)
    equalizer = tml.EqualizerMonitor(dut, env.num_layer)
    stream, _ = faded_stream(env, [frame])
    packets, samples, stream_frame = await receive(env, frame, stream)

    errors, count = bit_errors(packets, stream_frame, tml.data_indices(stream_frame))
    chain, results = await tml.bittrue_results(env, stream, stream_frame, samples=samples, window_start=stream_frame.window_start)
    assert len(results) == 6 and count, f"{len(results)} symbols, {count} bits"
    assert not any(getattr(result, "erased", False) for result in results.values()), "ML burst erased"
    angles, mismatch = compare(chain, results, iter(env.cpe), env.num_layer, packets, frame)
    design_turns = rotations(equalizer, packets, stream_frame, results)
    limits = {index: ML_TURN_LIMIT_DEG for index in results}
    report(dut, "faded lower antennas ML", errors, count, angles, mismatch, design_turns, limits)
    verdict(errors, angles, mismatch, design_turns, limits)


# ----------------------------------------------------------------------------
# Notched highest antenna
# ----------------------------------------------------------------------------
@top.top_test
async def notched_highest_antenna(dut):
    """The lower antennas 40 dB down and the highest antenna in a two-tap
    channel whose notch, 20 dB below its first tap, lies on the first pilot
    of every row (four pilots per row, 256-QAM at 30 dB). Every CPE leaves
    the lower antennas out and takes the highest antenna's pilots until its
    sum is precise, and the float and reference receivers choose alike.
    Every LLR equals the bit-true model, the hard decisions equal the sent
    bits wherever the float receiver decides them right, and every symbol
    keeps the float receiver's turn and is turned back within TURN_SIGMAS
    standard deviations of its CPE's angle and within the 256-QAM decision
    angle. The precision test bounds that deviation near 1/64 rad, and the
    decision angle is 4.3 times as much."""
    env = top.TopEnv(dut, memory=False)
    await env.reset()
    frame = comb_frame(FFT_LOG2, (6,), 3)
    layout = frame.layout
    first_pilot = int(layout.cluster_scs(layout.allocated_clusters()[0])[np.flatnonzero(layout.pattern[0] >= RE_PILOT0)[0]])
    equalizer = tml.EqualizerMonitor(dut, env.num_layer)
    stream, _ = shaped_stream(env, [frame], NOTCH_SNR_DB, faded_gains(env), notch_sc=first_pilot)
    packets, samples, stream_frame = await receive(env, frame, stream)

    window = stream_frame.window_start
    chain = BitTrueChain(frame, env.num_ant, env.frame_shift(frame), noise_floor=env.noise_floor, llr_shift=env.llr_shift)
    results = chain.run(samples, window)
    floating = FloatReceiver(frame, env.num_ant).run(samples, window)
    reference = ReferenceReceiver(frame, env.num_ant, env.frame_shift(frame)).run(samples, window)
    assert len(results) == 6, f"{len(results)} symbols"
    name = "notched highest antenna"
    check_choices(dut, name, results, lambda index: ALONE, {"float": floating, "reference": reference})
    angles, mismatch = compare(chain, results, iter(env.cpe), env.num_layer, packets, frame)
    wrong, float_wrong, unsure, total = float_checked_errors(packets, stream_frame, floating)
    design_turns = turns(equalizer, packets, stream_frame, results)
    reference_turns = float_turns(floating, stream_frame, results)
    limits = turn_limits(frame, results, NOTCH_SNR_DB, lambda sc: notch_power(frame, sc, first_pilot))
    errors, count = bit_errors(packets, stream_frame)
    report(dut, name, errors, count, angles, mismatch, design_turns, limits)
    top.report_figure(dut, f"{name} float receiver bit errors", f"{float_wrong} of {total}")
    top.report_figure(dut, f"{name} bits wrong where the float receiver is right", f"{wrong} of {total}")
    dut._log.info("%s: float receiver right with less than %d nats on %d bits", name, top.EDGE_LLR, unsure)
    turned = past_limits(design_turns, limits)
    apart = {k: round(design_turns[k] - v, 2) for k, v in reference_turns.items() if abs(design_turns[k] - v) > TURN_AGREEMENT_DEG}
    decided = {k: round(v, 2) for k, v in design_turns.items() if abs(v) > DECISION_ANGLE_256_DEG}
    assert not angles and mismatch is None and not wrong and not turned and not apart and not decided, (
        f"{len(angles)} CPE angles off the model (first {angles[:1]}), first LLR mismatch {mismatch}, {wrong} bits "
        f"wrong where the float receiver is right, symbols turned past TURN_SIGMAS standard deviations {turned}, "
        f"symbols turned more than {TURN_AGREEMENT_DEG} degrees from the float receiver {apart}, symbols turned "
        f"past {DECISION_ANGLE_256_DEG:.2f} degrees {decided}"
    )


# ----------------------------------------------------------------------------
# Faded turns at 4096 points
# ----------------------------------------------------------------------------
async def run_faded_turns(dut):
    """Run the 4,096-point burst of faded_turns_4096 and check it. Returns
    the turns left in the design's equalized symbols."""
    env = top.TopEnv(dut, memory=False)
    await env.reset()
    frame = comb_frame(12, (len(SYMBOL_TURNS_DEG),), 1, lookback=2, lookahead=1)
    equalizer = tml.EqualizerMonitor(dut, env.num_layer)
    stream, sync = shaped_stream(env, [frame], TURNS_SNR_DB, faded_gains(env), turns=SYMBOL_TURNS_DEG)
    budget = top.stream_budget(stream, [frame])
    stream, packets = await top.run_frames(env, [frame], None, stream=stream, budget=budget)
    stream_frame = stream.frames[0]
    samples = await top.front_end_samples(env, stream)
    shift = await top.frame_start_shift(env, stream, stream_frame)
    assert shift == 0, f"frame start found {shift} samples from the model's"

    window = stream_frame.window_start
    chain = BitTrueChain(frame, env.num_ant, env.frame_shift(frame), noise_floor=env.noise_floor, llr_shift=env.llr_shift)
    results = chain.run(samples, window)
    floating = FloatReceiver(frame, env.num_ant).run(samples, window)
    reference = ReferenceReceiver(frame, env.num_ant, env.frame_shift(frame)).run(samples, window)
    assert len(results) == len(SYMBOL_TURNS_DEG), f"{len(results)} symbols"
    name = "faded turns 4096"
    check_choices(dut, name, results, lambda index: ALONE, {"float": floating, "reference": reference})
    angles, mismatch = compare(chain, results, iter(env.cpe), env.num_layer, packets, frame)
    design_turns = turns(equalizer, packets, stream_frame, results)
    reference_turns = float_turns(floating, stream_frame, results)
    limits = turn_limits(frame, results, TURNS_SNR_DB)
    errors, count = bit_errors(packets, stream_frame)
    report(dut, name, errors, count, angles, mismatch, design_turns, limits)
    dut._log.info("%s: float receiver turns (degrees) %s", name, {k: round(v, 2) for k, v in reference_turns.items()})
    dut._log.info("%s: float receiver CPE (degrees) %s", name, {k: round(float(np.degrees(r.cpe)), 2) for k, r in floating.items()})
    apart = {k: round(design_turns[k] - v, 2) for k, v in reference_turns.items() if abs(design_turns[k] - v) > TURN_AGREEMENT_DEG}
    widest = max(abs(design_turns[k] - v) for k, v in reference_turns.items())
    top.report_figure(dut, f"{name} largest turn off the float receiver", f"{widest:.2f} degrees")
    float_turned = past_limits(reference_turns, limits)
    turned = past_limits(design_turns, limits)
    assert not float_turned, f"float receiver turned past TURN_SIGMAS standard deviations (turn, limit) {float_turned}"
    assert not angles and mismatch is None and not apart and not turned, (
        f"{len(angles)} CPE angles off the model (first {angles[:1]}), first LLR mismatch {mismatch}, symbols turned "
        f"more than {TURN_AGREEMENT_DEG} degrees from the float receiver {apart}, symbols turned past TURN_SIGMAS "
        f"standard deviations (turn, limit) {turned}"
    )
    return design_turns


@top.top_test
async def faded_turns_4096(dut):
    """4,096 points with the lower antennas 40 dB down, 20 dB on the highest
    and a known common phase turn of a few degrees per data symbol. Every
    CPE leaves the lower antennas out, and the float and reference
    receivers choose alike. Every LLR equals the bit-true model, every
    equalized symbol keeps the float receiver's turn, and the design and
    the float receiver turn every symbol back within TURN_SIGMAS standard
    deviations of its CPE's angle."""
    await run_faded_turns(dut)


@top.top_test
async def faded_turns_4096_edges(dut):
    """The same burst, checking that the first and last data symbols, whose
    fit windows are cut, are turned back within FIXED_TURN_LIMIT_DEG of the
    sent points."""
    design_turns = await run_faded_turns(dut)
    data = sorted(design_turns)
    edges_left = {k: round(design_turns[k], 2) for k in (data[0], data[-1]) if abs(design_turns[k]) > FIXED_TURN_LIMIT_DEG}
    assert not edges_left, f"edge symbols left turned (degrees) {edges_left}"


# ----------------------------------------------------------------------------
# Balanced antennas at low SNR
# ----------------------------------------------------------------------------
async def low_snr_burst(dut, bursts):
    """Every antenna at the same gain and LOW_SNR_DB, QPSK over the bursts
    given, back to back. Every antenna takes part in every CPE, the first
    of each burst included, the float and reference receivers choose
    alike, and the two candidate sums are far enough apart for the
    comparison to tell them in the first symbol of each burst and in all
    but one other symbol. Every LLR equals the model and every bit the
    float receiver decides right with confidence is right."""
    env = top.TopEnv(dut, memory=False)
    await env.reset()
    frame = comb_frame(FFT_LOG2, bursts, 0, lookahead=LOW_SNR_LOOKAHEAD)
    stream, _ = shaped_stream(env, [frame], LOW_SNR_DB, np.full(env.num_ant, 0.5))
    packets, samples, stream_frame = await receive(env, frame, stream)

    window = stream_frame.window_start
    chain = BitTrueChain(frame, env.num_ant, env.frame_shift(frame), noise_floor=env.noise_floor, llr_shift=env.llr_shift)
    results = chain.run(samples, window)
    floating = FloatReceiver(frame, env.num_ant).run(samples, window)
    reference = ReferenceReceiver(frame, env.num_ant, env.frame_shift(frame)).run(samples, window)
    name = f"low SNR bursts {bursts}"
    assert len(results) == sum(bursts), f"{len(results)} symbols"
    check_choices(dut, name, results, lambda index: EVERY, {"float": floating, "reference": reference})
    check_decided(results, [first for first, _ in frame.bursts()])

    angles, mismatch = compare(chain, results, iter(env.cpe), env.num_layer, packets, frame)
    wrong, float_wrong, unsure, total = float_checked_errors(packets, stream_frame, floating)
    errors, count = bit_errors(packets, stream_frame)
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
    """One burst of six symbols."""
    await low_snr_burst(dut, (6,))


@top.top_test
async def low_snr_new_burst(dut):
    """Two bursts of five symbols back to back, so that the first symbol of
    the second burst follows a burst end."""
    await low_snr_burst(dut, (5, 5))


@top.top_test
async def low_snr_mask_change(dut):
    """One burst of eight symbols on balanced antennas at LOW_SNR_DB, with
    the highest antenna powered down in the middle of symbol 4. The model
    runs per run of equal masks on exactly their antennas. Every antenna of
    each mask takes part in every CPE, as in the float and reference
    receivers, and every LLR equals the model."""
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
    window = stream_frame.window_start
    cpe = iter(env.cpe)
    kept_noise = {}
    angles = []
    mismatch = None
    for first, last, mask in segments:
        antennas = [a for a in range(env.num_ant) if mask >> a & 1]
        for symbol in range(first, last + 1):
            start = window[symbol]
            covered = env.fe_seen[antennas, start : start + frame.fft_size]
            assert np.all(covered), f"symbol {symbol}: fe link missed samples of antennas {antennas}"
        chain = BitTrueChain(
            frame,
            len(antennas),
            env.frame_shift(frame),
            noise_floor=env.noise_floor,
            llr_shift=env.llr_shift,
            kept_noise=kept_noise,
        )
        chain.segment_spans = [(first, last)]
        results = chain.run(samples[antennas], window)
        floating = FloatReceiver(frame, len(antennas)).run(samples[antennas], window, [(first, last)])
        reference = ReferenceReceiver(frame, len(antennas), env.frame_shift(frame))
        reference = reference.run(samples[antennas], window, [(first, last)])
        name = f"low SNR mask change, mask {mask:#x}"
        check_choices(dut, name, results, lambda index: EVERY, {"float": floating, "reference": reference})
        check_decided(results, [first])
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


# ----------------------------------------------------------------------------
# Pilot-free rows
# ----------------------------------------------------------------------------
async def run_pilot_free(dut):
    """Run the pilot-free row case and check it. Returns the turns left in
    the design's equalized symbols and the symbols that follow a pilot-free
    row."""
    env = top.TopEnv(dut, memory=False)
    await env.reset()
    frame = pilot_free_frame(len(PILOT_FREE_TURNS_DEG), PILOT_FREE_MOD)
    equalizer = tml.EqualizerMonitor(dut, env.num_layer)
    stream, _ = shaped_stream(env, [frame], PILOT_FREE_SNR_DB, faded_gains(env), turns=PILOT_FREE_TURNS_DEG)
    packets, samples, stream_frame = await receive(env, frame, stream)

    window = stream_frame.window_start
    chain = BitTrueChain(frame, env.num_ant, env.frame_shift(frame), noise_floor=env.noise_floor, llr_shift=env.llr_shift)
    results = chain.run(samples, window)
    floating = FloatReceiver(frame, env.num_ant).run(samples, window)
    reference = ReferenceReceiver(frame, env.num_ant, env.frame_shift(frame)).run(samples, window)
    assert len(results) == len(PILOT_FREE_TURNS_DEG), f"{len(results)} symbols"
    rows = frame.burst_symbol_index()
    data = sorted(results)
    piloted = [index for index in data if rows[index] % 2 == 0]
    after = [index for index in piloted if rows[index] > 0]
    pilot_free = [index for index in data if rows[index] % 2]
    name = "pilot-free rows faded"
    receivers = {"float": floating, "reference": reference}
    check_choices(dut, name, results, lambda index: ZERO if rows[index] % 2 else ALONE, receivers)

    angles, mismatch = compare(chain, results, iter(env.cpe), env.num_layer, packets, frame)
    design_turns = turns(equalizer, packets, stream_frame, results)
    reference_turns = float_turns(floating, stream_frame, results)
    limits = turn_limits(frame, results, PILOT_FREE_SNR_DB)
    design_evm = evm_db(equalizer, packets, stream_frame, piloted)
    wrong, float_wrong, unsure, total = float_checked_errors(packets, stream_frame, {i: floating[i] for i in piloted})
    errors, count = bit_errors(packets, stream_frame, set(piloted))
    report(dut, name, errors, count, angles, mismatch, design_turns, limits)
    dut._log.info("%s: float receiver turns (degrees) %s", name, {k: round(v, 2) for k, v in reference_turns.items()})
    top.report_figure(
        dut,
        f"{name} symbols with pilots, EVM (dB)",
        " ".join(f"{index}:{value:.1f}" for index, value in design_evm.items()),
    )
    top.report_figure(dut, f"{name} bits wrong where the float receiver is right", f"{wrong} of {total}")
    top.report_figure(
        dut,
        f"{name} turn left on the pilot-free rows (degrees)",
        " ".join(f"{index}:{design_turns[index]:.2f}" for index in pilot_free),
    )
    dut._log.info("%s: float receiver %d wrong and %d below %d nats of %d", name, float_wrong, unsure, top.EDGE_LLR, total)
    turned = past_limits(design_turns, limits)
    apart = {k: round(design_turns[k] - reference_turns[k], 2) for k in piloted}
    apart = {k: v for k, v in apart.items() if abs(v) > TURN_AGREEMENT_DEG}
    assert not turned and not apart and not wrong, (
        f"symbols with pilots turned past TURN_SIGMAS standard deviations (turn, limit) {turned}, more than "
        f"{TURN_AGREEMENT_DEG} degrees from the float receiver {apart}, {wrong} bits wrong where the float receiver "
        "is right"
    )
    assert not angles and mismatch is None, (
        f"{len(angles)} CPE angles off the model (first {angles[:1]}), first LLR mismatch {mismatch}"
    )
    return design_turns, after


@top.top_test
async def pilot_free_rows_faded(dut):
    """One burst of eight 256-QAM symbols whose odd rows carry no pilot, the
    lower antennas 40 dB down, 30 dB on the highest and a known common phase
    turn per data symbol. Every symbol with pilots leaves the lower antennas
    out, every pilot-free row has a zero CPE, and the float and reference
    receivers choose alike. Every LLR equals the bit-true model. Every
    symbol with pilots keeps the float receiver's turn, is turned back
    within TURN_SIGMAS standard deviations of its CPE's angle and has no
    bit wrong where the float receiver decides it right with confidence."""
    await run_pilot_free(dut)


@top.top_test
async def pilot_free_rows_faded_fixed_limit(dut):
    """The pilot-free row case, checking that every symbol after a
    pilot-free row is turned back within FIXED_TURN_LIMIT_DEG of the sent
    points."""
    design_turns, after = await run_pilot_free(dut)
    turned = {k: round(design_turns[k], 2) for k in after if abs(design_turns[k]) > FIXED_TURN_LIMIT_DEG}
    assert not turned, f"symbols after a pilot-free row turned more than {FIXED_TURN_LIMIT_DEG} degrees {turned}"


# ----------------------------------------------------------------------------
# Latency
# ----------------------------------------------------------------------------
def report_latency(dut, env, packets, stream, name):
    """Latency of every data symbol in symbol periods, reported, and the
    worst of them with its text."""
    frame = stream.frames[0].frame
    figures = top.latency_figures(env, packets, stream)
    period = 4 * frame.symbol_length
    values = [(symbol, periods) for _, symbol, periods, _ in figures]
    first = values[0]
    text = (
        f"first symbol {first[1]:.3f} symbol periods ({first[1] * period:.0f} clocks of {period}), "
        "every symbol " + " ".join(f"{symbol}:{periods:.3f}" for symbol, periods in values)
    )
    top.report_figure(dut, name, text)
    return max(periods for _, periods in values), text


async def run_latency_frame(dut, env, frame, lookahead, snr_db, label, expected, name):
    """Run one frame of balanced antennas at snr_db with skip symbols for its
    lookahead, check every LLR against the bit-true model and the choice of
    CPE sums against expected, and assert the latency target."""
    frame.guard = LATENCY_GUARD
    frame.symbols += skip_symbols(lookahead)
    stream, _ = shaped_stream(env, [frame], snr_db, np.full(env.num_ant, 0.5))
    stream, packets = await top.run_frames(env, [frame], None, stream=stream, budget=top.stream_budget(stream, [frame]))
    assert await top.no_drop_events(env) == {}
    chains = await top.check_frames_against_bittrue(env, packets, stream)
    check_choices(dut, label, chains[0][1], expected, {})
    worst, text = report_latency(dut, env, packets, stream, name)
    assert worst <= LATENCY_TARGET_PERIODS, f"latency above {LATENCY_TARGET_PERIODS} symbol periods: {text}"


@top.top_test
async def late_first_symbol_latency(dut):
    """One burst of 256-QAM symbols on balanced antennas at
    FIRST_SYMBOL_SNR_DB, G = N/32 and LA 4. Every antenna takes part in
    every CPE, the first of the burst included. Every LLR equals the
    bit-true model, and the last LLR of every symbol n leaves within two
    symbol periods after the last sample of symbol period n + LA, as
    test_top_latency counts it."""
    env = top.TopEnv(dut, memory=False)
    await env.reset()
    frame = comb_frame(FFT_LOG2, (FIRST_SYMBOL_COUNT,), 3, lookahead=FIRST_SYMBOL_LOOKAHEAD)
    name = "latency of a low-SNR first symbol at 128 points, G = N/32, LA 4"
    await run_latency_frame(dut, env, frame, FIRST_SYMBOL_LOOKAHEAD, FIRST_SYMBOL_SNR_DB, "low-SNR first symbol",
                            lambda index: EVERY, name)


@top.top_test
async def pilot_free_rows_latency(dut):
    """One burst of one-layer 256-QAM symbols at 128 points and G = N/32
    whose odd rows carry no pilot, on five clusters of balanced antennas at
    30 dB with LA 1. Every symbol with pilots takes every antenna and every
    pilot-free row has a zero CPE, formed at its first beat. Every LLR
    equals the bit-true model, and the last LLR of every symbol n leaves
    within two symbol periods after the last sample of symbol period
    n + LA, as test_top_latency counts it."""
    env = top.TopEnv(dut, memory=False)
    await env.reset()
    frame = pilot_free_frame(ROW_LATENCY_SYMBOLS, 3, lookahead=ROW_LATENCY_LOOKAHEAD, clusters=ROW_LATENCY_CLUSTERS)
    rows = frame.burst_symbol_index()
    name = f"latency with pilot-free rows at 128 points, G = N/32, {ROW_LATENCY_CLUSTERS} clusters, LA 1"
    await run_latency_frame(dut, env, frame, ROW_LATENCY_LOOKAHEAD, ROW_LATENCY_SNR_DB, "pilot-free rows",
                            lambda index: ZERO if rows[index] % 2 else EVERY, name)


# ----------------------------------------------------------------------------
# pytest entries
# ----------------------------------------------------------------------------
# The fixed limits of these entries lie below TURN_SIGMAS standard deviations
# of the angle of a CPE of the highest antenna alone, so the rule does not
# guarantee them, whatever the design does.
FIXED_LIMIT_MISS = (
    "known issue of the CPE rule: a CPE of the highest antenna alone rests on the few pilots that pass its "
    "precision test, whose angle has a standard deviation of about 0.5 degrees for four pilots at 30 dB and "
    "0.8 to 1.5 degrees for fifteen to four pilots at 20 dB, so a fixed limit of one degree lies within about two "
    "standard deviations"
)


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


@pytest.mark.xfail(strict=False, reason=FIXED_LIMIT_MISS)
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


@pytest.mark.xfail(strict=False, reason=FIXED_LIMIT_MISS)
@pytest.mark.parametrize("build", top.BUILDS)
def test_pilot_free_rows_faded_fixed_limit(build):
    top.run_top("pilot_free_rows_faded_fixed_limit", build, FFT_LOG2, module=sys.modules[__name__])


def test_late_first_symbol_latency():
    top.run_top("late_first_symbol_latency", "large", FFT_LOG2, module=sys.modules[__name__])


def test_pilot_free_rows_latency():
    top.run_top("pilot_free_rows_latency", "large", FFT_LOG2, module=sys.modules[__name__])
