# ============================================================================
# top_env.py : top-level environment, models glue and runner
# ============================================================================

import functools
import importlib
import itertools
import os
import random
import sys
from collections import deque
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent))
sys.path.insert(0, str(HERE.parent / "lib"))

import cocotb  # noqa: E402
from cocotb.clock import Clock  # noqa: E402
from cocotb.handle import Immediate  # noqa: E402
from cocotb.triggers import ClockCycles, Event, FallingEdge, First, Lock, RisingEdge, ValueChange, with_timeout  # noqa: E402

from model.bittrue.chain import BitTrueChain  # noqa: E402
from model.channel import ChannelConfig  # noqa: E402
from model.firmware import UNIT_FE, UNIT_SYNC, Firmware, FrameSetup, RegisterMap, SyncSetup, frame_fft_shift  # noqa: E402
from model.frame import (  # noqa: E402
    FIT_ML,
    KIND_DATA,
    MOD_BITS,
    RE_DATA,
    Frame,
    data_burst,
    ml_burst,
    skip_symbols,
    two_layer_layout,
    worked_layout,
)
from model.link import run_stream  # noqa: E402
from model.tx import sync_sequence  # noqa: E402

import cover  # noqa: E402
from cover import (  # noqa: E402
    EVENT_NAMES,
    sample_agc_enable,
    sample_agc_step,
    sample_antenna_change,
    sample_active_antennas,
    sample_apb_response,
    sample_bresp,
    sample_event,
    sample_frame,
    sample_packet,
    sample_ready,
    sample_reset,
)

REPO = HERE.parents[1]

SEED = int(os.environ.get("MRX_SEED", "1"))
CORE_PERIOD_NS = 2

# Table loads over APB take most of the simulated time of a small frame, so
# pclk runs near half the clk rate. Its period is not a multiple of clk's, so
# the phase of every pclk edge against clk drifts and the bridge sees every
# crossing. It must not be faster than clk, or the first access after a core
# reset is refused.
APB_PERIOD_NS = 4.3

EVT_STALL0 = 0
EVT_CP_DROP = 4
EVT_MAP_DROP = 5
EVT_ERASE = 7
EVT_REJECT = 8
EVT_RANK = 12
EVT_FRAME_START = 15
EVT_APB_ERROR = 17

TABLE_BASE = 0x800000
UNIT_NAMES = ("fe", "sync", "cp", "fft", "map", "ls", "tfit", "ffit", "eq", "llr")


# ----------------------------------------------------------------------------
# Sampled firmware and port watchers
# ----------------------------------------------------------------------------
class SampledFirmware(Firmware):
    """The firmware model with the register-side cover points sampled on
    every access it makes. Antenna power changes are taken from the allowed
    mask that firmware writes (ANT_ACTIVE) and from the applied mask that it
    reads (ANT_STATUS), starting from the reset state of every antenna on."""

    def __init__(self, apb, regs, num_ant):
        super().__init__(apb, regs)
        self.num_ant = num_ant
        self.applied = num_ant
        self.lock = Lock()

    # Accesses are issued one at a time. The APB master's read takes the
    # first response in its queue and drops any other, so a second read in
    # flight from another coroutine would wait forever in a loop that never
    # yields, freezing the simulation.
    async def write(self, address, word, error_expected=False):
        async with self.lock:
            await super().write(address, word, error_expected)
        sample_apb_response(bool(error_expected))
        if address == self.regs["AGC_CTRL"] and not error_expected:
            sample_agc_enable(bool(self.regs.get("AGC_CTRL", "ENABLE", word)))
        if address == self.regs["ANT_ACTIVE"] and not error_expected:
            self.sample_applied(word & ((1 << self.num_ant) - 1))

    async def read(self, address, error_expected=False):
        async with self.lock:
            value = await super().read(address, error_expected)
        sample_apb_response(bool(error_expected))
        if address == self.regs["ANT_STATUS"] and not error_expected:
            self.sample_applied(self.regs.get("ANT_STATUS", "APPLIED", value))
        return value

    def sample_applied(self, mask):
        """Power-down and power-up of antennas, from the applied mask that
        firmware reads in ANT_STATUS."""
        count = bin(mask).count("1")
        if count != self.applied:
            sample_antenna_change("up" if count > self.applied else "down")
            sample_active_antennas(count)
        self.applied = count

    async def event_count(self, index):
        count = await super().event_count(index)
        if count and index in EVENT_NAMES:
            sample_event(EVENT_NAMES[index])
        return count


class Level:
    """Last value of a signal, updated on its value changes instead of read
    at every clock edge, which costs less for a signal that holds for
    several cycles. Every change after an evaluation is reported before the
    next clock edge, so value equals what a read at that edge returns."""

    def __init__(self, signal):
        self.signal = signal
        self.value = int(signal.value)
        self.task = cocotb.start_soon(self.follow())

    async def follow(self):
        change = ValueChange(self.signal)
        while True:
            self.value = int(self.signal.value)
            await change


class PortWatch:
    """Resets, RF outputs and write responses as seen at the ports of mrx_top."""

    def __init__(self, dut, memory):
        self.dut = dut
        self.tasks = [
            cocotb.start_soon(self.core_reset()),
            cocotb.start_soon(self.apb_reset()),
            cocotb.start_soon(self.gain()),
            cocotb.start_soon(self.antennas()),
        ]
        if memory:
            self.tasks.append(cocotb.start_soon(self.responses()))

    async def core_reset(self):
        dut = self.dut
        while True:
            if int(dut.rst_n.value):
                await FallingEdge(dut.rst_n)
            cycles = 0
            apb = not int(dut.presetn.value)
            while True:
                await RisingEdge(dut.clk)
                if int(dut.rst_n.value):
                    break
                cycles += 1
                apb |= not int(dut.presetn.value)
            if apb:
                sample_reset("both")
            else:
                sample_reset("core_one_cycle" if cycles <= 1 else "core")

    async def apb_reset(self):
        dut = self.dut
        await RisingEdge(dut.presetn)
        while True:
            await FallingEdge(dut.presetn)
            core = not int(dut.rst_n.value)
            while True:
                await RisingEdge(dut.pclk)
                if int(dut.presetn.value):
                    break
                core |= not int(dut.rst_n.value)
            if not core:
                sample_reset("apb")

    async def gain(self):
        dut = self.dut
        last = None
        while True:
            await ValueChange(dut.rf_gain)
            value = int(dut.rf_gain.value)
            if int(dut.rst_n.value) and last is not None and value != last:
                sample_agc_step("up" if value > last else "down")
            last = value

    async def antennas(self):
        dut = self.dut
        last = None
        while True:
            await ValueChange(dut.rf_ant_en)
            count = bin(int(dut.rf_ant_en.value)).count("1")
            if int(dut.rst_n.value) and last is not None and count != last:
                sample_antenna_change("up" if count > last else "down")
                sample_active_antennas(count)
            last = count

    async def responses(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.m_axi_bvalid)
            while int(dut.m_axi_bvalid.value):
                await RisingEdge(dut.clk)
                if int(dut.m_axi_bvalid.value) and int(dut.m_axi_bready.value):
                    sample_bresp(int(dut.m_axi_bresp.value))


# ----------------------------------------------------------------------------
# Port timing
# ----------------------------------------------------------------------------
def decimator_pauses(rng):
    """One beat in every four clocks at a random place in its slot."""
    while True:
        slot = [True, True, True, True]
        slot[rng.randrange(4)] = False
        for pause in slot:
            yield pause


def ready_pauses(rng, percent):
    while True:
        yield rng.randrange(100) >= percent


def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def signed16(word):
    """Low 16 bits of word as a signed value, for an int or a numpy array."""
    return (word & 0xFFFF) - ((word & 0x8000) << 1)


def complex_lanes(word, count):
    """count 32-bit lanes of 16-bit I (low) and Q (high) as complex values."""
    out = []
    for lane in range(count):
        bits = word >> (32 * lane)
        out.append(complex(to_signed(bits, 16), to_signed(bits >> 16, 16)))
    return out


# ----------------------------------------------------------------------------
# LLR sink
# ----------------------------------------------------------------------------
@dataclass
class SinkFrame:
    tdata: bytes
    tuser: list
    time_ns: float


class LlrSink:
    """Packets of the LLR port, one per TLAST. The environment's cycle loop
    samples the port and drives tready from the pause generator."""

    def __init__(self):
        self.queue = deque()
        self.arrived = Event()
        self.pause = None
        self.data = bytearray()
        self.users = []
        self.changed = None

    def set_pause_generator(self, generator=None):
        self.pause = generator
        if self.changed is not None:
            self.changed()

    def empty(self):
        return not self.queue

    def count(self):
        return len(self.queue)

    def clear(self):
        self.queue.clear()

    async def recv(self):
        while not self.queue:
            self.arrived.clear()
            await self.arrived.wait()
        return self.queue.popleft()

    def beat(self, data, keep, last, user, time_ns):
        for lane in range(8):
            if keep >> lane & 1:
                self.data.append(data >> (8 * lane) & 0xFF)
        self.users.append(user)
        if last:
            self.queue.append(SinkFrame(bytes(self.data), self.users, time_ns))
            self.data = bytearray()
            self.users = []
            self.arrived.set()

    def flush(self):
        self.data = bytearray()
        self.users = []


# ----------------------------------------------------------------------------
# Environment
# ----------------------------------------------------------------------------
# Signals of the fe and ls links sampled in capture
LINK_SIGNALS = (
    "eq_ls_cpe_ready",
    "ls_eq_cpe_phasor",
    "ls_eq_cpe_angle",
    "fe_index",
    "fe_ant",
    "fe_data",
)


class Handles:
    """Signal handles looked up once. A lookup through the top handle is a
    Python call of its own at every read."""

    def __init__(self, dut, names):
        for name in names:
            setattr(self, name, getattr(dut, name))


@dataclass
class Packet:
    frame_count: int
    symbol: int
    cluster: int
    layer: int
    user: int
    eos: bool
    erase: bool
    llrs: list
    partial: bool = False
    modulation: int = 0
    time_ns: float = 0.0


@dataclass
class RunResult:
    packets: list = field(default_factory=list)
    events: dict = field(default_factory=dict)


class TopEnv:
    """Ports of mrx_top. One coroutine per clock drives the antenna streams
    at one beat per four clocks, takes the LLR port and samples the fe and
    CPE links, because one cocotbext driver per antenna costs several times
    the simulation time. It sleeps through the clocks in which it has
    nothing to drive or sample. memory=False leaves the report master
    unanswered, for tests that request no report."""

    latest = None

    def __init__(self, dut, ready_percent=100, memory=True):
        from cocotbext.apb import ApbBus, ApbMaster

        self.dut = dut
        self.rng = random.Random(SEED)
        self.num_ant = len(dut.s_axis_ant_tvalid)
        self.num_layer = 2 if self.num_ant == 4 else 1
        self.regs = RegisterMap()
        self.llr_shift = 4
        self.noise_floor = 1

        # Resets are held before the first clock edge, because the bound
        # checkers would otherwise sample the random initial state.
        for signal in (dut.clk, dut.pclk, dut.scan_enable, dut.rst_n, dut.presetn):
            signal.value = Immediate(0)
        for signal in (dut.s_axis_ant_tvalid, dut.s_axis_ant_tdata, dut.m_axis_llr_tready):
            signal.value = Immediate(0)
        if not memory:
            for name in ("awready", "wready", "bvalid", "bid", "bresp", "arready", "rvalid", "rid", "rdata", "rresp", "rlast"):
                getattr(dut, f"m_axi_{name}").value = Immediate(0)
        cocotb.start_soon(Clock(dut.clk, CORE_PERIOD_NS, unit="ns").start(start_high=False))
        cocotb.start_soon(Clock(dut.pclk, APB_PERIOD_NS, unit="ns").start(start_high=False))

        # antenna streams
        self.pauses = [decimator_pauses(random.Random(SEED * 16 + ant)) for ant in range(self.num_ant)]
        self.words = None
        self.position = [0] * self.num_ant
        self.valid = 0
        self.data = 0
        self.fed = Event()
        self.fed.set()
        self.wake = Event()
        self.accept_times = []

        # LLR sink, report memory and APB
        self.sink = LlrSink()
        self.sink.changed = self.pause_changed
        self.napping = False
        self.sink_ready = 0
        self.set_ready(ready_percent)
        self.memory = None
        if memory:
            from cocotbext.axi import AxiBus, AxiRam

            self.memory = AxiRam(
                AxiBus.from_prefix(dut, "m_axi"), dut.clk, dut.rst_n, reset_active_level=False, size=1 << 20
            )
        self.apb = ApbMaster(ApbBus.from_prefix(dut, "s_apb"), dut.pclk)
        self.firmware = SampledFirmware(self.apb, self.regs, self.num_ant)
        self.ports = PortWatch(dut, memory)
        TopEnv.latest = self
        self.packets = []
        self.expected_modulation = {}
        self.capturing = False
        self.cpe = []
        self.fe_count = 0
        self.fe_beats = []
        self.fe_arrays = (np.zeros((self.num_ant, 0), dtype=complex), np.zeros((self.num_ant, 0), dtype=bool))
        self.links = Handles(dut, LINK_SIGNALS)
        cocotb.start_soon(self.cycle_loop())

    # ------------------------------------------------------------------------
    # Cycle loop
    # ------------------------------------------------------------------------
    async def cycle_loop(self):
        dut = self.dut
        edge = RisingEdge(dut.clk)
        last = 1 << (self.num_ant - 1)
        running = Level(dut.rst_n)
        accepting = Level(dut.s_axis_ant_tready)
        offered = Level(dut.m_axis_llr_tvalid)
        fe_valid = Level(dut.fe_valid)
        cpe_valid = Level(dut.ls_eq_cpe_valid)
        ant_valid, ant_data = dut.s_axis_ant_tvalid, dut.s_axis_ant_tdata
        llr_valid_port, llr_ready_port = dut.m_axis_llr_tvalid, dut.m_axis_llr_tready
        llr_data, llr_keep, llr_last, llr_user = (
            dut.m_axis_llr_tdata,
            dut.m_axis_llr_tkeep,
            dut.m_axis_llr_tlast,
            dut.m_axis_llr_tuser,
        )
        llr_valid = None
        napped = None
        while True:
            # Nothing to drive or sample: wait for the next beat or feed.
            if llr_valid is None:
                llr_valid = int(llr_valid_port.value)
            if self.words is None and not self.capturing and not llr_valid:
                if napped is not None:
                    self.skip_pauses(napped, 0)
                    napped = None
                self.wake.clear()
                await First(RisingEdge(llr_valid_port), self.wake.wait(), FallingEdge(dut.rst_n))
            await edge
            llr_valid = None
            if napped is not None:
                self.skip_pauses(napped, 1)
                napped = None
            if not running.value:
                self.in_reset()
                continue
            now = None

            # antenna beats taken at this edge
            taken = 0
            if self.valid:
                taken = self.valid & accepting.value
                for ant in range(self.num_ant):
                    if taken >> ant & 1:
                        self.position[ant] += 1
                if taken & last:
                    now = cocotb.utils.get_sim_time("ns")
                    self.accept_times.append(now)

            # next beats, held while not taken
            valid = self.valid & ~taken
            data = self.data
            for ant in range(self.num_ant):
                pause = next(self.pauses[ant])
                if valid >> ant & 1 or self.words is None:
                    continue
                if not pause and self.position[ant] < len(self.words[ant]):
                    valid |= 1 << ant
                    shift = 32 * ant
                    data = (data & ~(0xFFFFFFFF << shift)) | (int(self.words[ant][self.position[ant]]) << shift)
            if valid != self.valid:
                ant_valid.value = valid
                self.valid = valid
            if data != self.data:
                ant_data.value = data
                self.data = data
            if self.words is not None and not valid and min(self.position) >= len(self.words[0]):
                self.words = None
                self.fed.set()

            # LLR port
            llr_valid = offered.value
            if self.sink_ready and llr_valid:
                if now is None:
                    now = cocotb.utils.get_sim_time("ns")
                self.sink.beat(int(llr_data.value), int(llr_keep.value), int(llr_last.value), int(llr_user.value), now)
            ready = 1 if self.sink.pause is None else int(not next(self.sink.pause))
            if ready != self.sink_ready:
                llr_ready_port.value = ready
                self.sink_ready = ready

            # fe and CPE links
            links_busy = fe_valid.value or cpe_valid.value
            if self.capturing and links_busy:
                self.sample_links(fe_valid.value, cpe_valid.value)

            # Capture with the streams done, tready held high and every
            # watched link idle: sleep until a link or the LLR port starts,
            # the test wakes the loop or reset is asserted. The edges passed
            # would have sampled nothing and driven nothing new, and their
            # draws from the antenna pause generators are made up after it.
            idle = self.words is None and not llr_valid and not links_busy
            if idle and self.capturing and self.sink.pause is None and self.sink_ready:
                self.wake.clear()
                self.napping = True
                napped = cocotb.utils.get_sim_time("ns")
                await First(
                    RisingEdge(llr_valid_port),
                    RisingEdge(dut.fe_valid),
                    RisingEdge(dut.ls_eq_cpe_valid),
                    self.wake.wait(),
                    FallingEdge(dut.rst_n),
                )
                self.napping = False
                llr_valid = None

    def skip_pauses(self, napped, current):
        """Draw from the antenna pause generators once for every clock edge
        passed since napped, the time of the edge before a nap, leaving out
        the current edge if current is 1. Every edge passed in a nap was out
        of reset and would have drawn from them, and the next stream keeps
        the timing it always had."""
        passed = int((cocotb.utils.get_sim_time("ns") - napped) // CORE_PERIOD_NS) - current
        for pauses in self.pauses:
            deque(itertools.islice(pauses, passed), maxlen=0)

    def pause_changed(self):
        """A new sink pattern starts at the next edge, so a loop asleep in
        capture wakes for it. The idle wait outside capture drives no
        tready, and stays asleep as it always has."""
        if self.napping:
            self.wake.set()

    def in_reset(self):
        """Ports idle while rst_n is asserted, and the stream in progress is
        flushed, as a decimator that is itself reset would do."""
        if self.words is not None:
            self.words = None
            self.fed.set()
        if self.valid:
            self.dut.s_axis_ant_tvalid.value = 0
            self.valid = 0
        if self.sink_ready:
            self.dut.m_axis_llr_tready.value = 0
            self.sink_ready = 0
        self.sink.flush()

    def sample_links(self, fe_valid, cpe_valid):
        """Samples on the fe link by antenna and sample index, and the CPE of
        every data symbol on the ls link."""
        top = self.links
        if cpe_valid and int(top.eq_ls_cpe_ready.value):
            word = int(top.ls_eq_cpe_phasor.value)
            self.cpe.append((int(top.ls_eq_cpe_angle.value), (to_signed(word, 16), to_signed(word >> 16, 16))))
        if fe_valid:
            index = int(top.fe_index.value)
            if index < self.fe_count:
                self.fe_beats.append((int(top.fe_ant.value), index, int(top.fe_data.value) & 0xFFFFFFFF))

    @property
    def fe_samples(self):
        self.place_fe_beats()
        return self.fe_arrays[0]

    @property
    def fe_seen(self):
        self.place_fe_beats()
        return self.fe_arrays[1]

    def place_fe_beats(self):
        """Move the fe beats taken since the last call into the sample arrays."""
        if not self.fe_beats:
            return
        ant, index, word = (np.array(column, dtype=np.int64) for column in zip(*self.fe_beats))
        self.fe_beats = []

        # A sample period seen twice keeps its last beat, as a write per beat would
        _, first = np.unique((ant * self.fe_count + index)[::-1], return_index=True)
        keep = len(ant) - 1 - first
        ant, index, word = ant[keep], index[keep], word[keep]
        real = signed16(word)
        imag = signed16(word >> 16)
        samples, seen = self.fe_arrays
        samples[ant, index] = real + 1j * imag
        seen[ant, index] = True

    # ------------------------------------------------------------------------
    # Stimulus and capture
    # ------------------------------------------------------------------------
    def start_capture(self, count):
        self.cpe = []
        self.fe_count = count
        self.fe_beats = []
        self.fe_arrays = (np.zeros((self.num_ant, count), dtype=complex), np.zeros((self.num_ant, count), dtype=bool))
        self.capturing = True
        self.wake.set()

    def set_ready(self, percent):
        sample_ready(percent)
        if percent >= 100:
            self.sink.set_pause_generator(None)
        else:
            self.sink.set_pause_generator(ready_pauses(random.Random(SEED + percent), percent))

    async def reset(self, cycles=16):
        self.dut.rst_n.value = 0
        self.dut.presetn.value = 0
        await ClockCycles(self.dut.clk, cycles)
        await RisingEdge(self.dut.pclk)
        self.dut.presetn.value = 1
        await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        await ClockCycles(self.dut.clk, 4)

    async def watchdog(self, cycles):
        await ClockCycles(self.dut.clk, cycles)
        await self.log_status()
        raise AssertionError(f"watchdog: no completion within {cycles} core cycles")

    async def log_status(self):
        """Status words 0 to 4 of every unit from mrx_cp on, and the event
        counts, to show where a stalled run stopped."""
        for unit, name in enumerate(UNIT_NAMES):
            if unit < 2:
                continue
            words = [await self.firmware.unit_status(unit, index) for index in range(5)]
            self.dut._log.info("status %s: %s", name, " ".join(f"{word:#x}" for word in words))
        counts = [await self.firmware.event_count(index) for index in range(20)]
        self.dut._log.info("event counts %s", counts)
        self.dut._log.info("packets received %d", len(self.packets))
        symbols = sorted({(p.frame_count, p.symbol) for p in self.packets if p.eos})
        self.dut._log.info("symbols ended (frame, symbol) %s", symbols)
        tail = [(p.frame_count, p.symbol, p.cluster, p.layer, int(p.eos), int(p.erase)) for p in self.packets[-16:]]
        self.dut._log.info("last packets (frame, symbol, cluster, layer, eos, erase) %s", tail)

    def feed(self, received):
        """Start the receive samples (antennas x samples) on every antenna."""
        words = []
        for ant in range(self.num_ant):
            real = np.real(received[ant]).astype(np.int64) & 0xFFFF
            imag = np.imag(received[ant]).astype(np.int64) & 0xFFFF
            words.append((real | (imag << 16)).tolist())
        self.position = [0] * self.num_ant
        self.words = words
        self.fed.clear()
        self.wake.set()

    async def feeding_done(self):
        await self.fed.wait()

    async def collect(self, count, modulation_of):
        """Read packets from the sink until count symbols have ended (EOS)."""
        ended = 0
        while ended < count:
            frame = await self.sink.recv()
            packet = parse_packet(frame, modulation_of)
            packet.time_ns = frame.time_ns
            self.packets.append(packet)
            sample_packet(packet)
            if packet.eos:
                ended += 1
        return self.packets

    @staticmethod
    def frame_shift(frame):
        return frame_fft_shift(frame)

    def setup(self, frame, bank, sync, frame_offset, fft_shift=None, llr_shift=None, noise_floor=None, follow=False):
        """A frame's registers and tables, with FFT_SHIFT from frame_shift."""
        return FrameSetup(
            frame,
            bank,
            self.regs,
            fft_shift=self.frame_shift(frame) if fft_shift is None else fft_shift,
            llr_shift=self.llr_shift if llr_shift is None else llr_shift,
            noise_floor=self.noise_floor if noise_floor is None else noise_floor,
            frame_offset=frame_offset,
            sync=sync,
            follow=follow,
        )

    async def configure(
        self, frame, bank, sync, frame_offset, fft_shift=None, llr_shift=None, noise_floor=None, follow=False
    ):
        """Load a frame set, tables first, and commit it. Shifts and floor
        default to the environment's own (llr_shift, noise_floor) and FFT_SHIFT
        to the firmware rule."""
        setup = self.setup(frame, bank, sync, frame_offset, fft_shift, llr_shift, noise_floor, follow)
        sample_frame(frame)
        await self.firmware.load(setup)
        await self.firmware.commit()
        return setup

    async def load_tables(self, setup):
        """Table words only, for a bank loaded ahead of its frame."""
        for address, word in setup.writes():
            if address >= TABLE_BASE:
                await self.firmware.write(address, word)

    async def load_registers(self, setup, commit=True):
        """Shadow registers only, then the commit."""
        for address, word in setup.writes():
            if address < TABLE_BASE:
                await self.firmware.write(address, word)
        if commit:
            await self.firmware.commit()

    async def events(self, indices):
        return {index: await self.firmware.event_count(index) for index in indices}


Env = TopEnv


def parse_packet(frame, modulation_of):
    user = frame.tuser[0] if isinstance(frame.tuser, list) else frame.tuser
    user = int(user)
    data = bytes(frame.tdata)
    llrs = [value - 256 if value > 127 else value for value in data]
    packet = Packet(
        frame_count=user & 0xFF,
        symbol=(user >> 8) & 0xFF,
        cluster=(user >> 16) & 0x1FF,
        layer=(user >> 25) & 1,
        user=(user >> 26) & 0xF,
        eos=bool(user >> 30 & 1),
        erase=bool(user >> 31 & 1),
        llrs=llrs,
        partial=len(data) % 8 != 0,
    )
    if isinstance(frame.tuser, list):
        assert all(int(u) == user for u in frame.tuser), "TUSER changed inside a packet"
    packet.modulation = modulation_of(packet)
    return packet


# ----------------------------------------------------------------------------
# Expected values
# ----------------------------------------------------------------------------
BEACON_COPIES = 3
BEACON_GAP = 512
FE_STATUS_INDEX = 12
FE_STATUS_FREQ = 13
FE_STATUS_PHASE = 14
SYNC_STATUS_START = 8
CORDIC_TOLERANCE = 2
CPE_ANGLE_TOLERANCE = 4
CPE_PHASOR_TOLERANCE = 8


def lead_in_length(frame):
    return max(2048, BEACON_COPIES * frame.symbol_length + BEACON_GAP + 256)


def stream_delay(stream):
    return stream.channels[0].bulk_delay + stream.channels[0].config.timing_offset


def sync_frame_offset(stream, stream_frame, seq_len, copies=BEACON_COPIES):
    """FRAME_OFFSET that puts the frame start on the first prefix sample of
    symbol 0. The peak is taken on the last beacon copy, and the start index
    is its last sequence sample plus the offset."""
    frame = stream.frames[0].frame
    last_copy = stream.beacon_start + (copies - 1) * frame.symbol_length + frame.guard_size
    return stream_frame.offset - (last_copy + seq_len - 1)


def acquisition_setup(stream, num_ant, cp_symbols=0, start=0):
    """Search windows on the beacon for a search whose first beat has sample
    index start. The CP window ends just after the prefix of the first copy,
    the CP metric is summed over cp_symbols copies, and the XC window holds
    only the peak of the second copy after the last one summed."""
    frame = stream.frames[0].frame
    size, guard, length = frame.fft_size, frame.guard_size, frame.symbol_length
    periods = max(cp_symbols, 1)
    begin = stream.beacon_start + stream_delay(stream)
    cp_window = begin - start + 8
    xc_start = guard + 64
    first = start + size + guard - 2 + (periods - 1) * length + cp_window + xc_start
    peak = begin + (BEACON_COPIES + periods - 2) * length + guard + 255
    energy = guard * num_ant * 1500
    metric_shift = 0
    while energy >> metric_shift > 16000:
        metric_shift += 1
    metric_shift += (periods - 1).bit_length()
    cover.sample_cp_symbols(periods)
    return SyncSetup(
        cp_window=cp_window,
        xc_start=xc_start,
        xc_window=peak - first + 32,
        cp_metric_shift=metric_shift,
        ant_mask=(1 << num_ant) - 1,
        cp_symbols=cp_symbols,
    )


async def front_end_samples(env, stream):
    """FFT input samples per antenna and sample index, from the fe link.

    The bit-true chain starts at the FFT window, so its input is taken from
    the fe link once every sample has passed. The link is first checked
    against the front-end section: DC removal off, every sample the received
    sample rotated by minus the NCO phase within the CORDIC's 2 LSB."""
    await env.feeding_done()
    await ClockCycles(env.dut.clk, 200)
    index_end = await env.firmware.unit_status(UNIT_FE, FE_STATUS_INDEX)
    freq = await env.firmware.unit_status(UNIT_FE, FE_STATUS_FREQ)
    phase_end = await env.firmware.unit_status(UNIT_FE, FE_STATUS_PHASE)
    env.nco = (index_end, freq, phase_end)
    count = stream.received.shape[1]
    assert index_end == count, f"fe issued {index_end} sample periods for {count} samples"
    samples = env.fe_samples[:, :count]
    assert np.all(env.fe_seen[:, :count]), "fe link missed sample periods"

    # after the last correction the phase of period k is linear in k
    frame = stream.frames[0]
    first = frame.offset
    indices = np.arange(first, count, dtype=np.int64)
    exact = stream.received[:, first:] * derotation(env, indices)
    error = np.maximum(np.abs(exact.real - samples[:, first:].real), np.abs(exact.imag - samples[:, first:].imag))
    inside = np.maximum(np.abs(exact.real), np.abs(exact.imag)) < 32767
    worst = float(np.max(error[inside])) if np.any(inside) else 0.0
    assert worst <= CORDIC_TOLERANCE, f"fe derotation off by {worst:.2f} LSB"
    return samples


def derotation(env, indices):
    """The NCO rotation that mrx_fe applied to sample indices after its last
    correction, from the state read by front_end_samples."""
    index_end, freq, phase_end = env.nco
    phase = (phase_end - (index_end - np.asarray(indices, dtype=np.int64)) * freq) % (1 << 32)
    angle = (((1 << 32) - phase + (1 << 15)) >> 16) % (1 << 16)
    return np.exp(2j * np.pi * angle / 65536.0)


async def frame_start_shift(env, stream, stream_frame):
    """Signed distance of the found start from the model's frame start."""
    found = await env.firmware.unit_status(UNIT_SYNC, SYNC_STATUS_START)
    expected = (stream_frame.offset + stream_delay(stream)) & 0xFFFFFFFF
    shift = ((found - expected + (1 << 31)) % (1 << 32)) - (1 << 31)
    return shift


def packet_data_res(layout, row, cluster):
    """Slice of a symbol's data REs that the packet of one cluster carries,
    for the pattern row of that symbol."""
    ordinal = layout.allocated_clusters().index(cluster)
    per_cluster = int(np.sum(layout.pattern[row, : layout.cluster_size] == RE_DATA))
    return slice(ordinal * per_cluster, (ordinal + 1) * per_cluster)


def check_hard_decisions(packets, stream_frame, frame_count_of):
    """Every packet of every data symbol of this frame carries hard decisions
    equal to the transmitted bits, and no symbol is missing."""
    frame = stream_frame.frame
    layout = frame.layout
    rows = frame.burst_symbol_index()
    seen = set()
    for packet in packets:
        if packet.symbol not in stream_frame.signal.bits or not frame_count_of(packet):
            continue
        if packet.layer >= frame.num_layer:
            # a layer the frame does not transmit has no pilots, so its channel is zero
            assert not any(packet.llrs), f"symbol {packet.symbol} cluster {packet.cluster}: LLRs on an unused layer"
            continue
        index = packet.symbol
        res = packet_data_res(layout, rows[index] % layout.period, packet.cluster)
        width = MOD_BITS[frame.symbols[index].mod[packet.layer]]
        bits = stream_frame.signal.bits[index][packet.layer][res]
        assert len(packet.llrs) == (res.stop - res.start) * width, f"symbol {index} cluster {packet.cluster}: packet length"
        hard = (np.array(packet.llrs) < 0).astype(int)
        assert np.array_equal(hard, bits.reshape(-1)), f"symbol {index} cluster {packet.cluster} layer {packet.layer}"
        seen.add(index)
    return seen


def bittrue_packets(env, samples, stream_frame, fft_shift, llr_shift, noise_floor, cpe, dropped=(), kept_noise=None):
    """Bit-true results and expected packets of one frame. cpe holds the
    design's CPE values from this frame's first data symbol on, and
    kept_noise the noise estimates that earlier frames left per cluster."""
    frame = stream_frame.frame
    chain = BitTrueChain(
        frame, env.num_ant, fft_shift, noise_floor=noise_floor, llr_shift=llr_shift, kept_noise=kept_noise
    )
    results = chain.run(samples, stream_frame.window_start, dropped=dropped)

    # The CPE is specified to a tolerance, so the design's phasor is checked
    # against the model's reference and then used to equalize the model.
    assert len(cpe) >= len(results), f"{len(cpe)} CPE values for {len(results)} data symbols"
    for (angle, phasor), index in zip(cpe, sorted(results)):
        x, y = results[index].cpe_sums
        exact = np.arctan2(y, x)
        error = (angle - exact * 65536 / (2 * np.pi) + 32768) % 65536 - 32768
        assert abs(error) <= CPE_ANGLE_TOLERANCE, f"symbol {index}: CPE angle {angle} off by {error:.2f} LSB"
        reference = (16384 * np.cos(exact), -16384 * np.sin(exact))
        assert max(abs(phasor[0] - reference[0]), abs(phasor[1] - reference[1])) <= CPE_PHASOR_TOLERANCE, (
            f"symbol {index}: CPE phasor {phasor} against {reference}"
        )
        chain.equalize(results[index], phasor)
    expected = []
    for index in sorted(results):
        for cluster, layer, eos, llrs in results[index].packets:
            # the build's last layer carries EOS when the frame uses fewer
            eos = eos and frame.num_layer == env.num_layer
            expected.append((index, cluster, layer, eos, llrs))
    return chain, results, expected


def received_packets(packets, results, num_layer, frame_count=None):
    return [
        (p.symbol, p.cluster, p.layer, p.eos, p.llrs)
        for p in packets
        if p.symbol in results and p.layer < num_layer and (frame_count is None or p.frame_count == frame_count)
    ]


async def check_against_bittrue(
    env, packets, stream, stream_frame, fft_shift, llr_shift, noise_floor, frame_count=None, dropped=()
):
    """Every LLR of one frame equal to the bit-true chain run on the fe link
    samples. frame_count selects the frame's packets (all packets without it),
    and dropped lists symbols that the design dropped."""
    samples = await front_end_samples(env, stream)
    if stream_frame is stream.frames[0]:
        shift = await frame_start_shift(env, stream, stream_frame)
        assert shift == 0, f"frame start found {shift} samples from the model's"
    chain, results, expected = bittrue_packets(
        env, samples, stream_frame, fft_shift, llr_shift, noise_floor, env.cpe, dropped
    )
    got = received_packets(packets, results, stream_frame.frame.num_layer, frame_count)
    assert got == expected
    return chain, results


async def check_frames_against_bittrue(env, packets, stream, fft_shift=None, llr_shift=None, noise_floor=None):
    """check_against_bittrue for every frame of a stream received back to
    back, the first frame carrying the first packet's frame count."""
    llr_shift = env.llr_shift if llr_shift is None else llr_shift
    noise_floor = env.noise_floor if noise_floor is None else noise_floor
    samples = await front_end_samples(env, stream)
    shift = await frame_start_shift(env, stream, stream.frames[0])
    assert shift == 0, f"frame start found {shift} samples from the model's"
    first = packets[0].frame_count
    used = 0
    chains = []
    kept_noise = {}
    for number, stream_frame in enumerate(stream.frames):
        shift = env.frame_shift(stream_frame.frame) if fft_shift is None else fft_shift
        chain, results, expected = bittrue_packets(
            env, samples, stream_frame, shift, llr_shift, noise_floor, env.cpe[used:], kept_noise=kept_noise
        )
        used += len(results)
        got = received_packets(packets, results, stream_frame.frame.num_layer, (first + number) & 0xFF)
        assert got == expected, f"frame {number} of the stream"
        chains.append((chain, results))
    return chains


# ----------------------------------------------------------------------------
# Scenario
# ----------------------------------------------------------------------------
def default_frame(fft_log2, num_layer, bursts=(3, 4, 2), lookback=4, lookahead=2, guard=1):
    size = 1 << fft_log2
    if num_layer == 2:
        layout = two_layer_layout(size, max(1, (size * 3 // 4) // 16))
        mod = (3, 2)
    else:
        layout = worked_layout(size, max(1, (size * 3 // 4) // 14))
        mod = (2, 0)
    symbols = skip_symbols(1)
    for number, length in enumerate(bursts):
        symbols += data_burst(length, mod=mod, user=number % 4)
        symbols += skip_symbols(1)
    return Frame(
        fft_log2=fft_log2,
        guard=guard,
        layout=layout,
        symbols=symbols,
        num_layer=num_layer,
        lookback=lookback,
        lookahead=lookahead,
    )


def modulation_lookup(frames):
    def lookup(packet):
        for frame in frames:
            if packet.symbol < len(frame.symbols) and frame.symbols[packet.symbol].kind == KIND_DATA:
                return frame.symbols[packet.symbol].mod[packet.layer]
        return 0

    return lookup


def data_symbol_count(frame):
    return sum(1 for s in frame.symbols if s.kind == KIND_DATA)


def make_stream(env, frames, channels, **options):
    """The received stream of frames, with the acquisition beacon in its lead-in."""
    sync = sync_sequence(min(256, min(frame.fft_size for frame in frames)))
    copies = options.pop("beacon_copies", BEACON_COPIES)
    stream = run_stream(
        frames,
        env.num_ant,
        channels,
        seed=SEED,
        sync=sync,
        lead_in=lead_in_length(frames[0]),
        beacon_copies=copies,
        beacon_gap=BEACON_GAP,
        **options,
    )
    return stream, sync


async def start_acquisition(env, stream, sync):
    """Load and commit the first frame, then open framing and the search.
    The search starts before the first beat, so sample index 0 is s0."""
    follow = len(stream.frames) > 1
    await env.configure(
        stream.frames[0].frame, 0, sync, sync_frame_offset(stream, stream.frames[0], len(sync)), follow=follow
    )
    await env.firmware.enable_framing()
    setup = acquisition_setup(stream, env.num_ant)
    await env.firmware.configure_sync(setup)
    env.start_capture(stream.received.shape[1])
    cocotb.start_soon(stop_search(env, setup))


async def stop_search(env, setup):
    """Close the search once the frame has started. A search that restarts at
    the frame end sends a new correction, and the fe check needs the frame's
    correction to be the last one."""
    while (await env.firmware.event_count(EVT_FRAME_START)) == 0:
        await ClockCycles(env.dut.clk, 200)
    await env.firmware.write(env.regs.unit_cfg(UNIT_SYNC, 0), setup.control(False))


async def load_later_frames(env, stream, sync, preloaded=()):
    """Commit frame k into bank k mod 2 once frame k - 1 has started. Every
    frame but the last has CONTINUE set, so the next one follows it without
    a search. Frames in preloaded already have their tables in their bank,
    so only their registers are written."""
    for number, stream_frame in enumerate(stream.frames[1:], start=1):
        while (await env.firmware.event_count(EVT_FRAME_START)) < number:
            await ClockCycles(env.dut.clk, 200)
        follow = number < len(stream.frames) - 1
        offset = sync_frame_offset(stream, stream_frame, len(sync))
        if number in preloaded:
            sample_frame(stream_frame.frame)
            await env.load_registers(env.setup(stream_frame.frame, number % 2, sync, offset, follow=follow))
        else:
            await env.configure(stream_frame.frame, number % 2, sync, offset, follow=follow)


def preloadable(env, frames):
    """Frames whose tables are in their bank before the frame two ahead of
    them has ended: frame 1, written before the acquisition, and every later
    frame whose tables equal those of the frame two before it."""
    numbers = set()
    for number in range(1, len(frames)):
        if number == 1:
            numbers.add(number)
            continue
        tables = env.setup(frames[number], 0, None, 0).tables()
        if tables == env.setup(frames[number - 2], 0, None, 0).tables():
            numbers.add(number)
    return numbers


async def run_frames(
    env,
    frames,
    channels,
    user_channel=None,
    symbol_phase=None,
    budget=None,
    ready_percent=100,
    preload=False,
    capture=True,
    stream=None,
):
    """Configure, acquire and receive frames; returns the stream and packets.
    With preload, the tables of frame 1 are written before the acquisition,
    while no bank is busy, and a frame that repeats the frame two before it
    reuses that frame's bank. capture=False skips the fe and CPE capture of
    the bit-true checks."""
    if stream is None:
        stream, sync = make_stream(env, frames, channels, user_channel=user_channel, symbol_phase=symbol_phase)
    else:
        sync = sync_sequence(min(256, min(frame.fft_size for frame in frames)))
    preloaded = preloadable(env, frames) if preload else set()
    if 1 in preloaded:
        offset = sync_frame_offset(stream, stream.frames[1], len(sync))
        await env.load_tables(env.setup(frames[1], 1, sync, offset))
    await start_acquisition(env, stream, sync)
    env.capturing = capture
    env.set_ready(ready_percent)
    env.stream = stream
    env.accept_times = []
    if len(frames) > 1:
        cocotb.start_soon(load_later_frames(env, stream, sync, preloaded))
    env.feed(stream.received)
    cycles = budget or 4 * stream.received.shape[1] * 3 + 200000
    watchdog = cocotb.start_soon(env.watchdog(cycles))
    expected = sum(data_symbol_count(f) for f in frames)
    packets = await env.collect(expected, modulation_lookup(frames))
    watchdog.cancel()
    return stream, packets


def stream_budget(stream, frames, margin_periods=12):
    """Watchdog cycles: the stream at four clocks per sample plus a margin of
    symbol periods of the largest frame."""
    period = 4 * max(frame.symbol_length for frame in frames)
    return 4 * stream.received.shape[1] + margin_periods * period + 20000


# ----------------------------------------------------------------------------
# Internal link monitors
# ----------------------------------------------------------------------------
async def valid_edge(edge, rise, valid):
    """Wait for the next clock edge at which valid reads high. Idle cycles
    are passed by waiting on rise, the rising edge of valid, then on the
    clock edge after it, which is the first edge that samples the new
    value. A valid held high is still seen at every edge."""
    await edge
    while not int(valid.value):
        await rise
        await edge


class ChannelMonitor:
    """Beats of the mrx_ffit to mrx_eq link (datasheet section 5.9), read by
    hierarchical reference. records maps (frame count, symbol) to a list of
    (cluster, subcarrier, H as antennas x layers, noise, erase) per data RE."""

    def __init__(self, dut, num_ant, num_layer):
        self.dut = dut
        self.num_ant = num_ant
        self.num_layer = num_layer
        self.records = {}
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        dut = self.dut
        edge = RisingEdge(dut.clk)
        rise = RisingEdge(dut.ffit_eq_valid)
        key = None
        while True:
            await valid_edge(edge, rise, dut.ffit_eq_valid)
            if not int(dut.eq_ffit_ready.value):
                continue
            if int(dut.ffit_eq_sos.value):
                desc = int(dut.ffit_eq_desc.value)
                key = (desc & 0xFF, desc >> 8 & 0xFF)
                self.records.setdefault(key, [])
            if int(dut.ffit_eq_marker.value):
                continue
            values = complex_lanes(int(dut.ffit_eq_h.value), self.num_ant * self.num_layer)
            matrix = np.array(values).reshape(self.num_ant, self.num_layer)
            self.records[key].append(
                (
                    int(dut.ffit_eq_cluster.value),
                    int(dut.ffit_eq_sc.value),
                    matrix,
                    int(dut.ffit_eq_noise.value),
                    bool(int(dut.ffit_eq_erase.value)),
                )
            )


class SymbolMonitor:
    """Beats of the mrx_eq to mrx_llr link (datasheet section 10.9.5).
    records maps (frame count, symbol) to a list of (equalized symbol per
    layer, SINR word per layer, erase) per data RE."""

    def __init__(self, dut, num_layer):
        self.dut = dut
        self.num_layer = num_layer
        self.records = {}
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        dut = self.dut
        edge = RisingEdge(dut.clk)
        rise = RisingEdge(dut.eq_llr_valid)
        key = None
        while True:
            await valid_edge(edge, rise, dut.eq_llr_valid)
            if not int(dut.llr_eq_ready.value):
                continue
            if int(dut.eq_llr_sos.value):
                desc = int(dut.eq_llr_desc.value)
                key = (desc & 0xFF, desc >> 8 & 0xFF)
                self.records.setdefault(key, [])
            if int(dut.eq_llr_marker.value):
                continue
            symbols = [value / 4096 for value in complex_lanes(int(dut.eq_llr_symbol.value), self.num_layer)]
            sinr = int(dut.eq_llr_sinr.value)
            words = [sinr >> (16 * layer) & 0xFFFF for layer in range(self.num_layer)]
            self.records[key].append((symbols, words, bool(int(dut.eq_llr_erase.value))))


class StageProbe:
    """Time of the last beat of every symbol at the stages of the data path,
    read by hierarchical reference on the links of datasheet sections 5.4,
    10.5.8, 10.7.6, 5.9 and 10.9.5: the last window sample into the FFT, the
    END of the last antenna frame from mrx_map, the rise of tfit_ffit_final
    for the symbol's stream slot, the first and last beats into mrx_eq and
    the last beat into mrx_llr. times maps (frame count, symbol) to a dict
    of stage times."""

    STAGES = ("fft_in", "map_end", "tfit_final", "ffit_sos", "ffit_eos", "eq_eos")

    def __init__(self, dut):
        self.dut = dut
        self.times = {}
        self.task = cocotb.start_soon(self.run())

    def mark(self, key, stage):
        if key is not None:
            self.times.setdefault(key, {})[stage] = cocotb.utils.get_sim_time("ns")

    async def run(self):
        dut = self.dut
        edge = RisingEdge(dut.clk)
        window = ffit = equalizer = None
        slots = [None, None]
        final = 0
        links = (dut.tfit_ffit_valid, dut.cp_fft_valid, dut.map_ls_valid, dut.ffit_eq_valid, dut.eq_llr_valid)
        while True:
            await edge
            tfit_valid, cp_valid, map_valid, ffit_valid, eq_valid = (int(valid.value) for valid in links)
            if tfit_valid and int(dut.ffit_tfit_ready.value):
                desc = int(dut.tfit_ffit_desc.value)
                slots[int(dut.tfit_ffit_info.value) >> 2 & 1] = (desc & 0xFF, desc >> 8 & 0xFF)
            done = int(dut.tfit_ffit_final.value)
            for slot in range(2):
                if done >> slot & 1 and not final >> slot & 1:
                    self.mark(slots[slot], "tfit_final")
            final = done
            if cp_valid:
                if int(dut.cp_fft_sof.value):
                    desc = int(dut.cp_fft_desc.value)
                    window = (desc & 0xFF, desc >> 8 & 0xFF)
                if int(dut.cp_fft_eof.value):
                    self.mark(window, "fft_in")
            if map_valid and int(dut.map_ls_type.value) == 2:
                desc = int(dut.map_ls_desc.value)
                self.mark((desc & 0xFF, desc >> 8 & 0xFF), "map_end")
            if ffit_valid and int(dut.eq_ffit_ready.value):
                if int(dut.ffit_eq_sos.value):
                    desc = int(dut.ffit_eq_desc.value)
                    ffit = (desc & 0xFF, desc >> 8 & 0xFF)
                    self.mark(ffit, "ffit_sos")
                if int(dut.ffit_eq_eos.value):
                    self.mark(ffit, "ffit_eos")
            if eq_valid and int(dut.llr_eq_ready.value):
                if int(dut.eq_llr_sos.value):
                    desc = int(dut.eq_llr_desc.value)
                    equalizer = (desc & 0xFF, desc >> 8 & 0xFF)
                if int(dut.eq_llr_eos.value):
                    self.mark(equalizer, "eq_eos")

            # Every link idle: sleep until a valid rises or a final flag
            # moves. The next edge then compares the flags with final, as
            # the edges passed would have.
            if not (tfit_valid or cp_valid or map_valid or ffit_valid or eq_valid):
                await First(*(RisingEdge(valid) for valid in links), ValueChange(dut.tfit_ffit_final))


# ----------------------------------------------------------------------------
# Latency
# ----------------------------------------------------------------------------
def latency_figures(env, packets, stream, first_count=None):
    """Latency of every data symbol in symbol periods of its frame: the last
    LLR of symbol n against the accept time, on the last antenna, of the
    last sample of symbol period n + LA. For the last LA symbols of a burst
    that period lies past the burst, because the architecture runs the fits
    released at a segment end over the next LA periods. Returns a list of
    (frame number, symbol, periods, periods counted from the burst's last
    symbol instead)."""
    if first_count is None:
        first_count = packets[0].frame_count
    delay = stream_delay(stream)
    figures = []
    for number, stream_frame in enumerate(stream.frames):
        frame = stream_frame.frame
        count = (first_count + number) & 0xFF
        burst_end = {}
        for first, last in frame.bursts():
            for index in range(first, last + 1):
                burst_end[index] = last
        length = frame.symbol_length
        period_ns = 4 * length * CORE_PERIOD_NS
        for packet in packets:
            if not packet.eos or packet.frame_count != count:
                continue
            start = stream_frame.offset + int(stream_frame.signal.symbol_start[packet.symbol]) + delay
            last_sample = start + (frame.lookahead + 1) * length - 1
            clipped = start + (min(packet.symbol + frame.lookahead, burst_end[packet.symbol]) - packet.symbol + 1) * length - 1
            assert last_sample < len(env.accept_times), "sample monitor missed beats"
            figures.append(
                (
                    number,
                    packet.symbol,
                    (packet.time_ns - env.accept_times[last_sample]) / period_ns,
                    (packet.time_ns - env.accept_times[clipped]) / period_ns,
                )
            )
    return figures


# ----------------------------------------------------------------------------
# Test wrapper
# ----------------------------------------------------------------------------
EVENT_READ_LIMIT_NS = 200000


async def sample_event_counts(dut):
    """Every event that counted, read through APB when the test ends. A
    core reset clears the counts, so the firmware model also samples every
    count that a test reads on its way."""
    env = TopEnv.latest
    if env is None:
        return
    if not (int(dut.rst_n.value) and int(dut.presetn.value)):
        dut._log.warning("cover points: event counts not read, a reset is asserted")
        return
    for index in sorted(EVENT_NAMES):
        await env.firmware.event_count(index)


def top_test(function):
    """A cocotb test that writes its cover points when it ends, pass or fail."""

    @functools.wraps(function)
    async def wrapper(dut):
        try:
            await function(dut)
            await with_timeout(sample_event_counts(dut), EVENT_READ_LIMIT_NS, "ns")
        finally:
            build = "large" if len(dut.s_axis_ant_tvalid) == 4 else "small"
            path = cover.export(f"{function.__module__}_{function.__name__}_{build}_{frame_size()}_{SEED}")
            if path is not None:
                dut._log.info("cover points written to %s", path)

    return cocotb.test()(wrapper)


def report_figure(dut, name, text):
    """Log a measured figure and append it to build/reports/top_figures.txt."""
    dut._log.info("%s: %s", name, text)
    folder = Path(os.environ.get("MRX_BUILD", REPO / "build")) / "reports"
    folder.mkdir(parents=True, exist_ok=True)
    build = "large" if len(dut.s_axis_ant_tvalid) == 4 else "small"
    with open(folder / "top_figures.txt", "a") as handle:
        handle.write(f"{name} [{build}]: {text}\n")


def frame_size():
    return int(os.environ.get("MRX_FFT_LOG2", "8"))


async def apb_ok_first_cycle(env, clock):
    """An ID read issued in the first cycle after a reset ends."""
    value = await env.firmware.read(env.regs["ID"])
    assert value == env.regs["ID_RESET"]


# ----------------------------------------------------------------------------
# Runner
# ----------------------------------------------------------------------------
def sources():
    from mrx_runner import RTL

    order = ["common"] + sorted(p.name for p in RTL.iterdir() if p.is_dir() and p.name not in ("common", "top")) + ["top"]
    files = []
    for unit in order:
        listing = RTL / unit / f"{unit}.f"
        if not listing.exists():
            raise FileNotFoundError(listing)
        from mrx_runner import filelist

        for path in filelist(f"{unit}/{unit}.f"):
            if path not in files:
                files.append(path)
    return files


def checkers():
    """Bound checkers of the tree whose RTL runs (MRX_RTL), else ours, so
    every test file builds the same model of a build."""
    rtl = os.environ.get("MRX_RTL")
    folder = Path(rtl).parent / "dv" / "sva" if rtl else REPO / "dv" / "sva"
    if not folder.is_dir():
        folder = REPO / "dv" / "sva"
    return sorted(str(p) for p in folder.glob("*_checker.sv"))


def build_top(build):
    """The shared Verilator model of mrx_top for one build."""
    from mrx_runner import LARGE, SMALL, build as build_model

    parameters = LARGE if build == "large" else SMALL
    return build_model("mrx_top", sources(), f"top_{build}", parameters, checkers())


def run_top(testcase, build, fft_log2=8, extra_env=None, module=None):
    """Run one cocotb test of module (test_top unless given) on the shared
    Verilator model of the build."""
    from mrx_runner import LARGE, SMALL, run

    if module is None:
        module = sys.modules.get("test_top") or importlib.import_module("test_top")
    parameters = LARGE if build == "large" else SMALL
    path = os.pathsep.join(str(folder) for folder in (HERE.parent, HERE, HERE.parent / "lib"))
    env = {"MRX_FFT_LOG2": str(fft_log2), "PYTHONPATH": path}
    env.update(extra_env or {})
    run(
        toplevel="mrx_top",
        sources=sources(),
        test_module=module,
        build_name=f"top_{build}",
        parameters=parameters,
        checkers=checkers(),
        testcase=testcase,
        extra_env=env,
    )
