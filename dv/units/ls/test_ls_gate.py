# ============================================================================
# test_ls_gate.py : mrx_ls clock gate wake-up tests
# ============================================================================

import random
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import FallingEdge, ReadOnly

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parent / "map"))
sys.path.insert(0, str(HERE.parents[1] / "lib"))

import mrx_runner  # noqa: E402
from model_ls import cpe_sums, pack_iq  # noqa: E402
from test_ls import (  # noqa: E402
    CHECKERS,
    SEED,
    SOURCES,
    LsBench,
    admit_symbols,
    antennas,
    check_cpe,
    ml_frame_beats,
    random_pilot,
    send_symbol_beats,
    symbol_desc,
)


async def open_cycles(dut, cycles):
    """Cycles out of the next ones in which the gate was open."""
    opened = 0
    for _ in range(cycles):
        await FallingEdge(dut.clk)
        opened += int(dut.gate_en.value)
    return opened


async def asleep(dut, what):
    """Wait until the gate has stayed closed for 30 cycles."""
    await open_cycles(dut, 20)
    opened = await open_cycles(dut, 30)
    assert opened == 0, f"gate open on {opened} of 30 cycles before {what}"


def pause(cycles):
    """A link entry that holds the beats behind it for the given cycles."""
    left = [cycles]

    def done():
        left[0] -= 1
        return left[0] <= 0
    return done


def random_beats(rng, mask, count):
    return {ant: [(pack_iq(rng.randint(-9000, 9000), rng.randint(-9000, 9000)),
                   pack_iq(rng.randint(-9000, 9000), rng.randint(-9000, 9000)))
                  for _ in range(count)] for ant in antennas(mask)}


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
@cocotb.test()
async def ls_links_wake_idle_unit(dut):
    """Each input link reaches the unit with its gate closed: frames of
    mrx_map with 30 cycles between beats, fitted beats of mrx_tfit, a slot
    free and the ML sums of mrx_ffit. Notices, ML beats, the freed slot and every CPE match the
    model. The ML sums come before the empty fitted beats of their symbol."""
    bench = LsBench(dut, 400000)
    rng = random.Random(SEED + 9)
    await bench.reset()
    bench.start_agents()
    mask = (1 << bench.num_ant) - 1
    expected_notes = []
    expected_ml = []
    expected_cpes = []

    # map frames of a fitted symbol, each beat alone in the unit, as the
    # pilots of a sparse allocation arrive
    await asleep(dut, "the first frame")
    desc = symbol_desc(rng, 0, mask)
    for index, ant in enumerate(antennas(mask)):
        pilots = [random_pilot(rng, bench.num_layer) for _ in range(8)]
        expected_notes.append(bench.frame(desc, ant, index == 0, 0, 0, 2, pilots))
    bench.link = [entry for beat in bench.link for entry in (beat, pause(30))]
    await bench.settle()
    assert bench.notes == expected_notes, "notices of the first symbol"
    assert bench.events == bench.expected_events, "START notices and pilot pulses of the first symbol"

    # fitted beats of that symbol
    await asleep(dut, "the fitted beats")
    beats = random_beats(rng, mask, 5)
    await send_symbol_beats(bench, mask, beats, rng)
    expected_cpes.append(cpe_sums(beats, mask, 2))
    await bench.settle()
    assert len(bench.cpes) == 1, f"{len(bench.cpes)} CPEs after the fitted beats"

    # slot free from mrx_tfit
    await asleep(dut, "the slot free")
    dut.tfit_hist_free.value = 1
    await FallingEdge(dut.clk)
    dut.tfit_hist_free.value = 0
    freed = []
    for _ in range(8):
        await ReadOnly()
        freed.append(int(dut.ls_map_hist_free.value))
        await FallingEdge(dut.clk)
    assert freed == [1] + [0] * 7, f"ls_map_hist_free after one free: {freed}"

    # ML symbol, each of its links after a sleep. Its beats go on to
    # mrx_ffit a fixed number of cycles after they arrive, also when each
    # beat is alone in the unit.
    await asleep(dut, "the ML frames")
    arrivals = []
    departures = []

    async def beat_cycles():
        cycle = 0
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            cycle += 1
            if int(dut.map_ls_valid.value):
                arrivals.append(cycle)
            if int(dut.ls_ffit_valid.value):
                departures.append(cycle)

    timer = cocotb.start_soon(beat_cycles())
    desc = symbol_desc(rng, 1, mask, fit_mode=2)
    for index, ant in enumerate(antennas(mask)):
        pilots = [random_pilot(rng, bench.num_layer) for _ in range(6)]
        expected_notes.append(bench.frame(desc, ant, index == 0, 1, 16, 2, pilots))
        expected_ml += ml_frame_beats(bench, desc, ant, index == 0, pilots)
    bench.link = [entry for beat in bench.link for entry in (beat, pause(30))]
    await bench.settle()
    timer.cancel()
    assert bench.notes == expected_notes, "notices of the ML symbol"
    assert bench.ml_beats == expected_ml, f"{len(bench.ml_beats)} ML beats, {len(expected_ml)} expected"
    delays = {leave - arrive for arrive, leave in zip(arrivals, departures)}
    assert len(arrivals) == len(departures) and len(delays) == 1, f"ML beat delays {sorted(delays)}"
    # The half of an ML symbol that comes first keeps the gate open until the
    # other half arrives, so only the first can find it closed
    await asleep(dut, "the ML sums")
    sums = (rng.randint(-(1 << 34), 1 << 34), rng.randint(-(1 << 34), 1 << 34))
    bench.ml_sums.append(sums)
    expected_cpes.append(sums)
    await bench.settle()
    await send_symbol_beats(bench, mask, {ant: [] for ant in antennas(mask)}, rng)
    await bench.settle()

    assert len(bench.cpes) == len(expected_cpes), f"{len(bench.cpes)} CPEs, {len(expected_cpes)} expected"
    for observed, expected in zip(bench.cpes, expected_cpes):
        check_cpe(observed, expected, False)
    assert bench.events == bench.expected_events, "START notices and pilot pulses"


@cocotb.test()
async def ls_read_wakes_idle_unit(dut):
    """History reads of mrx_tfit arrive one at a time while the unit sleeps.
    Each opens the gate in the next cycle and returns the model's pilots."""
    bench = LsBench(dut, 400000)
    rng = random.Random(SEED + 7)
    await bench.reset()
    bench.start_agents()
    full_mask = (1 << bench.num_ant) - 1
    requests = []
    base = 0
    for slot in range(3):
        desc = symbol_desc(rng, slot, full_mask)
        clusters = 6
        stride = 4
        for index, ant in enumerate(antennas(full_mask)):
            pilots = [random_pilot(rng, bench.num_layer) for _ in range(clusters * stride)]
            bench.frame(desc, ant, index == 0, slot, base, stride, pilots)
            requests += [(ant, slot, cluster) for cluster in range(clusters)]
        base += clusters * stride
    await bench.settle()
    rng.shuffle(requests)

    woken = 0
    for request in requests[:24]:
        await open_cycles(dut, 20)
        opened = await open_cycles(dut, 30)
        assert opened == 0, f"gate open on {opened} of 30 cycles before read {request}"
        bench.reads.append(request)
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if int(dut.tfit_hist_rd_en.value):
                break
        await FallingEdge(dut.clk)
        await ReadOnly()
        woken += int(dut.gate_en.value)
    await bench.settle()
    assert woken == 24, f"gate open in the cycle after {woken} of 24 reads"
    assert len(bench.read_results) == 24, f"{len(bench.read_results)} reads answered"
    for request, lanes in bench.read_results:
        want = bench.history.read(*request)
        for lane, value in enumerate(want):
            if value is not None:
                assert lanes[lane] == value, f"read {request} lane {lane}: {lanes[lane]:#x} != {value:#x}"


@cocotb.test()
async def ls_cpe_held_for_equalizer(dut):
    """A CPE that mrx_eq does not take keeps the unit clocked, and it leaves
    exactly once when the ready rises with the unit otherwise idle."""
    bench = LsBench(dut, 400000)
    rng = random.Random(SEED + 8)
    await bench.reset()
    bench.start_agents()
    bench.ready_rate = 0.0
    mask = (1 << bench.num_ant) - 1
    desc = symbol_desc(rng, 0, mask)
    beats_by_ant = {ant: [(pack_iq(rng.randint(-9000, 9000), rng.randint(-9000, 9000)),
                           pack_iq(rng.randint(-9000, 9000), rng.randint(-9000, 9000)))
                          for _ in range(12)] for ant in antennas(mask)}
    admit_symbols(bench, rng, [desc], 2)
    await send_symbol_beats(bench, mask, beats_by_ant, rng)
    await bench.settle()
    for _ in range(2000):
        if int(dut.ls_eq_cpe_valid.value):
            break
        await FallingEdge(dut.clk)
    assert int(dut.ls_eq_cpe_valid.value), "no CPE offered"
    opened = await open_cycles(dut, 300)
    assert opened == 300, f"gate open on {opened} of 300 cycles with a CPE held"
    assert not bench.cpes, "CPE taken with ready low"
    bench.ready_rate = 1.0
    for _ in range(100):
        await FallingEdge(dut.clk)
    assert len(bench.cpes) == 1, f"{len(bench.cpes)} CPEs taken"
    check_cpe(bench.cpes[0], cpe_sums(beats_by_ant, mask, 2), False)
    opened = await open_cycles(dut, 100)
    assert opened == 0, f"gate open on {opened} of 100 cycles after the CPE left"


# ----------------------------------------------------------------------------
# pytest entry
# ----------------------------------------------------------------------------
@pytest.mark.parametrize("build", ["large", "small"])
def test_ls_gate(build):
    parameters = mrx_runner.LARGE if build == "large" else mrx_runner.SMALL
    mrx_runner.run(
        toplevel="mrx_ls",
        sources=SOURCES,
        test_module=sys.modules[__name__],
        build_name=f"ls_{build}",
        parameters=parameters,
        checkers=CHECKERS,
        testcase=["ls_links_wake_idle_unit", "ls_read_wakes_idle_unit", "ls_cpe_held_for_equalizer"],
    )
