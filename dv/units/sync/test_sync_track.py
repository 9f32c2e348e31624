# ============================================================================
# test_sync_track.py : mrx_sync tracking against the NumPy model
# ============================================================================

import os
import sys
from pathlib import Path

import numpy as np
import pytest

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "lib"))

import model_sync  # noqa: E402
import test_sync as base  # noqa: E402

# ----------------------------------------------------------------------------
# Frames and tracking settings
# ----------------------------------------------------------------------------
N              = base.N
G              = base.G
SYMBOL         = base.SYMBOL
FFT_LOG2       = base.FFT_LOG2
GUARD          = base.GUARD
SEQ_LEN        = 128
DATA_SYMBOLS   = 5
FRAME_SYMBOLS  = 1 + DATA_SYMBOLS
FRAME_LENGTH   = FRAME_SYMBOLS * SYMBOL
FRAME_OFFSET   = FRAME_LENGTH - G - SEQ_LEN + 1
TRACKED_OFFSET = -(G + SEQ_LEN - 1)
LEAD_SYMBOLS   = 3
CP_HALF        = 8
XC_HALF        = 16
STEP_LIMIT     = 3
FREQ_P         = 15
FREQ_I         = 1
TRACK_LOST     = 2
SNR_DB         = 20.0
EVT_SYNC_LOST  = 9
STATE_START    = 1
STATE_CP       = 2
STATE_FRAMING  = 8
# Clocks a correlator pipeline may stay open after its last beat (10.2.9)
CP_TAIL        = 48
XC_TAIL        = 160


def gain_word():
    return FREQ_P | (FREQ_I << 4) | (STEP_LIMIT << 8)


def track_settings(lost=TRACK_LOST, xc_half=XC_HALF):
    return {"cp_half": CP_HALF, "xc_half": xc_half, "gain": gain_word(), "lost": lost}


def frame_offset(seq_len):
    return FRAME_OFFSET


def tracked_offset(guard_size):
    """FRAME_OFFSET of a continued frame, whose own sequence follows its prefix."""
    return -(guard_size + SEQ_LEN - 1)


# ----------------------------------------------------------------------------
# Stimulus: frames whose symbol timing drifts and whose offset moves
# ----------------------------------------------------------------------------
def drift_plan(frames, late_frames, early_frames, every):
    """Prefix change per symbol: +1 in late_frames, -1 in early_frames, every few symbols."""
    plan = []
    for frame in range(frames):
        for symbol in range(FRAME_SYMBOLS):
            index = frame * FRAME_SYMBOLS + symbol
            delta = 0
            if index % every == every - 1:
                if frame in late_frames:
                    delta = 1
                elif frame in early_frames:
                    delta = -1
            plan.append(delta)
    return plan


def make_stream(seed, num_ant, frames, deltas, cfo, cfo_step, step_frame, sequence_frames, numerology=None):
    """Samples, body starts of every frame symbol, and the quantized sequence.

    deltas[j] lengthens (+1) or shortens (-1) the prefix of frame symbol j.
    The carrier offset moves by cfo_step subcarriers from frame step_frame on,
    with a continuous phase. Frames outside sequence_frames carry a data
    symbol instead of the preamble. numerology(frame) gives FFT_LOG2 and
    GUARD of a frame, and a smaller frame uses the start of the preamble body.
    """
    numerology = numerology or (lambda frame: (FFT_LOG2, GUARD))
    rng = np.random.default_rng(seed)
    preamble = model_sync.ofdm_symbol(rng, N, G)[G:]
    scale = 7.0 / np.max(np.abs(np.concatenate([preamble.real, preamble.imag])))
    seq_i, seq_q = model_sync.quantize_sequence(preamble, SEQ_LEN, scale)
    parts = [model_sync.ofdm_symbol(rng, N, G) for _ in range(LEAD_SYMBOLS)]
    position = LEAD_SYMBOLS * SYMBOL
    bodies = []
    frame_starts = []
    for frame in range(frames):
        fft_log2, guard = numerology(frame)
        n = 1 << fft_log2
        g = model_sync.guard_length(fft_log2, guard)
        for symbol in range(FRAME_SYMBOLS):
            delta = deltas[frame * FRAME_SYMBOLS + symbol]
            if symbol == 0 and frame in sequence_frames:
                body = preamble[:n]
            else:
                body = model_sync.ofdm_symbol(rng, n, g)[g:]
            prefix = g + delta
            parts.append(np.concatenate([body[-prefix:], body]))
            if symbol == 0:
                frame_starts.append(position + delta)
            bodies.append(position + prefix)
            position += prefix + n
    signal = np.concatenate(parts)
    k = np.arange(len(signal))
    step_at = LEAD_SYMBOLS * SYMBOL + step_frame * FRAME_LENGTH
    frequency = np.where(k < step_at, cfo, cfo + cfo_step) / N
    phase = np.cumsum(frequency) - frequency[0]
    noise_power = 10 ** (-SNR_DB / 10)
    streams = []
    for _ in range(num_ant):
        gain = np.exp(2j * np.pi * rng.uniform())
        noise = (rng.standard_normal(len(signal)) + 1j * rng.standard_normal(len(signal))) * np.sqrt(noise_power / 2)
        streams.append(base.AMPLITUDE * (signal * np.exp(2j * np.pi * phase) * gain + noise))
    return streams, bodies, frame_starts, seq_i, seq_q


# ----------------------------------------------------------------------------
# Harness: stands in for mrx_fe, mrx_ctl and mrx_cp
# ----------------------------------------------------------------------------
class TrackHarness(base.Harness):
    """Records steps, NCO words, SYNC_LOST, tracking status and gate cycles."""

    def __init__(self, dut, seq_len):
        super().__init__(dut, seq_len)
        self.steps = []
        self.nco_track = []
        self.lost = []
        self.searches = []
        self.symbol_starts = []
        self.xc_reports = []
        self.cp_gate = []
        self.xc_gate = []
        self.index = 0
        self.framing_hold = None
        self.framing_on = True
        self.stop_index = None
        self.continued_offset = TRACKED_OFFSET
        self.cp_peaks = []
        self.index_actions = {}

    def set_search(self, bank=0):
        super().set_search(bank)
        self.dut.srch_frame_offset.value = FRAME_OFFSET & 0xFFFF
        self.dut.act_num_symbols.value = FRAME_SYMBOLS

    async def framer(self):
        """Raises cp_framing a few clocks after a start, as mrx_cp does for an accepted frame."""
        while True:
            await RisingEdge(self.dut.clk)
            if self.framing_hold is not None and self.cycle >= self.framing_hold:
                self.dut.cp_framing.value = 1
                self.framing_hold = None
                # Firmware commits the continued frames, whose sequence follows their own start
                if self.continued_offset is not None:
                    self.dut.srch_frame_offset.value = self.continued_offset & 0xFFFF

    async def monitor(self):
        dut = self.dut
        cocotb.start_soon(self.framer())
        count = None
        symbol = None
        xc_count = None
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.cycle += 1
            if int(dut.rst_n.value) == 0:
                continue
            status = base.status_words(dut)
            word = lambda index: status >> (32 * index) & 0xFFFFFFFF  # noqa: E731
            if int(dut.sync_nco_valid.value):
                self.freq = int(dut.sync_nco_delta.value)
                self.nco.append((len(self.driven[0]), self.freq))
                if word(10) >> 25 & 1:
                    self.nco_track.append(self.freq)
            if int(dut.sync_start_valid.value):
                self.starts.append(int(dut.sync_start_index.value))
                self.cp_peaks.append(word(1))
                if self.framing_on:
                    self.framing_hold = self.cycle + 4
            if int(dut.events.value) >> base.EVT_SYNC_FOUND & 1:
                self.found_events += 1
            if int(dut.events.value) >> EVT_SYNC_LOST & 1:
                self.lost.append((self.cycle, word(13) >> 16))
            if int(dut.sync_step_valid.value):
                value = int(dut.sync_step.value)
                self.steps.append(1 if value == 1 else -1)
            gates = int(dut.gate_en.value)
            if gates & 1:
                self.cp_gate.append(self.index)
            if gates & 2:
                self.xc_gate.append(self.index)
            searches = word(10) & 0xFFFF
            if count is not None and searches != count:
                error = base.to_signed(word(9), 16)
                accumulator = base.to_signed(word(9) >> 16, 16)
                angle = base.to_signed(word(2) >> 16, 16)
                accepted = bool(word(10) >> 24 & 1)
                self.searches.append((error, accumulator, angle, accepted))
            count = searches
            start = word(12)
            if word(10) >> 25 & 1 and start != symbol:
                self.symbol_starts.append(start)
            symbol = start if word(10) >> 25 & 1 else None
            xc = word(13) >> 16
            if xc_count is not None and xc != xc_count:
                self.xc_reports.append((base.to_signed(word(13), 16), word(10) >> 16 & 0xFF))
            xc_count = xc

    async def drive(self, streams, first_index=0, gap_rng=None):
        dut = self.dut
        count = min(len(s) for s in streams)
        for k in range(count):
            self.index = first_index + k
            rotation = np.exp(-2j * np.pi * self.phase / 2**32)
            if self.index == self.stop_index:
                dut.cp_framing.value = 0
            action = self.index_actions.pop(self.index, None)
            if action is not None:
                action()
            for ant in range(self.num_ant):
                value = streams[ant][k] * rotation
                sample = complex(
                    int(np.clip(np.round(value.real), -32768, 32767)),
                    int(np.clip(np.round(value.imag), -32768, 32767)),
                )
                self.driven[ant].append(sample)
                dut.fe_valid.value = 1
                dut.fe_ant.value = ant
                dut.fe_index.value = self.index & 0xFFFFFFFF
                dut.fe_data.value = (int(sample.real) & 0xFFFF) | ((int(sample.imag) & 0xFFFF) << 16)
                await RisingEdge(dut.clk)
            self.phase = (self.phase + self.freq) % 2**32
        dut.fe_valid.value = 0


# ----------------------------------------------------------------------------
# Model replay of the tracker on the driven samples
# ----------------------------------------------------------------------------
class Replay:
    """Symbol copy, windows, searches and loops of the tracker, from the datasheet."""

    def __init__(self, harness, start, correction):
        self.harness = harness
        self.num_ant = harness.num_ant
        self.start = start
        self.loops = model_sync.TrackLoops(correction, STEP_LIMIT, FREQ_P, FREQ_I)

    def run(self, searches, numerology=None):
        """Replays the searches the design reported and returns what the model expects.

        numerology(j) gives FFT_LOG2 and GUARD of tracked symbol j.
        """
        numerology = numerology or (lambda j: (FFT_LOG2, GUARD))
        shift = base.metric_shift(self.num_ant)
        symbol_starts = [self.start]
        pending = 0
        steps = []
        words = []
        records = []
        for j, (error, accumulator, angle, accepted) in enumerate(searches):
            start = symbol_starts[j]
            fft_log2, guard = numerology(j)
            model = model_sync.cp_track_search(
                self.harness.driven, start, fft_log2, guard, CP_HALF, base.CP_SHIFT, shift, base.CP_THRESHOLD
            )
            step, word = self.loops.update(accepted, error, angle, fft_log2)
            records.append((j, start, model, error, accumulator, angle, accepted, step, self.loops.accumulator))
            if step:
                steps.append(step)
            if word is not None:
                words.append(word)
            length = (1 << fft_log2) + model_sync.guard_length(fft_log2, guard)
            symbol_starts.append(start + length + pending)
            pending = step
        return symbol_starts, steps, words, records


def check_searches(records):
    """Every reported search against the model of 10.2.5 and 10.2.8."""
    problems = []
    for j, start, model, error, accumulator, angle, accepted, step, model_accumulator in records:
        tie = model["peak_magnitude"] - model["runner_up"] <= 4
        if error != model["peak_error"] and not tie:
            problems.append(f"search {j} at {start}: error {error}, model {model['peak_error']}")
        magnitude = max(model["peak_magnitude"], 1.0)
        limit = 2 + 2 * 65536 / (2 * np.pi * magnitude) + 1
        if not tie and accepted and abs(base.to_signed(int(angle - model["angle"]), 16)) > limit:
            problems.append(f"search {j}: angle {angle}, model {model['angle']:.1f}")
        if accepted != model["accepted"] and not tie:
            problems.append(f"search {j}: accepted {accepted}, model {model['accepted']}")
        if accumulator != model_accumulator:
            problems.append(f"search {j}: accumulator {accumulator}, model {model_accumulator}")
    return problems


async def acquire_and_track(dut, seed, frames, deltas, cfo, cfo_step, step_frame, sequence_frames, lost=TRACK_LOST,
                            numerology=None, xc_half=XC_HALF):
    harness = await base.start(dut, SEQ_LEN, harness_class=TrackHarness)
    streams, bodies, frame_starts, seq_i, seq_q = make_stream(
        seed, harness.num_ant, frames, deltas, cfo, cfo_step, step_frame, sequence_frames, numerology
    )
    await harness.load_sequence(0, seq_i, seq_q)
    harness.set_cfg(enable=1, track=track_settings(lost, xc_half))
    await ClockCycles(dut.clk, 8)
    return harness, streams, bodies, frame_starts, seq_i, seq_q


def xc_expectations(harness, symbol_starts, first_frame_symbol, frames, seq_i, seq_q, xc_half=XC_HALF,
                    numerology=None, offsets=None):
    """Model XC search of the start of every tracked frame after the first, from the model's symbol starts."""
    numerology = numerology or (lambda frame: (FFT_LOG2, GUARD))
    offsets = offsets or (lambda frame: tracked_offset(model_sync.guard_length(*numerology(frame))))
    results = []
    length = len(harness.driven[0])
    for frame in range(1, frames):
        position = first_frame_symbol + frame * FRAME_SYMBOLS
        if position >= len(symbol_starts):
            break
        start = symbol_starts[position]
        expected, first, last = model_sync.xc_track_window(start, SEQ_LEN, offsets(frame), xc_half)
        if last >= length:
            break
        samples = [stream[first : last + 1] for stream in harness.driven]
        xc = model_sync.xc_search(samples, seq_i, seq_q, SEQ_LEN, base.XC_SHIFT, last + 1 - first, base.XC_THRESHOLD)
        results.append((xc["found"], first + xc["peak_offset"] - expected, first, last))
    return results


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
@cocotb.test()
async def track_drift_and_offset(dut):
    """Continued frames whose timing drifts late, then early, while the carrier offset moves.

    The steps, NCO words, symbol starts, per-search errors and XC results must
    match the model replay, the symbol starts must stay within two samples of
    the true prefix, and the correction must end at the true offset.
    """
    seed = int(os.environ.get("MRX_SEED", "1")) + 50
    frames = 12
    await base.bench(dut, 600000)
    deltas = drift_plan(frames, late_frames=range(2, 5), early_frames=range(6, 11), every=6)
    cfo, cfo_step = 0.3, 0.05
    harness, streams, bodies, frame_starts, seq_i, seq_q = await acquire_and_track(
        dut, seed, frames, deltas, cfo, cfo_step, 4, range(frames)
    )
    await harness.drive(streams)
    await ClockCycles(dut.clk, 400)
    harness.monitor_task.cancel()

    assert len(harness.starts) == 1, f"{len(harness.starts)} frame starts"
    start = harness.starts[0]
    assert start in frame_starts, f"start {start} is no frame start"
    first_frame = frame_starts.index(start)
    correction = harness.nco[2][1]
    replay = Replay(harness, start, correction)
    symbol_starts, steps, words, records = replay.run(harness.searches)

    problems = check_searches(records)
    assert not problems, "; ".join(problems[:8])
    assert harness.steps == steps, f"steps {harness.steps}, model {steps}"
    assert harness.nco_track == words, "NCO words differ from the model replay"
    count = len(harness.symbol_starts)
    assert harness.symbol_starts == symbol_starts[:count], "symbol starts differ from the model"

    # Timing follows the drift in both directions
    assert 1 in harness.steps and -1 in harness.steps, f"steps {harness.steps}"
    offsets = []
    for j, start_j in enumerate(symbol_starts[: len(harness.searches)]):
        truth = bodies[first_frame * FRAME_SYMBOLS + j] - G
        offsets.append(start_j - truth)
    assert max(abs(o) for o in offsets) <= 2, f"symbol start against the truth: {offsets}"
    net = sum(deltas[first_frame * FRAME_SYMBOLS : first_frame * FRAME_SYMBOLS + len(harness.searches)])
    assert abs(sum(harness.steps) - net) <= 2, f"net step {sum(harness.steps)} against drift {net}"

    # The frequency loop pulls the NCO to the moved offset
    final = base.to_signed(harness.nco[-1][1], 32) / 2**32 * N
    assert abs(final - (cfo + cfo_step)) < 0.02, f"correction {final:.4f} against {cfo + cfo_step}"

    # XC searches per frame
    expected = xc_expectations(harness, symbol_starts, 0, frames - first_frame, seq_i, seq_q)
    reports = harness.xc_reports
    assert len(reports) >= len(expected) - 1 and reports, f"{len(reports)} XC searches for {len(expected)} frames"
    for index, (error, missed) in enumerate(reports):
        found, model_error, _, _ = expected[index]
        assert found and missed == 0, f"frame {index} missed"
        assert error == model_error, f"frame {index}: XC error {error}, model {model_error}"
    assert not harness.lost
    dut._log.info(
        f"steps {harness.steps}, offsets {min(offsets)}..{max(offsets)}, final offset {final:.4f}"
    )


@cocotb.test()
async def gates_follow_windows(dut):
    """Correlator gates open only in their windows, and the enabled cycles match the window lengths."""
    seed = int(os.environ.get("MRX_SEED", "1")) + 60
    frames = 6
    await base.bench(dut, 400000)
    deltas = [0] * (frames * FRAME_SYMBOLS)
    harness, streams, bodies, frame_starts, seq_i, seq_q = await acquire_and_track(
        dut, seed, frames, deltas, 0.1, 0.0, 0, range(frames)
    )
    await harness.drive(streams)
    await ClockCycles(dut.clk, 400)
    harness.monitor_task.cancel()
    start = harness.starts[0]
    replay = Replay(harness, start, harness.nco[2][1])
    symbol_starts, _, _, _ = replay.run(harness.searches)
    tracked = symbol_starts[: len(harness.searches)]
    assert len(tracked) >= 3 * FRAME_SYMBOLS

    # Periods the CP autocorrelator takes
    periods = set()
    for start_j in tracked:
        for low, high in model_sync.cp_track_windows(start_j, FFT_LOG2, GUARD, CP_HALF):
            periods.update(range(low, high))
    cp_cycles = [index for index in harness.cp_gate if index >= tracked[0] - CP_HALF]
    taken = len(periods) * harness.num_ant
    # The next symbol's prefix window may be taken before the drive ends
    spare = 2 * (G + 2 * CP_HALF) * harness.num_ant
    assert taken <= len(cp_cycles) <= taken + CP_TAIL * len(tracked) + spare, (
        f"{len(cp_cycles)} CP gate cycles for {taken} window beats"
    )
    tail = CP_TAIL // harness.num_ant + 2
    for start_j in tracked:
        quiet = range(start_j + G + CP_HALF + tail, start_j + N - CP_HALF - 2)
        inside = [index for index in cp_cycles if index in quiet]
        assert not inside, f"CP gate open at {inside[:4]} outside the windows of symbol {start_j}"

    # XC windows of the tracked frames
    expected = xc_expectations(harness, symbol_starts, 0, frames, seq_i, seq_q)
    searched = expected[: len(harness.xc_reports)]
    assert searched, "no tracked XC search"
    windows = set()
    for _, _, first, last in searched:
        windows.update(range(first, last + 1))
    xc_cycles = [index for index in harness.xc_gate if index >= tracked[0]]
    beats = len(windows) * harness.num_ant
    # One more frame's window may be taken before the drive ends
    spare = (2 * XC_HALF + 256) * harness.num_ant
    assert beats <= len(xc_cycles) <= beats + XC_TAIL * len(searched) + spare, (
        f"{len(xc_cycles)} XC gate cycles for {beats} window beats"
    )
    for index, (_, _, first, last) in enumerate(searched):
        frame_start = first - G + XC_HALF
        quiet = range(last + XC_TAIL // harness.num_ant + 2, frame_start + FRAME_LENGTH - SYMBOL)
        inside = [i for i in xc_cycles if i in quiet]
        assert not inside, f"XC gate open at {inside[:4]} between the windows of frames {index} and {index + 1}"

    # Acquisition: the XC gate stays closed over the gap between the CP search and the XC window
    cp = model_sync.cp_search(harness.driven, 0, FFT_LOG2, GUARD, base.CP_SHIFT, base.metric_shift(harness.num_ant),
                              base.CP_WINDOW, base.CP_THRESHOLD)
    gap = range(cp["done_offset"] + CP_TAIL // harness.num_ant + 4, cp["done_offset"] + base.XC_START - 2)
    inside = [i for i in harness.xc_gate if i in gap]
    assert not inside, f"XC gate open at {inside[:4]} before the acquisition window"
    dut._log.info(f"CP gate {len(cp_cycles)} cycles for {taken} beats, XC gate {len(xc_cycles)} for {beats}")


@cocotb.test()
async def sync_lost_and_restart(dut):
    """Frames without the sequence raise SYNC_LOST after TRACK_LOST of them.

    Framing continues after the first SYNC_LOST, as with LOST_CONTINUE set, so
    a second one follows after TRACK_LOST more frames. Framing then stops and
    acquisition must start again.
    """
    seed = int(os.environ.get("MRX_SEED", "1")) + 70
    frames = 10
    await base.bench(dut, 500000)
    deltas = [0] * (frames * FRAME_SYMBOLS)
    present = range(0, 4)
    harness, streams, bodies, frame_starts, seq_i, seq_q = await acquire_and_track(
        dut, seed, frames, deltas, 0.2, 0.0, 0, present
    )
    await harness.drive(streams)
    await ClockCycles(dut.clk, 400)
    start = harness.starts[0]
    first_frame = frame_starts.index(start)
    replay = Replay(harness, start, harness.nco[2][1])
    symbol_starts, _, _, _ = replay.run(harness.searches)
    expected = xc_expectations(harness, symbol_starts, 0, frames - first_frame, seq_i, seq_q)
    reports = harness.xc_reports

    # The model decides which frames are missed, and the count of SYNC_LOST follows from it
    run = 0
    lost_after = []
    for index, (found, _, _, _) in enumerate(expected[: len(reports)]):
        if found:
            run = 0
        else:
            run += 1
            if run == TRACK_LOST:
                lost_after.append(index + 1)
                run = 0
    assert len(lost_after) >= 2, f"stimulus gives {len(lost_after)} SYNC_LOST, the test needs two"
    assert [count for _, count in harness.lost] == lost_after, (
        f"SYNC_LOST after XC searches {[c for _, c in harness.lost]}, model {lost_after}"
    )
    status = base.status_words(dut)
    assert status & 0xF == STATE_FRAMING, "framing was expected to go on after SYNC_LOST"

    # Framing stops, and acquisition restarts
    attempts = status >> 16 & 0xFFFF
    harness.framing_on = False
    dut.cp_framing.value = 0
    await ClockCycles(dut.clk, 8)
    status = base.status_words(dut)
    assert status & 0xF in (STATE_START, STATE_CP), f"state {status & 0xF} after framing stopped"
    assert status >> 16 & 0xFFFF == attempts + 1, "no new acquisition attempt"
    assert not (status >> (10 * 32 + 25) & 1), "tracking still active"
    harness.monitor_task.cancel()


@cocotb.test()
async def frame_end_then_reacquire(dut):
    """Framing ends at a frame boundary while the CP search of the last symbol is open.

    Acquisition starts at once, and the search still in the pipeline must not
    leak into it: the new CP peak must match the model of an acquisition that
    begins after the frame end, and the new start must be a true frame start.
    """
    seed = int(os.environ.get("MRX_SEED", "1")) + 80
    frames = 8
    await base.bench(dut, 500000)
    deltas = [0] * (frames * FRAME_SYMBOLS)
    harness, streams, bodies, frame_starts, seq_i, seq_q = await acquire_and_track(
        dut, seed, frames, deltas, 0.15, 0.0, 0, range(frames)
    )
    harness.framing_on = True
    first_start = None

    async def arm_stop():
        nonlocal first_start
        while not harness.starts:
            await RisingEdge(dut.clk)
        first_start = harness.starts[0]
        harness.stop_index = first_start + 2 * FRAME_LENGTH
        # Firmware returns to the acquisition FRAME_OFFSET once framing stops
        harness.index_actions[harness.stop_index] = lambda: setattr(
            dut.srch_frame_offset, "value", FRAME_OFFSET & 0xFFFF
        )
        harness.continued_offset = None

    cocotb.start_soon(arm_stop())
    await harness.drive(streams)
    await ClockCycles(dut.clk, 400)
    harness.monitor_task.cancel()
    assert len(harness.starts) >= 2, f"{len(harness.starts)} frame starts"
    second = harness.starts[1]
    assert second in frame_starts and second > harness.stop_index, f"start {second} after the stop"

    # The acquisition began on the first used beat after the frame end
    shift = base.metric_shift(harness.num_ant)
    matches = []
    for begin in range(harness.stop_index, harness.stop_index + 4):
        samples = [stream[begin:] for stream in harness.driven]
        cp = model_sync.cp_search(samples, 0, FFT_LOG2, GUARD, base.CP_SHIFT, shift, base.CP_WINDOW,
                                  base.CP_THRESHOLD)
        matches.append(begin + cp["peak_offset"])
    assert harness.cp_peaks[1] in matches, f"CP peak {harness.cp_peaks[1]}, model {matches}"


@cocotb.test()
async def size_change_between_frames(dut):
    """Continued frames change from 256 to 128 points, both with G = N/8.

    The search set of the smaller frames is presented before the second-to-last
    symbol of the frame ahead of them, as a commit by firmware would. The
    symbol starts, steps, NCO words and XC results must match the replay.
    """
    seed = int(os.environ.get("MRX_SEED", "1")) + 90
    frames = 8
    change = 4
    small_log2 = 7
    xc_half = 8
    await base.bench(dut, 500000)
    deltas = [0] * (frames * FRAME_SYMBOLS)

    def numerology(frame):
        return (FFT_LOG2, GUARD) if frame < change else (small_log2, GUARD)

    small_g = model_sync.guard_length(small_log2, GUARD)
    small_offset = tracked_offset(small_g)
    harness, streams, bodies, frame_starts, seq_i, seq_q = await acquire_and_track(
        dut, seed, frames, deltas, 0.1, 0.0, 0, range(frames), numerology=numerology, xc_half=xc_half
    )

    def commit_small():
        dut.srch_fft_log2.value = small_log2
        dut.srch_frame_offset.value = small_offset & 0xFFFF

    harness.index_actions[frame_starts[change - 1] + SYMBOL] = commit_small
    await harness.drive(streams)
    await ClockCycles(dut.clk, 400)
    harness.monitor_task.cancel()

    start = harness.starts[0]
    first_frame = frame_starts.index(start)
    assert first_frame < change - 1, "acquisition found a frame too late for the change"
    replay = Replay(harness, start, harness.nco[2][1])
    symbol_starts, steps, words, records = replay.run(
        harness.searches, lambda j: numerology(first_frame + j // FRAME_SYMBOLS)
    )
    problems = check_searches(records)
    assert not problems, "; ".join(problems[:8])
    assert harness.steps == steps, f"steps {harness.steps}, model {steps}"
    assert harness.nco_track == words, "NCO words differ from the model replay"
    count = len(harness.symbol_starts)
    assert harness.symbol_starts == symbol_starts[:count], "symbol starts differ from the model"
    tracked = len(harness.searches)
    assert tracked > (change - first_frame + 1) * FRAME_SYMBOLS, f"only {tracked} symbols tracked"
    offsets = []
    for j in range(tracked):
        guard = model_sync.guard_length(*numerology(first_frame + j // FRAME_SYMBOLS))
        offsets.append(symbol_starts[j] - (bodies[first_frame * FRAME_SYMBOLS + j] - guard))
    assert max(abs(o) for o in offsets) <= 2, f"symbol start against the truth: {offsets}"

    expected = xc_expectations(
        harness, symbol_starts, 0, frames - first_frame, seq_i, seq_q, xc_half,
        lambda f: numerology(first_frame + f),
        lambda f: tracked_offset(G) if first_frame + f < change else tracked_offset(small_g),
    )
    reports = harness.xc_reports
    assert len(reports) >= change - first_frame + 1, f"{len(reports)} XC searches"
    for index, (error, missed) in enumerate(reports):
        found, model_error, _, _ = expected[index]
        assert found and missed == 0, f"frame {index} missed"
        assert error == model_error, f"frame {index}: XC error {error}, model {model_error}"


@cocotb.test()
async def xc_window_too_early(dut):
    """An XC window that opens before the last symbol start plus W + 64 periods is not searched.

    The continued frames keep the acquisition FRAME_OFFSET, which places each
    window in the frame before. No frame gets an XC search, so frames without
    the sequence raise no SYNC_LOST, while the CP searches go on for every symbol.
    """
    seed = int(os.environ.get("MRX_SEED", "1")) + 100
    frames = 6
    await base.bench(dut, 400000)
    deltas = [0] * (frames * FRAME_SYMBOLS)
    harness, streams, bodies, frame_starts, seq_i, seq_q = await acquire_and_track(
        dut, seed, frames, deltas, 0.1, 0.0, 0, range(0, 2), lost=1
    )
    harness.continued_offset = None
    await harness.drive(streams)
    await ClockCycles(dut.clk, 400)
    harness.monitor_task.cancel()
    start = harness.starts[0]
    first_frame = frame_starts.index(start)
    assert not harness.xc_reports, f"{len(harness.xc_reports)} XC searches with a window ahead of the frame"
    assert not harness.lost, "SYNC_LOST without an XC search"
    tracked = (frames - first_frame - 1) * FRAME_SYMBOLS
    assert len(harness.searches) >= tracked, f"{len(harness.searches)} CP searches for {tracked} symbols"
    status = base.status_words(dut)
    assert status & 0xF == STATE_FRAMING and status >> (10 * 32 + 25) & 1, "tracking stopped"


async def watch_first_cycles(dut, log):
    """Status words of every first cycle after a reset, as the cycle ends."""
    sampled_low = False
    status = None
    while True:
        await RisingEdge(dut.clk)
        low = int(dut.rst_n.value) == 0
        if sampled_low and not low and status is not None:
            log.append(status)
        sampled_low = low
        await ReadOnly()
        status = base.status_words(dut)


@cocotb.test()
async def status_cleared_by_reset(dut):
    """Every status word reads zero in the first cycle after reset, at power-up
    from random flop contents and after an acquisition and tracked frames
    followed by a reset of one cycle."""
    seed = int(os.environ.get("MRX_SEED", "1")) + 90
    frames = 4
    first_cycles = []
    cocotb.start_soon(watch_first_cycles(dut, first_cycles))
    await base.bench(dut, 300000)
    deltas = [0] * (frames * FRAME_SYMBOLS)
    harness, streams, _, _, _, _ = await acquire_and_track(dut, seed, frames, deltas, 0.2, 0.0, 0, range(frames))
    await harness.drive(streams)
    await ClockCycles(dut.clk, 100)
    harness.monitor_task.cancel()
    assert harness.starts and harness.searches, "no acquisition and tracking before the reset"
    before = base.status_words(dut)
    for word in (1, 2, 4, 5, 8, 12):
        assert before >> (32 * word) & 0xFFFFFFFF, f"status word {word} zero before the reset"

    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await ClockCycles(dut.clk, 2)
    assert len(first_cycles) >= 2, f"{len(first_cycles)} resets seen"
    for number, status in enumerate(first_cycles):
        words = {word: status >> (32 * word) & 0xFFFFFFFF for word in range(16)}
        left = {word: f"0x{value:08x}" for word, value in words.items() if value}
        assert not left, f"reset {number}: status words not zero in the first cycle: {left}"


# ----------------------------------------------------------------------------
# pytest entry points
# ----------------------------------------------------------------------------
@pytest.mark.parametrize("build", ["large", "small"])
def test_sync_track(build):
    import mrx_runner

    parameters = {"NUM_ANT": 4, "FFT_LOG2_MAX": 12} if build == "large" else {"NUM_ANT": 2, "FFT_LOG2_MAX": 11}
    mrx_runner.run(
        toplevel="mrx_sync",
        sources=base.SOURCES,
        test_module=sys.modules[__name__],
        build_name=f"sync_{build}",
        parameters=parameters,
        checkers=["dv/sva/mrx_sync_checker.sv"],
    )
