# ============================================================================
# test_fe.py : mrx_fe unit tests against the NumPy model
# ============================================================================

import os
import sys
from pathlib import Path

import numpy as np
import pytest

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "lib"))

import mrx_bench  # noqa: E402
import model_fe  # noqa: E402

# ----------------------------------------------------------------------------
# Constants
# ----------------------------------------------------------------------------
ROTATION_BOUND = 2.0
EVT_DC_CLIP = 18


def signed16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


def unpack(word):
    return complex(signed16(word), signed16(word >> 16))


def pack(sample):
    return (int(sample.real) & 0xFFFF) | ((int(sample.imag) & 0xFFFF) << 16)


def word(bus, index):
    return (int(bus.value) >> (32 * index)) & 0xFFFFFFFF


def set_cfg(dut, dc_enable=1, dc_shift=6, power_log2=4, freq=0):
    dut.cfg_dc_enable.value = dc_enable & 1
    dut.cfg_dc_shift.value = dc_shift & 0xF
    dut.cfg_power_log2.value = power_log2 & 0xF
    dut.cfg_nco_freq.value = freq & 0xFFFFFFFF


class Harness:
    """Drives the antenna streams and records every output beat and event."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.num_ant = len(dut.s_axis_ant_tvalid)
        self.rng = np.random.default_rng(seed)
        self.queues = [[] for _ in range(self.num_ant)]
        self.accepted = [[] for _ in range(self.num_ant)]
        self.accept_cycle = [[] for _ in range(self.num_ant)]
        self.beats = []
        self.events = np.zeros(32, dtype=int)
        self.stall_cycles = np.zeros(self.num_ant, dtype=int)
        self.cycle = 0
        self.gate_cycles = np.zeros(self.num_ant + 1, dtype=int)
        self.release_cycle = None
        self.at_cycle = {}

    def offer(self, ant, samples, starts):
        self.queues[ant].extend(zip(starts, samples))

    async def drive(self):
        dut = self.dut
        while True:
            valid = 0
            data = 0
            for ant in range(self.num_ant):
                queue = self.queues[ant]
                if queue and queue[0][0] <= self.cycle:
                    valid |= 1 << ant
                    data |= pack(queue[0][1]) << (32 * ant)
            dut.s_axis_ant_tvalid.value = valid
            dut.s_axis_ant_tdata.value = data
            if self.release_cycle == self.cycle:
                dut.rst_n.value = 1
            await ReadOnly()
            ready = int(dut.s_axis_ant_tready.value)
            reset_low = int(dut.rst_n.value) == 0
            if reset_low:
                assert ready == 0, "tready high during reset"
            await RisingEdge(dut.clk)
            self.cycle += 1
            action = self.at_cycle.pop(self.cycle, None)
            if action is not None:
                action()
            for ant in range(self.num_ant):
                if valid >> ant & 1:
                    if ready >> ant & 1:
                        self.accepted[ant].append(self.queues[ant].pop(0)[1])
                        self.accept_cycle[ant].append(self.cycle)
                    elif not reset_low:
                        self.stall_cycles[ant] += 1

    async def monitor(self):
        dut = self.dut
        reset_sampled = True
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if reset_sampled:
                assert int(dut.fe_valid.value) == 0, "fe_valid after a reset edge"
            reset_sampled = int(dut.rst_n.value) == 0
            if reset_sampled:
                continue
            events = int(dut.events.value)
            for bit in range(32):
                if events >> bit & 1:
                    self.events[bit] += 1
            gates = int(dut.gate_en.value)
            for bit in range(self.num_ant + 1):
                self.gate_cycles[bit] += gates >> bit & 1
            if int(dut.fe_valid.value):
                self.beats.append(
                    (
                        int(dut.fe_index.value),
                        int(dut.fe_ant.value),
                        unpack(int(dut.fe_data.value)),
                        int(dut.fe_running.value),
                        self.cycle,
                    )
                )

    def lockstep(self, count, period=4, jitter=3, first=0, antennas=None, amplitude=8000, dc=None):
        """Random samples for every antenna, sample j offered near cycle first + period*j."""
        antennas = range(self.num_ant) if antennas is None else antennas
        streams = {}
        for ant in antennas:
            offset = complex(*(dc[ant] if dc else (0, 0)))
            values = self.rng.integers(-amplitude, amplitude + 1, size=(count, 2))
            samples = [complex(int(i), int(q)) + offset for i, q in values]
            starts, last = [], first - 1
            for j in range(count):
                start = max(last + 1, first + period * j + int(self.rng.integers(0, jitter + 1)))
                starts.append(start)
                last = start
            self.offer(ant, samples, starts)
            streams[ant] = samples
        return streams

    async def drain(self, idle_cycles=40, limit=20000):
        waited = 0
        while any(self.queues) and waited < limit:
            await RisingEdge(self.dut.clk)
            waited += 1
        await ClockCycles(self.dut.clk, idle_cycles)


async def start(dut, seed, watchdog_cycles, active=None, **cfg):
    """Clock, watchdog and reset through mrx_bench, with the harness running from reset."""
    harness = Harness(dut, seed)
    idle = {
        "scan_enable": 0,
        "sync_nco_valid": 0,
        "sync_nco_delta": 0,
        "s_axis_ant_tvalid": 0,
        "pm_ant_active": (1 << harness.num_ant) - 1 if active is None else active,
    }
    set_cfg(dut, **cfg)
    await mrx_bench.start(dut, watchdog_cycles, reset_cycles=5, idle=idle)
    cocotb.start_soon(harness.drive())
    cocotb.start_soon(harness.monitor())
    return harness


def check_order(beats, expected_mask=None):
    """Sample k of every running antenna leaves, in ascending antenna order, before k+1."""
    groups = {}
    order = []
    for index, ant, _, running, _ in beats:
        if index not in groups:
            order.append(index)
            groups[index] = []
        groups[index].append((ant, running))
    assert order == sorted(order), "sample indices out of order"
    for position in range(1, len(beats)):
        previous, current = beats[position - 1], beats[position]
        if current[0] == previous[0]:
            assert current[1] > previous[1], f"antennas out of order at index {current[0]}"
        else:
            assert current[0] > previous[0], f"index {current[0]} after {previous[0]}"
    for index, members in groups.items():
        ants = [ant for ant, _ in members]
        for ant, running in members:
            assert running >> ant & 1, f"beat of antenna {ant} outside fe_running at {index}"
        if expected_mask is not None:
            expected = [a for a in range(8) if expected_mask >> a & 1]
            assert ants == expected, f"index {index} has antennas {ants}, expected {expected}"
    return groups


def check_data(beats, reference, freq, bound=ROTATION_BOUND):
    """Every beat equals the model's DC-removed sample rotated by the NCO angle of its index."""
    worst = 0.0
    for index, ant, data, _, _ in beats:
        assert index < len(reference[ant]), f"index {index} beyond the samples of antenna {ant}"
        expected = model_fe.rotate(reference[ant][index], model_fe.nco_angle(index, freq))
        error = max(abs(data.real - expected.real), abs(data.imag - expected.imag))
        worst = max(worst, error)
        assert error <= bound, f"antenna {ant} index {index}: {data} expected {expected:.2f}"
    return worst


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
@cocotb.test()
async def lockstep_stream(dut):
    """All antennas at one sample per four clocks, with jitter, DC removal, NCO and power meter."""
    seed = int(os.environ.get("MRX_SEED", "1"))
    freq = 0x0123_4567
    dc_shift, power_log2 = 5, 4
    harness = await start(dut, seed, 30000, dc_enable=1, dc_shift=dc_shift, power_log2=power_log2, freq=freq)
    num_ant = harness.num_ant
    count = 600
    dc = [(1500, -700), (-300, 2500), (0, 0), (4000, 4000)]
    streams = harness.lockstep(count, dc=dc)
    await harness.drain()
    reference, clips = {}, 0
    for ant in range(num_ant):
        assert harness.accepted[ant] == streams[ant], f"antenna {ant} lost or reordered input"
        out, clip_flags, dcs = model_fe.dc_remove(streams[ant], True, dc_shift)
        reference[ant] = out
        clips += sum(clip_flags)
        status_dc = word(dut.sts_dc, ant)
        assert (signed16(status_dc), signed16(status_dc >> 16)) == dcs[-1], f"DC status of antenna {ant}"
        means = model_fe.power_windows(out, power_log2)
        assert word(dut.sts_power, ant) == means[-1], f"power of antenna {ant}"
        assert word(dut.sts_accepted, ant) == count
    groups = check_order(harness.beats, (1 << num_ant) - 1)
    assert len(groups) == count, f"{len(groups)} sample periods, expected {count}"
    worst = check_data(harness.beats, reference, freq)
    assert harness.events[EVT_DC_CLIP] == clips
    assert int(dut.sts_index.value) == count
    dut._log.info(f"worst rotation error {worst:.2f} LSB")


@cocotb.test()
async def full_rate_no_bubbles(dut):
    """Every lane holding data, the derotator carries one sample per clock without bubbles."""
    seed = int(os.environ.get("MRX_SEED", "1")) + 1
    harness = await start(dut, seed, 20000, dc_enable=0, freq=0x4000_0000)
    num_ant = harness.num_ant
    count = 400
    streams = harness.lockstep(count, period=4, jitter=0)
    await harness.drain()
    reference = {ant: streams[ant] for ant in range(num_ant)}
    check_order(harness.beats, (1 << num_ant) - 1)
    check_data(harness.beats, reference, 0x4000_0000)
    assert sum(harness.stall_cycles) == 0, "stall at the nominal rate"
    # Period of the output after the start-up beats, against one beat per clock for 4 lanes
    cycles = [beat[4] for beat in harness.beats]
    span = cycles[-1] - cycles[num_ant * 4]
    beats = len(cycles) - 1 - num_ant * 4
    expected = beats * 4 // num_ant
    assert span <= expected + 8, f"{beats} beats took {span} cycles, expected about {expected}"


@cocotb.test()
async def backpressure_and_stall(dut):
    """One antenna runs ahead, fills its lane and stalls, and no sample is lost."""
    seed = int(os.environ.get("MRX_SEED", "1")) + 2
    harness = await start(dut, seed, 20000, dc_enable=0, freq=0)
    num_ant = harness.num_ant
    count = 80
    streams = harness.lockstep(count, period=1, jitter=0, antennas=[0])
    others = harness.lockstep(count, period=4, jitter=2, first=200, antennas=range(1, num_ant))
    streams.update(others)
    await ClockCycles(dut.clk, 150)
    assert len(harness.accepted[0]) == 16, f"lane 0 took {len(harness.accepted[0])} samples, expected 16"
    assert not harness.beats, "output before every running lane had a sample"
    stalled = harness.stall_cycles[0]
    assert stalled > 100
    assert harness.events[0] == stalled, f"STALL0 counted {harness.events[0]} of {stalled} stalled cycles"
    await harness.drain()
    for ant in range(num_ant):
        assert harness.accepted[ant] == streams[ant]
    check_order(harness.beats, (1 << num_ant) - 1)
    check_data(harness.beats, streams, 0)
    assert harness.events[0] == harness.stall_cycles[0]
    for ant in range(1, num_ant):
        assert harness.events[ant] == harness.stall_cycles[ant]


@cocotb.test()
async def nco_tone_derotation(dut):
    """A tone at the NCO frequency leaves as a constant."""
    seed = int(os.environ.get("MRX_SEED", "1")) + 3
    cycles_per_sample = 0.0371
    freq = int(round(cycles_per_sample * 2**32))
    harness = await start(dut, seed, 20000, dc_enable=0, freq=freq)
    count = 300
    amplitude = 12000
    samples = model_fe.tone(amplitude, cycles_per_sample, count, phase=0.1)
    for ant in range(harness.num_ant):
        harness.offer(ant, samples, [4 * j for j in range(count)])
    await harness.drain()
    expected = amplitude * np.exp(2j * np.pi * 0.1)
    assert len(harness.beats) == count * harness.num_ant
    # Sample rounding is 0.7 LSB and the 32-bit phase rounded to 16 bits adds
    # up to pi/65536 of the amplitude, so the bound is the rotator's plus 2.
    bound = ROTATION_BOUND + 2
    for index, ant, data, _, _ in harness.beats:
        error = max(abs(data.real - expected.real), abs(data.imag - expected.imag))
        assert error <= bound, f"index {index} antenna {ant}: {data} expected {expected:.1f}"


@cocotb.test()
async def dc_shift_change(dut):
    """DC_SHIFT changes while the lane is idle and gated, and again inside a burst.

    Each lane registers the field, so a sample uses the word presented on the
    clock it is accepted. Outputs must match the model with that shift per sample.
    """
    seed = int(os.environ.get("MRX_SEED", "1")) + 8
    first_shift, second_shift, third_shift = 2, 6, 4
    harness = await start(dut, seed, 20000, active=0b1, dc_enable=1, dc_shift=first_shift, power_log2=3)
    offsets = harness.rng.integers(-4000, 4000, size=2)
    values = harness.rng.integers(-2000, 2000, size=(240, 2))
    samples = [complex(int(i) + int(offsets[0]), int(q) + int(offsets[1])) for i, q in values]
    harness.offer(0, samples[:80], list(range(80)))
    await harness.drain()
    set_cfg(dut, dc_enable=1, dc_shift=second_shift, power_log2=3)
    await ClockCycles(dut.clk, 20)
    start_cycle = harness.cycle + 4
    harness.offer(0, samples[80:], list(range(start_cycle, start_cycle + 160)))
    change = start_cycle + 80
    harness.at_cycle[change] = lambda: set_cfg(dut, dc_enable=1, dc_shift=third_shift, power_log2=3)
    change_edge = change + 1
    await harness.drain()
    shifts = [first_shift] * 80
    shifts += [second_shift if cycle < change_edge else third_shift for cycle in harness.accept_cycle[0][80:]]
    assert third_shift in shifts[160:], "the change inside the burst came after the last sample"
    out, _, _ = model_fe.dc_remove(harness.accepted[0], True, shifts)
    check_data(harness.beats, {0: out}, 0)


@cocotb.test()
async def dc_clip_single_lane(dut):
    """One active antenna, a DC step that saturates the output, clip events and power against the model."""
    seed = int(os.environ.get("MRX_SEED", "1")) + 4
    dc_shift, power_log2 = 3, 3
    harness = await start(dut, seed, 20000, active=0b1, dc_enable=1, dc_shift=dc_shift, power_log2=power_log2)
    samples = [complex(30000, -30000)] * 60 + [complex(-32768, 32767)] * 10
    samples += [complex(int(v), 0) for v in harness.rng.integers(-3000, 3000, size=90)]
    harness.offer(0, samples, list(range(len(samples))))
    await harness.drain()
    out, clips, _ = model_fe.dc_remove(samples, True, dc_shift)
    assert sum(clips) > 0
    assert harness.events[EVT_DC_CLIP] == sum(clips)
    assert [b[1] for b in harness.beats] == [0] * len(samples)
    check_data(harness.beats, {0: out}, 0)
    assert word(dut.sts_power, 0) == model_fe.power_windows(out, power_log2)[-1]


@cocotb.test()
async def power_down_and_up(dut):
    """A powered-down antenna gets no enabled lane cycle and resumes at the right sample index."""
    seed = int(os.environ.get("MRX_SEED", "1")) + 5
    freq = 0x0765_4321
    harness = await start(dut, seed, 40000, dc_enable=0, freq=freq)
    num_ant = harness.num_ant
    target = num_ant - 1
    all_mask = (1 << num_ant) - 1
    count = 700
    streams = harness.lockstep(count, period=4, jitter=3)
    await ClockCycles(dut.clk, 600)
    dut.pm_ant_active.value = all_mask & ~(1 << target)
    await ClockCycles(dut.clk, 4)
    gate_before = harness.gate_cycles[target + 1]
    accepted_before = len(harness.accepted[target])
    await ClockCycles(dut.clk, 800)
    assert harness.gate_cycles[target + 1] == gate_before, "powered-down lane gate was enabled"
    assert len(harness.accepted[target]) > accepted_before + 150, "powered-down antenna stopped taking samples"
    assert int(dut.s_axis_ant_tready.value) >> target & 1
    dut.pm_ant_active.value = all_mask
    await harness.drain()
    check_order(harness.beats)
    check_data(harness.beats, streams, freq)
    indices = sorted(b[0] for b in harness.beats if b[1] == target)
    missing = sorted(set(range(count)) - set(indices))
    assert missing, "the powered-down antenna produced every sample"
    gap = missing[-1] - missing[0] + 1
    assert gap == len(missing), "antenna left and joined more than once"
    assert indices[-1] == count - 1
    assert len(harness.beats) == count * num_ant - len(missing)


@cocotb.test()
async def power_up_behind(dut):
    """An antenna whose source lags the others returns behind the barrier and drops its late samples."""
    seed = int(os.environ.get("MRX_SEED", "1")) + 7
    harness = await start(dut, seed, 40000, dc_enable=0, freq=0x0333_3333)
    num_ant = harness.num_ant
    target = num_ant - 1
    all_mask = (1 << num_ant) - 1
    count = 600
    lag = 10
    streams = harness.lockstep(count, period=4, jitter=1, antennas=range(num_ant - 1))
    streams.update(harness.lockstep(count, period=4, jitter=1, first=4 * lag, antennas=[target]))
    await ClockCycles(dut.clk, 500)
    dut.pm_ant_active.value = all_mask & ~(1 << target)
    await ClockCycles(dut.clk, 600)
    dut.pm_ant_active.value = all_mask
    await harness.drain()
    check_order(harness.beats)
    check_data(harness.beats, streams, 0x0333_3333)
    indices = sorted(b[0] for b in harness.beats if b[1] == target)
    missing = sorted(set(range(count)) - set(indices))
    assert missing and missing[-1] - missing[0] + 1 == len(missing), "antenna left and joined more than once"
    assert indices[-1] == count - 1, "the returning antenna never joined"
    assert all(len(harness.accepted[a]) == count for a in range(num_ant))


@cocotb.test()
async def reset_under_traffic(dut):
    """Reset in mid-stream, tready low during reset, and the first sample after reset leaves as index 0."""
    seed = int(os.environ.get("MRX_SEED", "1")) + 6
    freq = 0x0100_0000
    harness = await start(dut, seed, 20000, dc_enable=1, dc_shift=4, freq=freq)
    num_ant = harness.num_ant
    harness.lockstep(200, period=4, jitter=2)
    await ClockCycles(dut.clk, 300)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 3)
    for ant in range(num_ant):
        harness.queues[ant].clear()
    harness.beats.clear()
    first = harness.cycle + 2
    for ant in range(num_ant):
        harness.accepted[ant].clear()
    streams = harness.lockstep(100, period=4, jitter=0, first=first)
    harness.release_cycle = first
    await harness.drain()
    for ant in range(num_ant):
        assert harness.accept_cycle[ant][-100] == first + 1, "first-cycle sample after reset not accepted"
        assert harness.accepted[ant] == streams[ant]
        reference = model_fe.dc_remove(streams[ant], True, 4)[0]
        streams[ant] = reference
    check_order(harness.beats, (1 << num_ant) - 1)
    assert harness.beats[0][0] == 0 and harness.beats[0][1] == 0
    check_data(harness.beats, streams, freq)
    assert len(harness.beats) == 100 * num_ant


@cocotb.test()
async def short_reset_power_state(dut):
    """Resets of one to four cycles with an antenna powered down and DC
    removal running. pm_ant_active takes the power manager's reset value (all
    ones) on the first reset edge, as the applied mask does. In the first
    cycle after the reset every status word that reset clears reads zero and
    every antenna runs, and the first samples then leave as index 0 of every
    antenna."""
    seed = int(os.environ.get("MRX_SEED", "1")) + 9
    freq = 0x0200_0000
    dc_shift = 4
    harness = await start(dut, seed, 60000, dc_enable=1, dc_shift=dc_shift, freq=freq)
    num_ant = harness.num_ant
    all_mask = (1 << num_ant) - 1
    target = 1
    first_cycle = []

    async def watch():
        was_low = True
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            low = int(dut.rst_n.value) == 0
            if was_low and not low:
                first_cycle.append({name: int(getattr(dut, name).value) for name in (
                    "sts_dc", "sts_power", "sts_accepted", "sts_index", "sts_phase",
                    "sts_running", "sts_joining", "sts_powered", "s_axis_ant_tready")})
            was_low = low

    cocotb.start_soon(watch())
    dc = [(3000, -1200)] * num_ant
    for length in (1, 2, 3, 4):
        harness.lockstep(120, period=4, jitter=2, first=harness.cycle + 2, dc=dc)
        await ClockCycles(dut.clk, 150)
        dut.pm_ant_active.value = all_mask & ~(1 << target)
        await ClockCycles(dut.clk, 100)
        assert word(dut.sts_dc, 0) != 0, "no DC estimate before the reset"

        # Reset edges at cycles c+1 to c+length, the mask at its reset value
        # from c+1, and a new stream from the first cycle after the reset. No
        # beat is accepted at a reset edge, so the queues are swapped there.
        after = {}

        def mask_reset():
            dut.pm_ant_active.value = all_mask
            if length == 1:
                restart()

        def restart():
            for ant in range(num_ant):
                harness.queues[ant].clear()
                harness.accepted[ant].clear()
            after.update(harness.lockstep(60, period=4, jitter=1, first=harness.cycle))

        start_cycle = harness.cycle + 1
        harness.at_cycle[start_cycle] = lambda: setattr(dut.rst_n, "value", 0)
        harness.at_cycle[start_cycle + 1] = mask_reset
        if length > 1:
            harness.at_cycle[start_cycle + length] = restart
        harness.release_cycle = start_cycle + length
        await ClockCycles(dut.clk, length + 3)
        harness.beats.clear()

        seen = first_cycle[-1]
        assert seen["sts_running"] == all_mask and seen["sts_powered"] == all_mask, (
            f"reset of {length}: running 0x{seen['sts_running']:x}, powered 0x{seen['sts_powered']:x}")
        for name in ("sts_dc", "sts_power", "sts_accepted", "sts_index", "sts_phase", "sts_joining"):
            assert seen[name] == 0, f"reset of {length}: {name} 0x{seen[name]:x} in the first cycle"
        assert seen["s_axis_ant_tready"] == all_mask, f"reset of {length}: tready 0x{seen['s_axis_ant_tready']:x}"

        streams = after
        await harness.drain()
        assert int(dut.sts_joining.value) == 0
        reference = {}
        for ant in range(num_ant):
            assert harness.accepted[ant] == streams[ant]
            reference[ant] = model_fe.dc_remove(streams[ant], True, dc_shift)[0]
        check_order(harness.beats, all_mask)
        assert harness.beats[0][0] == 0, f"reset of {length}: first index {harness.beats[0][0]}"
        assert len(harness.beats) == 60 * num_ant
        check_data(harness.beats, reference, freq)
    assert len(first_cycle) >= 5


# ----------------------------------------------------------------------------
# pytest entry points
# ----------------------------------------------------------------------------
SOURCES = [
    "rtl/common/mrx_clock_gate.v",
    "rtl/common/mrx_fifo.v",
    "rtl/common/mrx_cordic.v",
    "rtl/fe/mrx_fe_lane.v",
    "rtl/fe/mrx_fe.v",
]


@pytest.mark.parametrize("num_ant", [4, 2], ids=["large", "small"])
def test_fe(num_ant):
    import mrx_runner

    mrx_runner.run(
        toplevel="mrx_fe",
        sources=SOURCES,
        test_module=sys.modules[__name__],
        build_name=f"fe_ant{num_ant}",
        parameters={"NUM_ANT": num_ant},
        checkers=["dv/sva/mrx_fe_checker.sv"],
    )
