# ============================================================================
# test_tfit.py : mrx_tfit unit tests against least squares
# ============================================================================

import sys
from pathlib import Path

import numpy as np
import pytest
import cocotb
from cocotb.triggers import FallingEdge

sys.path.insert(0, str(Path(__file__).resolve().parent))

from model_tfit import (  # noqa: E402
    DESC_FIELDS,
    FIT_LINEAR,
    FIT_ML,
    TBL_TFIT_RECIP,
    TBL_TFIT_SCALE,
    TBL_TFIT_SHAPE,
    TBL_TFIT_WEIGHT,
    TimeFitModel,
    derive_streams,
    is_fitted,
    make_time_tables,
)
from tfit_harness import (  # noqa: E402
    TfitHarness,
    env_params,
    make_pilots,
    make_symbols,
    worked_pattern,
)

NOISE_TOLERANCE = 0.01

# Cycles from a table request to its answer, datasheet section 10.7.3
TABLE_LATENCY = 4


# ----------------------------------------------------------------------------
# Scenario
# ----------------------------------------------------------------------------
async def run_scenario(
    dut,
    symbols,
    alloc,
    snr_db=30.0,
    spacing=40,
    lb_max=5,
    la_max=4,
    pattern=None,
    hold_cycles=0,
    bound=200000,
    harness=None,
    seed=1,
    banks=None,
):
    """Sends symbols, collects records and beats, and checks them.

    banks maps a table bank to (pattern, tables, alloc) for symbols with BANK set;
    otherwise every symbol uses bank 0 with pattern and alloc.
    """
    num_ant, fft_log2_max = env_params()
    if banks is None:
        pattern = pattern or worked_pattern()
        period = symbols[0]["PERIOD"] + 1
        banks = {0: (pattern, make_time_tables(pattern, period, lb_max, la_max), alloc)}
    rng = np.random.default_rng(seed)

    if harness is None:
        harness = TfitHarness(dut, num_ant, fft_log2_max)
        await harness.start()
        for bank, (bank_pattern, bank_tables, bank_alloc) in banks.items():
            await harness.load_tables(bank_pattern, bank_tables, bank_alloc, bank)

    # Frames never share a segment, so each frame is modelled on its own, and
    # the cluster noise estimates carry over from frame to frame
    expected, pilots, patterns, allocs = {}, {}, {}, {}
    groups = []
    for index, symbol in enumerate(symbols):
        if not groups or symbols[groups[-1][-1]]["FRAME"] != symbol["FRAME"]:
            groups.append([])
        groups[-1].append(index)
    for group in groups:
        bank = symbols[group[0]].get("BANK", 0)
        bank_pattern, bank_tables, bank_alloc = banks[bank]
        subset = [symbols[k] for k in group]
        size = subset[0].get("CLUSTER_SIZE", 32)
        ordinals = int(sum(bank_alloc))
        group_pilots = make_pilots(rng, subset, bank_pattern, num_ant, ordinals, snr_db, size=size)
        model = TimeFitModel(bank_pattern, bank_tables, num_ant, ordinals, size)
        cluster_of = [c for c, flag in enumerate(bank_alloc) if flag]
        for local, result in model.expect(subset, group_pilots, harness.last_noise, cluster_of).items():
            expected[group[local]] = result
        for (local, ant), value in group_pilots.items():
            pilots[(group[local], ant)] = value
        for k in group:
            patterns[k] = (bank_pattern, size)
            allocs[k] = bank_alloc

    harness.hold_cycles = hold_cycles
    dog = cocotb.start_soon(harness.watchdog(bound))
    record_base = len(harness.records)
    snr_base = len(harness.snr)
    beat_base = len(harness.beats)
    for index, symbol in enumerate(symbols):
        await harness.send_symbol(symbol, pilots, index, spacing)
    last_arrival = harness.cycle
    while len(harness.records) < record_base + len(symbols):
        await FallingEdge(dut.clk)
    expected_beats = sum(
        bin(s["ANT_MASK"] & ((1 << num_ant) - 1)).count("1") for s in symbols if is_fitted(s)
    )
    while sum(b[3] for b in harness.beats[beat_base:]) < expected_beats:
        await FallingEdge(dut.clk)
    for _ in range(50):
        await FallingEdge(dut.clk)
    assert int(dut.gate_en.value) == 0, "clock enable still on with no work"
    dog.cancel()
    check(harness, symbols, allocs, expected, harness.records[record_base:], harness.beats[beat_base:],
          patterns, num_ant)
    wanted = [entry for index in sorted(expected) for entry in expected[index]["snr"]]
    got = harness.snr[snr_base:]
    dut._log.info("%d antenna SNR reports", len(got))
    assert got == wanted, f"antenna SNR reports {got[:4]} differ from {wanted[:4]}"
    return harness, expected, last_arrival


def unpack_desc(value):
    return {name: (value >> low) & ((1 << (high - low + 1)) - 1) for name, (high, low) in DESC_FIELDS.items()}


def close(a, b, tolerance):
    return abs(a.real - b.real) <= tolerance and abs(a.imag - b.imag) <= tolerance


def check(harness, symbols, allocs, expected, records, beats, patterns, num_ant):
    errors = list(harness.errors)
    assert len(records) == len(symbols), "one record per symbol"
    beat_position = 0
    for index, (symbol, record) in enumerate(zip(symbols, records)):
        streams, _, _ = derive_streams(*patterns[index])
        cluster_index = [c for c, flag in enumerate(allocs[index]) if flag]
        if not is_fitted(symbol):
            if not record["marker"]:
                errors.append(f"symbol {index}: expected a marker record")
            if unpack_desc(record["desc"])["DROP"] != symbol.get("DROP", 0):
                errors.append(f"symbol {index}: marker record with the wrong DROP")
            continue
        result = expected[index]
        if record["marker"]:
            errors.append(f"symbol {index}: data symbol sent as marker")
            continue
        if record["erase"] != int(result["mode"] == FIT_ML):
            errors.append(f"symbol {index}: erase flag {record['erase']}")
        if record["present"] != result["present"]:
            errors.append(f"symbol {index}: present {record['present']:#x} != {result['present']:#x}")
        if record["ns"] != len(streams) or record["row"] != result["row"]:
            errors.append(f"symbol {index}: ns {record['ns']} row {record['row']}")
        if record["done"] != len(cluster_index):
            errors.append(f"symbol {index}: {record['done']} clusters written")
        ants = [a for a in range(num_ant) if symbol["ANT_MASK"] >> a & 1]
        for ant in ants:
            for ordinal in range(len(cluster_index)):
                for stream in range(len(streams)):
                    key = (ant, ordinal, stream)
                    got = record["values"].get(key)
                    if got is None:
                        continue
                    if got != result["values"][key]:
                        errors.append(f"symbol {index} {key}: {got} != bit-true {result['values'][key]}")
                    if result["mode"] != FIT_ML and not close(got, result["lstsq"][key], 1.0):
                        errors.append(f"symbol {index} {key}: {got} vs lstsq {result['lstsq'][key]}")
        for ordinal, (cluster, noise) in enumerate(record["clusters"]):
            if cluster != cluster_index[ordinal]:
                errors.append(f"symbol {index}: cluster {cluster} at ordinal {ordinal}")
            if noise != result["noise"][ordinal]:
                errors.append(f"symbol {index}: noise {noise} != bit-true {result['noise'][ordinal]}")
            reference = result["noise_lstsq"][ordinal]
            if reference is not None:
                harness.noise_errors.append(abs(noise - reference) / max(reference, 1.0))
            if reference is not None and abs(noise - reference) > NOISE_TOLERANCE * reference + 1:
                errors.append(f"symbol {index}: noise {noise} vs lstsq {reference:.1f}")
        for ant in ants:
            wanted = result["beats"][ant]
            if not wanted:
                beat = beats[beat_position]
                beat_position += 1
                if not (beat[0] == ant and beat[3] == 1 and beat[4] == 1):
                    errors.append(f"symbol {index} antenna {ant}: expected one empty beat, got {beat}")
                continue
            for number, (fit, raw) in enumerate(wanted):
                beat = beats[beat_position]
                beat_position += 1
                last = int(number == len(wanted) - 1)
                if beat[0] != ant or beat[1] != fit or beat[2] != raw or beat[3] != last or beat[4]:
                    errors.append(f"symbol {index} antenna {ant} beat {number}: {beat} != {(fit, raw, last)}")
    errors += check_marker_banks(symbols, records)
    if beat_position != len(beats):
        errors.append(f"{len(beats) - beat_position} unexpected tfit_ls beats")
    if errors:
        for line in errors[:30]:
            harness.dut._log.error(line)
        raise AssertionError(f"{len(errors)} mismatches, first: {errors[0]}")


def check_marker_banks(symbols, records):
    """The records of a run of DROP markers carry the banks of its symbols,
    in any order within the run."""
    errors = []
    index = 0
    while index < len(symbols):
        end = index
        while end < len(symbols) and symbols[end].get("DROP", 0):
            end += 1
        if end > index:
            sent = sorted(symbols[k].get("BANK", 0) for k in range(index, end))
            got = sorted(unpack_desc(records[k]["desc"])["BANK"] for k in range(index, end))
            if sent != got:
                errors.append(f"markers {index} to {end - 1}: banks {got} for {sent}")
        index = end + 1
    return errors


def default_alloc(clusters=6):
    return [1, 0, 1, 1, 0, 1][:clusters]


def all_ants():
    num_ant, _ = env_params()
    return (1 << num_ant) - 1


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
@cocotb.test()
async def worked_layout(dut):
    """Worked layout, 10-symbol window, a 12-symbol burst clipped at both ends."""
    symbols = make_symbols([12], lb=5, la=4, ant_mask=all_ants(), clusters=6)
    await run_scenario(dut, symbols, default_alloc())


@cocotb.test()
async def open_frame_release(dut):
    """Pilots arrive one by one after each frame's START, so fits of the
    window's last symbol read clusters of an open frame. Every value must
    still equal the model, and some reads must have met an open frame."""
    num_ant, fft_log2_max = env_params()
    pattern = worked_pattern()
    harness = TfitHarness(dut, num_ant, fft_log2_max)
    await harness.start()
    await harness.load_tables(pattern, make_time_tables(pattern, 2, 5, 4), default_alloc())
    harness.stream_pilots = True
    harness.pilot_gap = (2, 12)
    symbols = make_symbols([10], lb=5, la=4, ant_mask=all_ants(), clusters=6)
    await run_scenario(dut, symbols, default_alloc(), harness=harness, spacing=0, seed=11)
    after_lookahead = harness.open_reads
    symbols = make_symbols([5, ("gap", 2), 3], lb=5, la=0, ant_mask=all_ants(), clusters=6, frame=1)
    await run_scenario(dut, symbols, default_alloc(), harness=harness, spacing=0, seed=12)
    dut._log.info("%d history reads met an open frame", harness.open_reads)
    assert after_lookahead > 0, "no fit read a cluster of an open frame with LA = 4"
    assert harness.open_reads > after_lookahead, "no fit read a cluster of an open frame with LA = 0"


@cocotb.test()
async def status_after_reset(dut):
    """With no traffic after reset no stream slot is final and no symbol is
    counted. After a run status word 0 counts exactly the fitted data
    symbols, and markers and preambles are not counted."""
    num_ant, fft_log2_max = env_params()
    harness = TfitHarness(dut, num_ant, fft_log2_max)
    await harness.start()
    for cycle in range(200):
        await FallingEdge(dut.clk)
        assert int(dut.tfit_ffit_final.value) == 0, f"a stream slot is final {cycle} cycles after reset"
        assert int(dut.tfit_ffit_valid.value) == 0, f"a record is offered {cycle} cycles after reset"
        assert int(dut.sts_fitted.value) == 0, f"a symbol is counted {cycle} cycles after reset"
    pattern = worked_pattern()
    await harness.load_tables(pattern, make_time_tables(pattern, 2, 5, 4), default_alloc())
    symbols = make_symbols([5, ("drop",), 3, ("pre",), 2], lb=5, la=4, ant_mask=all_ants(), clusters=6)
    await run_scenario(dut, symbols, default_alloc(), harness=harness, seed=13)
    fitted = int(dut.sts_fitted.value)
    wanted = sum(1 for symbol in symbols if is_fitted(symbol))
    assert fitted == wanted, f"status word 0 counts {fitted} fitted symbols, {wanted} were sent"


@cocotb.test()
async def short_bursts(dut):
    """LA = 0 at burst starts and bursts of one to four symbols."""
    symbols = make_symbols([1, ("gap", 2), 2, ("pre",), 3, ("gap", 3), 4], lb=5, la=4,
                           ant_mask=all_ants(), clusters=6)
    await run_scenario(dut, symbols, default_alloc())
    symbols = make_symbols([4, ("gap", 1), 3], lb=3, la=0, ant_mask=all_ants(), clusters=6)
    await run_scenario(dut, symbols, default_alloc(), lb_max=3, la_max=0, seed=2)


@cocotb.test()
async def segment_release(dut):
    """A burst before skip symbols, a drop marker mid-burst and a frame end."""
    symbols = make_symbols([9, ("gap", 4), 3, ("frame",), 5], lb=5, la=4, ant_mask=all_ants(),
                           clusters=6)
    # symbol 4 of the first burst is dropped, and the next one starts a segment
    symbols[4] = dict(symbols[4], DROP=1)
    symbols[5]["SEG_START"] = 1
    symbols[9]["PAUSE"] = 4000
    symbols[12]["PAUSE"] = 4000
    symbols[-1]["FRAME_LAST"] = 1
    harness, _, _ = await run_scenario(dut, symbols, default_alloc())
    # every fit of a burst is done before the next burst arrives
    for first_of_next, burst in ((9, range(0, 9)), (12, range(9, 12))):
        taken = [harness.records[k]["done_cycle"] for k in burst]
        assert max(taken) < harness.arrivals[first_of_next], f"burst before symbol {first_of_next} held back"


@cocotb.test()
async def burst_end_marker(dut):
    """Bursts whose last data symbol carries no BURST_END, each followed by
    the burst-end marker that mrx_cp sends when the frame ends in skip
    symbols (KIND 0 with DROP and BURST_END). LB = 2 and LA = 1 and 3. The
    windows are clipped at the marker as at BURST_END, and every fit of the
    burst is done before the next frame arrives 4000 cycles later."""
    num_ant, fft_log2_max = env_params()
    pattern = worked_pattern()
    harness = TfitHarness(dut, num_ant, fft_log2_max)
    await harness.start()
    await harness.load_tables(pattern, make_time_tables(pattern, 2, 2, 3), default_alloc())
    for number, la in enumerate((1, 3)):
        burst = make_symbols([5], lb=2, la=la, ant_mask=all_ants(), clusters=6, frame=2 * number)
        burst[-1]["BURST_END"] = 0
        marker = dict(burst[-1], KIND=0, DROP=1, BURST_END=1, SYMBOL=5, BURST_SYM=5, ANT_MASK=0)
        later = make_symbols([3], lb=2, la=la, ant_mask=all_ants(), clusters=6, frame=2 * number + 1)
        later[0]["PAUSE"] = 4000
        symbols = burst + [marker] + later
        base = len(harness.records)
        arrivals = len(harness.arrivals)
        _, expected, _ = await run_scenario(dut, symbols, default_alloc(), lb_max=2, la_max=3,
                                            harness=harness, seed=70 + number)
        assert [expected[k]["la"] for k in range(5)] == [min(la, 4 - k) for k in range(5)]
        taken = [harness.records[base + k]["done_cycle"] for k in range(5)]
        assert max(taken) < harness.arrivals[arrivals + 6], f"LA = {la}: the burst waited for the next frame"


@cocotb.test()
async def stream_slot_held(dut):
    """The consumer holds each stream slot, so fits wait and never overwrite."""
    symbols = make_symbols([8], lb=5, la=4, ant_mask=all_ants(), clusters=6)
    harness, _, _ = await run_scenario(dut, symbols, default_alloc(), hold_cycles=3000, spacing=10)
    waits = int(harness.dut.sts_slot_waits.value)
    assert waits > 0, "fits never waited for a stream slot"


@cocotb.test()
async def noise_kept(dut):
    """Two-symbol bursts, which carry no residual, keep each cluster's last
    estimate across segments, a linear-fallback symbol and a new frame."""
    num_ant, fft_log2_max = env_params()
    pattern = worked_pattern()
    harness = TfitHarness(dut, num_ant, fft_log2_max)
    await harness.start()
    await harness.load_tables(pattern, make_time_tables(pattern, 2, 5, 4), default_alloc())
    # Before any estimate a two-symbol burst takes the floor
    first = make_symbols([2, ("gap", 1), 8, ("gap", 1), 2], lb=5, la=4, ant_mask=all_ants(), clusters=6)
    _, expected, _ = await run_scenario(dut, first, default_alloc(), harness=harness, seed=6)
    assert all(noise == first[0]["NOISE_FLOOR"] for noise in expected[0]["noise"])
    assert expected[11]["noise"] == expected[9]["noise"], "the short burst did not keep the last estimate"
    between = make_symbols([3], lb=5, la=4, ant_mask=all_ants(), clusters=6, mode=FIT_LINEAR, frame=1)
    await run_scenario(dut, between, default_alloc(), harness=harness, seed=7)
    later = make_symbols([2], lb=5, la=4, ant_mask=all_ants(), clusters=6, frame=2)
    _, expected_later, _ = await run_scenario(dut, later, default_alloc(), harness=harness, seed=8)
    assert expected_later[0]["noise"] == expected[9]["noise"], "a new frame lost the last estimate"


@cocotb.test()
async def linear_fallback(dut):
    """FIT_MODE 1 against numpy interpolation between the nearest pilots."""
    symbols = make_symbols([7], lb=5, la=4, ant_mask=all_ants(), clusters=6, mode=FIT_LINEAR)
    await run_scenario(dut, symbols, default_alloc())


@cocotb.test()
async def ml_mode_erased(dut):
    """FIT_MODE 2 symbols pass as erased records with zero streams."""
    symbols = make_symbols([3], lb=5, la=4, ant_mask=all_ants(), clusters=6, mode=FIT_ML)
    await run_scenario(dut, symbols, default_alloc())


@cocotb.test()
async def noise_versus_snr(dut):
    """Noise estimate against lstsq residuals from 0 to 30 dB SNR."""
    harness = None
    for number, snr_db in enumerate((0.0, 10.0, 20.0, 30.0)):
        symbols = make_symbols([10], lb=5, la=4, ant_mask=all_ants(), clusters=6)
        for symbol in symbols:
            symbol["FRAME"] = number
        if harness is None:
            num_ant, fft_log2_max = env_params()
            harness = TfitHarness(dut, num_ant, fft_log2_max)
            await harness.start()
            await harness.load_tables(worked_pattern(), make_time_tables(worked_pattern(), 2, 5, 4),
                                      default_alloc())
        harness.noise_errors = []
        await run_scenario(dut, symbols, default_alloc(), snr_db=snr_db, harness=harness, seed=10 + number)
        cocotb.log.info(f"{snr_db:.0f} dB: largest noise error {100 * max(harness.noise_errors):.3f}% "
                        f"over {len(harness.noise_errors)} clusters")


def period_pattern(period):
    """Two layers over P rows, rows past P repeating row 0."""
    pattern = [[0] * 32 for _ in range(4)]
    layouts = {
        3: [[(2, 2), (10, 3)], [(6, 2)], [(2, 2), (14, 3)]],
        4: [[(0, 2), (8, 3)], [(4, 2)], [(0, 2), (12, 3)], [(4, 2), (8, 2), (15, 3)]],
    }[period]
    for row in range(4):
        for position, kind in layouts[row % period if row < period else 0]:
            pattern[row][position] = kind
    return pattern


@cocotb.test()
async def longer_periods(dut):
    """Pattern periods of three and four with two layers and antennas with gaps."""
    num_ant, fft_log2_max = env_params()
    mask = 0b1010 if num_ant == 4 else 0b10
    harness = TfitHarness(dut, num_ant, fft_log2_max)
    await harness.start()
    for number, (period, lb, la) in enumerate(((3, 4, 2), (4, 2, 2))):
        pattern = period_pattern(period)
        await harness.load_tables(pattern, make_time_tables(pattern, period, lb, la), default_alloc())
        symbols = make_symbols([14, ("gap", 2), 3], lb=lb, la=la, ant_mask=mask, clusters=6,
                               period=period)
        for symbol in symbols:
            symbol["FRAME"] = number
        await run_scenario(dut, symbols, default_alloc(), pattern=pattern, lb_max=lb, la_max=la,
                           harness=harness, seed=20 + number)


@cocotb.test()
async def bank_change(dut):
    """Back-to-back frames on two banks with different patterns and allocations."""
    num_ant, _ = env_params()
    first = worked_pattern()
    second = period_pattern(3)
    banks = {
        0: (first, make_time_tables(first, 2, 5, 4), default_alloc()),
        1: (second, make_time_tables(second, 3, 4, 2), [0, 1, 1, 0, 1, 1, 1, 0]),
    }
    symbols = make_symbols([5], lb=5, la=4, ant_mask=all_ants(), clusters=6)
    symbols[-1]["FRAME_LAST"] = 1
    later = make_symbols([6, ("gap", 1), 4], lb=4, la=2, ant_mask=all_ants(), clusters=8, period=3,
                         frame=1)
    for symbol in later:
        symbol["BANK"] = 1
    await run_scenario(dut, symbols + later, None, banks=banks, spacing=10)


def every_row_pattern():
    """Period one: pilots at positions 0, 5, 10 and 15 on every symbol."""
    pattern = [[0] * 32 for _ in range(4)]
    for row in range(4):
        for position in (0, 5, 10, 15):
            pattern[row][position] = 2
    return pattern


@cocotb.test()
async def window_extremes(dut):
    """Fourteen-term windows: LB = 13 with LA = 0, and LB = 0 with LA = 6."""
    num_ant, fft_log2_max = env_params()
    harness = TfitHarness(dut, num_ant, fft_log2_max)
    await harness.start()
    pattern = every_row_pattern()
    for number, (lb, la) in enumerate(((13, 0), (0, 6))):
        await harness.load_tables(pattern, make_time_tables(pattern, 1, lb, la), default_alloc())
        symbols = make_symbols([16], lb=lb, la=la, ant_mask=all_ants(), clusters=6, period=1)
        for symbol in symbols:
            symbol["FRAME"] = number
        await run_scenario(dut, symbols, default_alloc(), pattern=pattern, lb_max=lb, la_max=la,
                           harness=harness, seed=30 + number, spacing=20)


@cocotb.test()
async def long_run(dut):
    """Seventy-five symbols, so every queue pointer wraps."""
    symbols = make_symbols([25, ("gap", 3), 25, ("drop",), 24], lb=3, la=2, ant_mask=all_ants(),
                           clusters=6)
    await run_scenario(dut, symbols, default_alloc(), spacing=4, lb_max=3, la_max=2, bound=600000)


RATE_SIZES = (128, 256, 512)
RATE_CONSTANT = 64


def eight_pattern():
    """8-subcarrier clusters: pilots at 1 and 5 on even symbols, 3 and 7 on odd ones."""
    pattern = [[0] * 32 for _ in range(4)]
    for row in range(4):
        for position in range(8, 32):
            pattern[row][position] = 1
        for position in ((1, 5) if row % 2 == 0 else (3, 7)):
            pattern[row][position] = 2
    return pattern


def above_cluster_pattern(layer1):
    """16-subcarrier clusters, period 2: layer-0 pilots at 2 on even rows and
    6 on odd rows, and pilots at 10 and 13 (layer 1 when the build has it).
    Positions 16 to 31 of every row hold random types, pilots included."""
    rng = np.random.default_rng(77)
    pattern = [[0] * 32 for _ in range(4)]
    second = 3 if layer1 else 2
    for row in range(4):
        pattern[row][2 if row % 2 == 0 else 6] = 2
        pattern[row][10 if row % 2 == 0 else 13] = second
        for position in range(16, 32):
            pattern[row][position] = int(rng.integers(0, 4))
    return pattern


@cocotb.test()
async def pattern_above_cluster(dut):
    """PATTERN types at positions at or above S take no part in the stream
    list. One bank is fitted with S = 16 in FIT_MODE 0 and 1 and with S = 8,
    and every record, value, noise estimate and beat must equal the model,
    which derives the streams from the positions below S alone."""
    num_ant, fft_log2_max = env_params()
    pattern = above_cluster_pattern(layer1=num_ant == 4)
    tables = make_time_tables(pattern, 2, 5, 4, size=16)
    full_streams, _, _ = derive_streams(pattern)
    assert len(derive_streams(pattern, 16)[0]) == 4 and len(full_streams) > 8, "pattern not as intended"
    harness = TfitHarness(dut, num_ant, fft_log2_max)
    await harness.start()
    await harness.load_tables(pattern, tables, default_alloc())
    banks = {0: (pattern, tables, default_alloc())}
    for number, (mode, size) in enumerate(((0, 16), (FIT_LINEAR, 16), (0, 8))):
        symbols = make_symbols([5], lb=5, la=4, ant_mask=all_ants(), clusters=6, mode=mode,
                               frame=number, size=size)
        await run_scenario(dut, symbols, None, banks=banks, harness=harness, seed=60 + number)


@cocotb.test()
async def fit_rate(dut):
    """Full allocation, 14-symbol window: fit time of one symbol per symbol period.

    Symbols arrive back to back, so the spacing of the last beats of
    consecutive symbols is the fit time of one symbol. It must not exceed
    T = 4(N + G) at N = 128, 256 and 512 with G = N/4 and N/32, nor the map
    passes of the active antennas by more than RATE_CONSTANT cycles.
    """
    num_ant, fft_log2_max = env_params()
    harness = TfitHarness(dut, num_ant, fft_log2_max)
    await harness.start()
    layouts = [
        ("two pilots per row, 16-subcarrier clusters", worked_pattern(), 16, 2),
        ("four pilots per row, 16-subcarrier clusters", every_row_pattern(), 16, 1),
        ("two pilots per row, 8-subcarrier clusters", eight_pattern(), 8, 2),
    ]
    failures = []
    number = 0
    for name, pattern, cluster_size, period in layouts:
        for size in RATE_SIZES:
            clusters = size // cluster_size
            alloc = [1] * clusters
            await harness.load_tables(pattern, make_time_tables(pattern, period, 9, 4), alloc)
            symbols = make_symbols([16], lb=9, la=4, ant_mask=all_ants(), clusters=clusters,
                                   period=period)
            for symbol in symbols:
                symbol["FRAME"] = number
            beat_base = len(harness.beat_cycles)
            await run_scenario(dut, symbols, alloc, spacing=2, lb_max=9, la_max=4, bound=400000,
                               harness=harness, seed=40 + number, pattern=pattern)
            number += 1
            cycles = harness.beat_cycles[beat_base:]
            # symbols 9 to 11 have the full window, and their last beats close each symbol
            per_symbol = (cycles[num_ant * 12 - 1] - cycles[num_ant * 10 - 1]) / 2
            map_pass = num_ant * clusters * cluster_size
            cocotb.log.warning(f"{name}, N = {size}, {num_ant} antennas, {clusters} clusters, W = 14: "
                               f"{per_symbol:.0f} cycles per symbol, map passes {map_pass}")
            if per_symbol > map_pass + RATE_CONSTANT:
                failures.append(f"{name}, N = {size}: {per_symbol:.0f} > {map_pass} + {RATE_CONSTANT}")
            for guard in (size // 4, size // 32):
                period_cycles = 4 * (size + guard)
                if per_symbol > period_cycles:
                    failures.append(f"{name}, N = {size}, G = {guard}: {per_symbol:.0f} > T = {period_cycles}")
    assert not failures, "; ".join(failures)


@cocotb.test()
async def sparse_walk(dut):
    """Seven of forty clusters allocated, spread over five groups of eight,
    in pair mode (8-subcarrier clusters, two pilots per row) and with the
    worked layout. Every record, value, noise estimate and beat must equal
    the model."""
    sparse = [int(c in (0, 9, 10, 23, 31, 32, 39)) for c in range(40)]
    harness = None
    layouts = [(eight_pattern(), 8), (worked_pattern(), 16)]
    for frame, (pattern, size) in enumerate(layouts):
        symbols = make_symbols([6], lb=2, la=1, ant_mask=all_ants(), clusters=40, size=size, frame=frame)
        banks = {0: (pattern, make_time_tables(pattern, 2, 2, 1), sparse)}
        if harness is not None:
            await harness.load_tables(*banks[0])
        harness, _, _ = await run_scenario(dut, symbols, None, banks=banks, harness=harness, seed=50 + frame)


@cocotb.test()
async def pattern_rewritten(dut):
    """Two frames of twelve symbols on one bank with the same cluster size
    and LB = 0, the bank's PATTERN and fit tables rewritten between them, so
    the second frame has pilots at 4 and 8 on every row, two per window. The
    windows repeat every second symbol, and the second frame opens with a
    window that the first frame fitted, yet must be fitted with the new
    streams and weights, as the model computes them."""
    first_pattern = worked_pattern()
    first = make_symbols([12], lb=0, la=1, ant_mask=all_ants(), clusters=6)
    banks = {0: (first_pattern, make_time_tables(first_pattern, 2, 2, 1), default_alloc())}
    harness, _, _ = await run_scenario(dut, first, None, banks=banks, seed=60)
    second_pattern = [[2 if position in (4, 8) else int(position >= 14) for position in range(32)]
                      for _ in range(4)]
    banks = {0: (second_pattern, make_time_tables(second_pattern, 2, 2, 1), default_alloc())}
    await harness.load_tables(*banks[0])
    later = make_symbols([12], lb=0, la=1, ant_mask=all_ants(), clusters=6, frame=1)
    await run_scenario(dut, later, None, banks=banks, harness=harness, seed=61)


@cocotb.test()
async def short_antenna_jobs(dut):
    """One allocated cluster and a three-symbol window: antenna jobs shorter than their spacing."""
    num_ant, fft_log2_max = env_params()
    pattern = every_row_pattern()
    symbols = make_symbols([8], lb=2, la=0, ant_mask=all_ants(), clusters=1, period=1)
    await run_scenario(dut, symbols, [1], pattern=pattern, lb_max=2, la_max=0, spacing=1)


async def marker_flood_case(dut, markers):
    """A 14-symbol window whose fits wait for a stream slot while markers arrive."""
    pattern = every_row_pattern()
    symbols = make_symbols([14] + [("drop",)] * markers, lb=13, la=0, ant_mask=all_ants(), clusters=2,
                           period=1)
    await run_scenario(dut, symbols, [1, 1], pattern=pattern, lb_max=13, la_max=0, hold_cycles=1500,
                       spacing=4, bound=60000)
    overflow = int(dut.sts_queue_overflow.value)
    assert not overflow, "symbol queue overflow flagged"


@cocotb.test()
async def marker_banks(dut):
    """Markers of both banks behind waiting fits, each record with its own bank."""
    pattern = every_row_pattern()
    tables = make_time_tables(pattern, 1, 13, 0)
    banks = {0: (pattern, tables, [1, 1]), 1: (pattern, tables, [1, 1])}
    symbols = make_symbols([14] + [("drop",)] * 30, lb=13, la=0, ant_mask=all_ants(), clusters=2, period=1)
    for number, symbol in enumerate(symbols[14:]):
        symbol["BANK"] = (number // 4) % 2
    await run_scenario(dut, symbols, [1, 1], banks=banks, hold_cycles=1500, spacing=4, bound=60000)
    overflow = int(dut.sts_queue_overflow.value)
    assert not overflow, "symbol queue overflow flagged"


@cocotb.test()
async def marker_margin(dut):
    """Seventeen markers behind a full window of waiting fits fit in the symbol queue."""
    await marker_flood_case(dut, 17)


@cocotb.test()
async def marker_flood(dut):
    """Forty markers while the fits wait for a stream slot, as a long decoder stall gives."""
    await marker_flood_case(dut, 40)


@cocotb.test()
async def table_access(dut):
    """Reads return what was written, one answer per request within eight cycles."""
    num_ant, fft_log2_max = env_params()
    harness = TfitHarness(dut, num_ant, fft_log2_max)
    await harness.start()
    rng = np.random.default_rng(5)
    cases = [
        (TBL_TFIT_WEIGHT, 0 * 32 + 0, 0xFFFFFF, 24, True),
        (TBL_TFIT_WEIGHT, 255 * 32 + 27, 0x123456, 24, True),
        (TBL_TFIT_SHAPE, 3, 0x5A, 8, False),
        (TBL_TFIT_SHAPE, 128 + 31, 0xA5, 8, False),
        (TBL_TFIT_SCALE, 200, 0x2ABCD, 18, False),
        (TBL_TFIT_RECIP, 63, 0xFEDCB, 20, False),
    ]
    for bank in (0, 1):
        for table_id, index, word, width, signed in cases:
            word = int(rng.integers(0, 1 << width)) if bank else word
            await harness.table_write_many(table_id, {index: word}, bank)
            answers = await harness.table_read(table_id, index, bank)
            assert len(answers) == 1, f"table {table_id:#x}: {len(answers)} answers"
            assert answers[0][0] == TABLE_LATENCY, f"table {table_id:#x}: answered after {answers[0][0]} cycles"
            value = answers[0][1]
            if signed and word >> (width - 1):
                word |= 0xFFFFFFFF ^ ((1 << width) - 1)
            assert value == word, f"table {table_id:#x} index {index}: {value:#x} != {word:#x}"
    answers = await harness.table_read(0x24, 0, 0)
    assert not answers, "answered a table of another unit"


@cocotb.test()
async def reset_under_traffic(dut):
    """Reset in mid-burst, then a table write and a notice in the first cycle after reset."""
    num_ant, fft_log2_max = env_params()
    harness = TfitHarness(dut, num_ant, fft_log2_max)
    await harness.start()
    pattern = worked_pattern()
    tables = make_time_tables(pattern, 2, 5, 4)
    await harness.load_tables(pattern, tables, default_alloc())
    symbols = make_symbols([8], lb=5, la=4, ant_mask=all_ants(), clusters=6)
    pilots = make_pilots(np.random.default_rng(3), symbols, pattern, num_ant, 4, 30.0)
    for index in range(4):
        await harness.send_symbol(symbols[index], pilots, index, 20)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    harness.idle_inputs()
    dut.rst_n.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
    harness.outstanding.clear()
    harness.history.clear()
    harness.records.clear()
    harness.beats.clear()
    harness.next_slot = 0
    harness.last_noise.clear()
    dut.rst_n.value = 1
    # first cycle after reset: a pattern write
    dut.tbl_req_valid.value = 1
    dut.tbl_req_write.value = 1
    dut.tbl_req_id.value = 0x11
    dut.tbl_req_addr.value = 4
    dut.tbl_req_wdata.value = 2
    await FallingEdge(dut.clk)
    dut.tbl_req_valid.value = 0
    assert int(dut.tfit_ffit_valid.value) == 0 and int(dut.tfit_ls_valid.value) == 0
    await harness.load_tables(pattern, tables, default_alloc())
    symbols = make_symbols([6], lb=5, la=4, ant_mask=all_ants(), clusters=6)
    for symbol in symbols:
        symbol["FRAME"] = 7
    await run_scenario(dut, symbols, default_alloc(), harness=harness, seed=4)


@cocotb.test()
async def stream_reads_during_fit(dut):
    """mrx_ffit reads each cluster as soon as it is done, with random gaps,
    while later antennas and the next symbol are fitted into the other slot,
    and firmware rewrites the weights of the idle bank. Every stream value,
    cluster word and residual must equal the model, and every table word read
    back must be the one written."""
    num_ant, fft_log2_max = env_params()
    pattern = worked_pattern()
    harness = TfitHarness(dut, num_ant, fft_log2_max)
    await harness.start()
    await harness.load_tables(pattern, make_time_tables(pattern, 2, 5, 4), default_alloc())
    harness.read_early = True
    harness.extra_gap = 9
    harness.ready_probability = 0.5
    rng = np.random.default_rng(21)
    written = {}

    symbols = make_symbols([12, ("gap", 2), 9, 3], lb=5, la=4, ant_mask=all_ants(), clusters=6)

    # Writes stop with the last arrival, so the idle check at the end sees a closed gate
    async def firmware():
        while len(harness.arrivals) < len(symbols):
            index = int(rng.integers(0, 256 * 32))
            if (index % 32) // 2 >= 14:
                continue
            word = int(rng.integers(0, 1 << 24))
            await harness.table_write_many(TBL_TFIT_WEIGHT, {index: word}, 1)
            written[index] = word
            for _ in range(int(rng.integers(0, 40))):
                await FallingEdge(dut.clk)

    writer = cocotb.start_soon(firmware())
    await run_scenario(dut, symbols, default_alloc(), harness=harness, spacing=6, seed=22)
    writer.cancel()
    await FallingEdge(dut.clk)
    dut.tbl_req_valid.value = 0
    for _ in range(16):
        await FallingEdge(dut.clk)
    assert len(written) > 20, f"only {len(written)} weight writes ran beside the fits"
    for index, word in sorted(written.items()):
        answers = await harness.table_read(TBL_TFIT_WEIGHT, index, 1)
        value = answers[0][1] & 0xFFFFFF if answers else None
        assert value == word, f"weight {index} of bank 1: {value} != {word:#x}"


@cocotb.test()
async def queue_deep(dut):
    """127 one-symbol segments, each followed by a marker, arrive while the
    stream slots are held, so the symbol queue reaches 255 entries. Nothing
    overflows and every record and value matches the model once the slots
    are released."""
    num_ant, fft_log2_max = env_params()
    pattern = every_row_pattern()
    harness = TfitHarness(dut, num_ant, fft_log2_max)
    await harness.start()
    await harness.load_tables(pattern, make_time_tables(pattern, 1, 2, 0), [1])
    harness.history_slots = 127
    bursts = []
    for _ in range(127):
        bursts += [1, ("drop",)]
    symbols = make_symbols(bursts, lb=2, la=0, ant_mask=all_ants(), clusters=1, period=1)
    peak = [0]

    async def watch_level():
        while True:
            await FallingEdge(dut.clk)
            peak[0] = max(peak[0], int(dut.sts_queue_level.value))

    async def release():
        while len(harness.arrivals) < len(symbols):
            await FallingEdge(dut.clk)
        for _ in range(200):
            await FallingEdge(dut.clk)
        harness.hold_cycles = 0

    watcher = cocotb.start_soon(watch_level())
    cocotb.start_soon(release())
    await run_scenario(dut, symbols, [1], pattern=pattern, lb_max=2, la_max=0, hold_cycles=10 ** 7,
                       spacing=1, bound=400000, harness=harness, seed=23)
    watcher.cancel()
    overflow = int(dut.sts_queue_overflow.value)
    assert not overflow, "symbol queue overflow flagged"
    assert peak[0] >= 248, f"the symbol queue held at most {peak[0]} entries"


# ----------------------------------------------------------------------------
# pytest entry
# ----------------------------------------------------------------------------
REPO = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(REPO / "dv" / "lib"))

TESTS = [
    "worked_layout",
    "open_frame_release",
    "status_after_reset",
    "short_bursts",
    "segment_release",
    "stream_slot_held",
    "linear_fallback",
    "noise_kept",
    "ml_mode_erased",
    "noise_versus_snr",
    "table_access",
    "reset_under_traffic",
    "fit_rate",
    "longer_periods",
    "bank_change",
    "long_run",
    "window_extremes",
    "short_antenna_jobs",
    "sparse_walk",
    "pattern_rewritten",
    "marker_margin",
    "marker_flood",
    "marker_banks",
    "stream_reads_during_fit",
    "queue_deep",
    "pattern_above_cluster",
    "burst_end_marker",
]


def sources():
    import mrx_runner

    common = [
        "rtl/common/mrx_ram_sp.v",
        "rtl/common/mrx_ram_sp_macro.v",
        "rtl/common/mrx_ram_1r1w.v",
        "rtl/common/mrx_ram_1r1w_macro.v",
        "rtl/common/mrx_fifo.v",
        "rtl/common/mrx_clock_gate.v",
        "rtl/common/mrx_clock_gate_hold.v",
        "rtl/common/mrx_mul_split.v",
    ]
    return common + [str(p) for p in mrx_runner.filelist("tfit/tfit.f")]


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
def test_tfit_large(testcase):
    import mrx_runner

    run_build(mrx_runner.LARGE, "tfit_large", testcase)


@pytest.mark.parametrize(
    "testcase",
    [
        "worked_layout",
        "open_frame_release",
        "short_bursts",
        "reset_under_traffic",
        "stream_reads_during_fit",
        "queue_deep",
        "pattern_above_cluster",
        "burst_end_marker",
    ],
)
def test_tfit_small(testcase):
    import mrx_runner

    run_build(mrx_runner.SMALL, "tfit_small", testcase)
