# ============================================================================
# test_top_reset.py : top-level tests of the reset tree and quiet ports
# ============================================================================

import os
import random
import sys
from pathlib import Path

import numpy as np
import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent))
sys.path.insert(0, str(HERE))

import cocotb  # noqa: E402
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer  # noqa: E402

import test_top as top  # noqa: E402
import test_top_dma as tdma  # noqa: E402
import test_top_review as review  # noqa: E402
import top_env  # noqa: E402
from model.channel import ChannelConfig  # noqa: E402
from model.firmware import UNIT_FE  # noqa: E402

SEED = top.SEED

# Reset latencies of both domains, from the Malambo-RX Interface Datasheet,
# section 2.3, in cycles of the domain's own clock
RELEASE_CYCLES = 3
EVT_APB_ERROR = 17
UNMAPPED = 0x000FF0

# Writes at a core reset
CORE_HALF_PS = top_env.CORE_PERIOD_NS * 500
WRITE_TRIALS = 192
WRITE_LEAD_CYCLES = (5, 10)
WRITE_RESET_CYCLES = (1, 2)
READ_AFTER_CYCLES = 12

# An acknowledge raised just before the clk edge that clears it still
# crosses the two synchronizer flops and the response register of the
# bridge, so a transfer performed before the reset can end without PSLVERR
# up to three pclk cycles after that edge, half a clk period after rst_n falls.
ACK_CROSSING_PCLK = 3

# Unit status words that read zero after reset (interface datasheet,
# sections 6.3 and 10.1.2 to 10.10.5), as (unit, first word, last word).
# LANES of mrx_fe is checked apart, because its reset value is not zero.
STATUS_WORDS = (
    ("fe", 0, 14),
    ("sync", 0, 15),
    ("cp", 0, 5),
    ("fft", 0, 15),
    ("map", 0, 15),
    ("ls", 0, 15),
    ("tfit", 0, 15),
    ("ffit", 0, 15),
    ("eq", 0, 15),
    ("llr", 0, 15),
)
FE_STATUS_LANES = 15
LANE_RESET_CYCLES = (1, 2, 3, 4)


def core_ports(dut):
    """The outputs under the core quiet reset, as one tuple."""
    return (
        int(dut.s_axis_ant_tready.value),
        int(dut.m_axis_llr_tvalid.value),
        int(dut.m_axi_awvalid.value),
        int(dut.m_axi_wvalid.value),
        int(dut.m_axi_bready.value),
        int(dut.irq.value),
        int(dut.rf_gain.value),
        int(dut.rf_ant_en.value),
    )


QUIET = (0, 0, 0, 0, 0, 0, 0, 0)


async def settle():
    """Let combinational outputs follow a reset written at a falling edge."""
    await Timer(100, unit="ps")


async def core_pulse(dut, length, cycles):
    """Hold rst_n low for length clk cycles, starting at a falling edge, and
    return the core port outputs of cycles 0 to cycles - 1, read in the
    middle of each cycle (cycle 0 is the first with rst_n low)."""
    seen = []
    for cycle in range(cycles):
        await FallingEdge(dut.clk)
        if cycle == 0:
            dut.rst_n.value = 0
        if cycle == length:
            dut.rst_n.value = 1
        await settle()
        seen.append(core_ports(dut))
    return seen


async def raise_outputs(env):
    """Put a gain word, every RF enable and irq up, so the reset has something
    to clear."""
    regs = env.regs
    await env.firmware.write(regs["RF_GAIN"], 0x5A)
    await env.firmware.write(regs["RF_ANT_EN"], (1 << env.num_ant) - 1)
    await env.firmware.write(regs["EVENT_MASK"], 1 << EVT_APB_ERROR)
    await env.firmware.read(UNMAPPED, error_expected=True)
    await ClockCycles(env.dut.clk, 8)
    dut = env.dut
    assert int(dut.rf_gain.value) == 0x5A, "RF_GAIN not on rf_gain"
    assert int(dut.rf_ant_en.value) == (1 << env.num_ant) - 1, "RF_ANT_EN not on rf_ant_en"
    assert int(dut.irq.value) == 1, "irq not raised by APB_ERROR"


def lanes_after_reset(num_ant):
    """LANES after rst_n: every present lane running and powered up."""
    present = (1 << num_ant) - 1
    return present | present << 8


async def core_reset_pulse(dut, length):
    """rst_n low for length clk cycles, from a falling edge."""
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, length)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1


def noise_samples(num_ant, count, seed):
    rng = np.random.default_rng(seed)
    shape = (num_ant, count)
    return np.round(rng.normal(0, 900, shape)) + 1j * np.round(rng.normal(0, 900, shape))


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
@top.top_test
async def core_reset_latency(dut):
    """rst_n for one, two and five cycles: every output under the quiet reset
    is at its reset value from the first cycle with rst_n low through the
    third cycle after it, and the antenna inputs are ready again in the
    fourth, the first normal cycle."""
    env = top.TopEnv(dut, memory=False)
    await env.reset()
    ready = (1 << env.num_ant) - 1
    for length in (1, 2, 5):
        await raise_outputs(env)
        top.sample_reset("core_one_cycle" if length == 1 else "core")
        seen = await core_pulse(dut, length, length + RELEASE_CYCLES + 2)
        for cycle in range(length + RELEASE_CYCLES):
            assert seen[cycle] == QUIET, f"rst_n of {length}: cycle {cycle} not quiet: {seen[cycle]}"
        first = seen[length + RELEASE_CYCLES]
        assert first[0] == ready, f"rst_n of {length}: tready {first[0]:#x} in the first normal cycle"
        assert first[1:] == QUIET[1:], f"rst_n of {length}: outputs {first} in the first normal cycle"
        await top.apb_ok_first_cycle(env, dut.pclk)


@top.top_test
async def apb_reset_latency(dut):
    """presetn for one and four cycles with an access offered in the first
    cycle after it: PREADY and PSLVERR stay low through the third cycle after
    presetn, and the access then completes without error."""
    env = top.TopEnv(dut, memory=False)
    await env.reset()
    for length in (1, 4):
        await env.firmware.read(env.regs["VERSION"])
        top.sample_reset("apb")
        responses = []

        async def watch():
            while True:
                await FallingEdge(dut.pclk)
                responses.append((int(dut.s_apb_pready.value), int(dut.s_apb_pslverr.value)))

        await RisingEdge(dut.pclk)
        watcher = cocotb.start_soon(watch())
        dut.presetn.value = 0
        await ClockCycles(dut.pclk, length)
        dut.presetn.value = 1
        await top.apb_ok_first_cycle(env, dut.pclk)
        watcher.cancel()
        quiet = responses[: length + RELEASE_CYCLES]
        assert quiet == [(0, 0)] * len(quiet), f"presetn of {length}: response while quiet: {quiet}"
        assert (1, 1) not in responses, f"presetn of {length}: PSLVERR on the first access"


@top.top_test
async def one_cycle_reset_address_held(dut):
    """A one-cycle rst_n while the DMA holds AWVALID against AWREADY low: the
    address is withdrawn in that cycle and never accepted, AWREADY rising
    during the release takes nothing, and records written after the reset
    are complete and in place."""
    env = top.TopEnv(dut)
    await env.reset()
    ring = 64 * 1024
    await tdma.dma_setup(env, tdma.RING_BASE, ring, 0, 0)
    aw = env.memory.write_if.aw_channel
    aw.pause = True
    frame = tdma.report_frame(top.frame_size(), env.num_layer, [7] * 6)
    stream, sync = top.make_stream(env, [frame], [ChannelConfig(profile="pedestrian", snr_db=30, seed=SEED)])
    await top.start_acquisition(env, stream, sync)
    env.feed(stream.received)
    for _ in range(4 * stream.received.shape[1] * 2):
        await RisingEdge(dut.clk)
        if int(dut.m_axi_awvalid.value):
            break
    else:
        raise AssertionError("AWVALID never rose")
    await ClockCycles(dut.clk, 5)
    assert int(dut.m_axi_awvalid.value) == 1 and int(dut.m_axi_awready.value) == 0

    # AWREADY rises in the second cycle of the release
    top.sample_reset("core_one_cycle")
    handshakes = []

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            if int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value):
                handshakes.append("AW")
            if int(dut.m_axi_wvalid.value) and int(dut.m_axi_wready.value):
                handshakes.append("W")

    watcher = cocotb.start_soon(watch())
    seen = []
    for cycle in range(RELEASE_CYCLES + 3):
        await FallingEdge(dut.clk)
        if cycle == 0:
            dut.rst_n.value = 0
        if cycle == 1:
            dut.rst_n.value = 1
        if cycle == 2:
            aw.pause = False
        await settle()
        seen.append(core_ports(dut))
    for cycle in range(1 + RELEASE_CYCLES):
        assert seen[cycle][2:5] == (0, 0, 0), f"AXI valid or BREADY in cycle {cycle} of the reset: {seen[cycle]}"
    await ClockCycles(dut.clk, 200)
    assert handshakes == [], f"handshakes after the reset, before the DMA was enabled again: {handshakes}"
    watcher.cancel()

    # traffic after the reset, every record in place
    env.sink.clear()
    env.packets = []
    await tdma.dma_setup(env, tdma.RING_BASE, ring, 0, 0)
    monitor = tdma.AxiMonitor(dut, tdma.RING_BASE, ring)
    frame = tdma.report_frame(top.frame_size(), env.num_layer, [7] * 4)
    links = tdma.link_monitors(dut, env)
    stream, packets = await top.run_frames(env, [frame], [ChannelConfig(profile="pedestrian", snr_db=30, seed=SEED + 1)])
    expected, _ = await tdma.expected_from_models(env, packets, stream, 0, 0, links)
    await tdma.dma_idle(env, len(expected))
    found, _ = await tdma.read_ring(env, tdma.RING_BASE, ring)
    assert not tdma.match(found, expected)
    assert monitor.responses and all(response == 0 for response in monitor.responses), "error response after the reset"
    monitor.stop()


# ----------------------------------------------------------------------------
# Each reset alone, then LLRs against the model
# ----------------------------------------------------------------------------
@top.top_test
async def core_reset_then_model(dut):
    """rst_n alone for 20 cycles in the middle of a frame, with LLRs leaving
    and the APB idle. A fresh acquisition follows, and every LLR of its frame
    equals the bit-true model."""
    env = top.TopEnv(dut, memory=False)
    await env.reset()
    frame = top.default_frame(top.frame_size(), env.num_layer)
    stream, sync = top.make_stream(env, [frame], [ChannelConfig(snr_db=30, seed=SEED)])
    await top.start_acquisition(env, stream, sync)
    env.feed(stream.received)
    await RisingEdge(dut.m_axis_llr_tvalid)
    await ClockCycles(dut.clk, 8)

    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 20)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await top.apb_ok_first_cycle(env, dut.pclk)

    env.packets = []
    frame = top.default_frame(top.frame_size(), env.num_layer, bursts=(3, 2))
    stream, packets = await top.run_frames(env, [frame], [ChannelConfig(snr_db=30, seed=SEED + 7)])
    shift = env.frame_shift(frame)
    await top.check_against_bittrue(env, packets, stream, stream.frames[0], shift, env.llr_shift, env.noise_floor)


@top.top_test
async def apb_reset_then_model(dut):
    """presetn alone, once after an odd and once after an even number of
    transfers, while a frame is received: the first access after each reset
    is served, and every LLR of the frame equals the bit-true model."""
    env = top.TopEnv(dut, memory=False)
    await env.reset()
    frame = top.default_frame(top.frame_size(), env.num_layer)
    stream, sync = top.make_stream(env, [frame], [ChannelConfig(snr_db=30, seed=SEED)])
    await top.start_acquisition(env, stream, sync)
    env.feed(stream.received)
    await ClockCycles(dut.clk, 4 * stream.received.shape[1] * 2 // 3)

    for transfers in (1, 2):
        for _ in range(transfers):
            await env.firmware.read(env.regs["VERSION"])
        await RisingEdge(dut.pclk)
        dut.presetn.value = 0
        await ClockCycles(dut.pclk, 7)
        dut.presetn.value = 1
        await top.apb_ok_first_cycle(env, dut.pclk)
    watchdog = cocotb.start_soon(env.watchdog(8 * stream.received.shape[1]))
    packets = await env.collect(top.data_symbol_count(frame), top.modulation_lookup([frame]))
    watchdog.cancel()
    shift = env.frame_shift(frame)
    await top.check_against_bittrue(env, packets, stream, stream.frames[0], shift, env.llr_shift, env.noise_floor)


# ----------------------------------------------------------------------------
# Writes that meet a core reset
# ----------------------------------------------------------------------------
@top.top_test
async def apb_write_at_core_reset(dut):
    """RF_GAIN writes posted 5 to 10 clk cycles before rst_n falls for one
    or two clk cycles, at the pclk period of MRX_APB_PERIOD_NS. No write ends
    with PSLVERR, because a request that meets the reset is withdrawn and
    issued again. A write that ends after rst_n falls must be performed,
    unless it ended while an acknowledge from before the reset could still be
    crossing, when the reset may have cleared it. A write that would end with
    PSLVERR must leave RF_GAIN at its reset value 0 after the reset."""
    period = float(os.environ.get("MRX_APB_PERIOD_NS", top_env.APB_PERIOD_NS))

    # The environment starts pclk from this module value
    top_env.APB_PERIOD_NS = period
    env = top.TopEnv(dut, memory=False)
    await env.reset()
    rng = random.Random(SEED * 1000 + round(period * 10))
    address = env.regs["RF_GAIN"]
    failures = []
    outcomes = {"error": 0, "done before": 0, "done after": 0}

    for trial in range(WRITE_TRIALS):
        word = rng.randrange(1, 256)
        lead = rng.randint(*WRITE_LEAD_CYCLES)
        length = rng.choice(WRITE_RESET_CYCLES)
        await ClockCycles(dut.pclk, 2)
        await ClockCycles(dut.clk, rng.randrange(1, 9))

        # posted at a clk edge and driven from the next pclk edge, as the
        # firmware model's master does, so the setup phase is sampled one to
        # two pclk cycles after the post
        await FallingEdge(dut.clk)
        posted = cocotb.utils.get_sim_time("ps")

        ended_at = []

        async def issue():
            await RisingEdge(dut.pclk)
            result = await review.apb_transfer(dut, address, write=True, data=word)
            ended_at.append(cocotb.utils.get_sim_time("ps"))
            return result

        transfer = cocotb.start_soon(issue())
        await ClockCycles(dut.clk, lead)
        fall = cocotb.utils.get_sim_time("ps") + round(CORE_HALF_PS)
        await core_reset_pulse(dut, length)
        _, error, _ = await transfer
        await ClockCycles(dut.clk, READ_AFTER_CYCLES)
        gain = await env.firmware.read(address)

        # apb_transfer returns half a pclk period after the completing edge
        ended = ended_at[0] - round(period * 500) - fall
        if error:
            outcomes["error"] += 1
            allowed = {0}
        elif ended < 0:
            outcomes["done before"] += 1
            allowed = {0}
        else:
            outcomes["done after"] += 1
            allowed = {0, word} if ended <= ACK_CROSSING_PCLK * period * 1000 + CORE_HALF_PS else {word}
        if gain not in allowed:
            failures.append(
                (
                    not error,
                    f"trial {trial}: write {word:#x} posted {(fall - posted) / 1000:.1f} ns before rst_n of {length}, "
                    f"PSLVERR {int(error)}, ended {ended / 1000:+.1f} ns from the fall, RF_GAIN {gain:#x}",
                )
            )

    text = ", ".join(f"{name} {count}" for name, count in outcomes.items())
    dut._log.info("pclk %.1f ns, %d writes: %s", period, WRITE_TRIALS, text)
    assert outcomes["done after"], "no write ended after rst_n fell, so the case was not reached"
    # A request that meets the indication is withdrawn and issued again, and
    # PSLVERR needs 16 pclk cycles of the indication, far longer than a reset
    # of one or two clk cycles keeps it high
    assert not outcomes["error"], f"{outcomes['error']} writes ended with PSLVERR at a reset of {WRITE_RESET_CYCLES} clk cycles"
    failures.sort()
    assert not failures, f"{len(failures)} of {WRITE_TRIALS} writes: " + "; ".join(text for _, text in failures[:6])


# ----------------------------------------------------------------------------
# Status words after reset
# ----------------------------------------------------------------------------
@top.top_test
async def status_after_power_up(dut):
    """Power-up from random initial state with both resets held, then every
    unit status word read before any sample arrives: zero, except LANES,
    which shows every present lane running and powered up."""
    env = top.TopEnv(dut, memory=False)
    await env.reset()
    wrong = []
    for name, first, last in STATUS_WORDS:
        unit = top_env.UNIT_NAMES.index(name)
        for index in range(first, last + 1):
            value = await env.firmware.unit_status(unit, index)
            if value:
                wrong.append(f"{name} word {index} {value:#010x}")
    lanes = await env.firmware.unit_status(UNIT_FE, FE_STATUS_LANES)
    if lanes != lanes_after_reset(env.num_ant):
        wrong.append(f"fe LANES {lanes:#x}, expected {lanes_after_reset(env.num_ant):#x}")
    assert not wrong, "status words not at their reset value: " + ", ".join(wrong)


@top.top_test
async def lanes_after_short_reset(dut):
    """Antenna 1 powered down through ANT_ACTIVE while samples flow on every
    antenna, then rst_n for one to four clk cycles. Right after the reset,
    LANES shows every present lane running and powered up, and ANT_STATUS
    shows A ones in REQUEST, APPLIED and SELECTED."""
    env = top.TopEnv(dut, memory=False)
    await env.reset()
    regs = env.regs
    present = (1 << env.num_ant) - 1
    allowed = present & ~0b10
    wrong = []
    for length in LANE_RESET_CYCLES:
        env.feed(noise_samples(env.num_ant, 4000, SEED + length))
        await env.firmware.write(regs["ANT_ACTIVE"], allowed)
        for _ in range(50):
            status = await env.firmware.read(regs["ANT_STATUS"])
            if regs.get("ANT_STATUS", "APPLIED", status) == allowed:
                break
        else:
            raise AssertionError(f"antenna 1 not powered down, ANT_STATUS {status:#x}")
        await ClockCycles(dut.clk, 400)
        assert not env.fed.is_set(), "samples ran out before the reset"

        await core_reset_pulse(dut, length)
        lanes = await env.firmware.unit_status(UNIT_FE, FE_STATUS_LANES)
        status = await env.firmware.read(regs["ANT_STATUS"])
        if lanes != lanes_after_reset(env.num_ant):
            wrong.append(f"rst_n of {length}: LANES {lanes:#x}, expected {lanes_after_reset(env.num_ant):#x}")
        masks = [regs.get("ANT_STATUS", field, status) for field in ("REQUEST", "APPLIED", "SELECTED")]
        if masks != [present] * 3:
            wrong.append(f"rst_n of {length}: ANT_STATUS {status:#x}")
    assert not wrong, "; ".join(wrong)


# ----------------------------------------------------------------------------
# pytest entries
# ----------------------------------------------------------------------------
def run_reset(testcase, build, fft_log2=7):
    top.run_top(testcase, build, fft_log2, module=sys.modules[__name__])


@pytest.mark.parametrize("build", top.BUILDS)
def test_core_reset_latency(build):
    run_reset("core_reset_latency", build)


@pytest.mark.parametrize("build", top.BUILDS)
def test_apb_reset_latency(build):
    run_reset("apb_reset_latency", build)


@pytest.mark.parametrize("build", top.BUILDS)
def test_one_cycle_reset_address_held(build):
    run_reset("one_cycle_reset_address_held", build, 8)


@pytest.mark.parametrize("build", top.BUILDS)
def test_core_reset_then_model(build):
    run_reset("core_reset_then_model", build)


@pytest.mark.parametrize("build", top.BUILDS)
def test_apb_reset_then_model(build):
    run_reset("apb_reset_then_model", build)


WRITE_CASES = [("large", period) for period in ("4.3", "7.7", "10.1")] + [("small", "10.1")]


@pytest.mark.parametrize("build,period", WRITE_CASES)
def test_apb_write_at_core_reset(build, period):
    top.run_top("apb_write_at_core_reset", build, 7, extra_env={"MRX_APB_PERIOD_NS": period}, module=sys.modules[__name__])


@pytest.mark.parametrize("build", top.BUILDS)
def test_status_after_power_up(build):
    run_reset("status_after_power_up", build)


@pytest.mark.parametrize("build", top.BUILDS)
def test_lanes_after_short_reset(build):
    run_reset("lanes_after_short_reset", build)
