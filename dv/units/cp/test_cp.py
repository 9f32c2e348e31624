# ============================================================================
# test_cp.py : mrx_cp framing, window FIFO and interleaver tests
# ============================================================================

import os
import random
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import FallingEdge

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "lib"))

import mrx_bench  # noqa: E402
from model_cp import (  # noqa: E402
    KIND_DATA,
    KIND_PREAMBLE,
    KIND_SKIP,
    DescModel,
    Frame,
    expected_items,
    get_field,
    sample,
    sched_entry,
    set_field,
    timeline,
)

CP_DROP = 4
FRAME_END = 16
WATCHDOG_CYCLES = 3_000_000
SCHED_LATENCY = 3
DRAIN_CYCLES = 64

# ----------------------------------------------------------------------------
# Bench
# ----------------------------------------------------------------------------


class Bench:
    """Drives the fe, sync, ctl and pm inputs and records the FFT link, one loop per clock."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.num_ant = len(dut.fe_running)
        self.running = (1 << self.num_ant) - 1
        self.pm = self.running
        self.index = 1000
        self.beats = []
        self.frames = []
        self.frame_acks = 0
        self.ctl_ok = True
        self.ack_delay = None
        self.sched_pipe = [None] * SCHED_LATENCY
        self.sched = []
        self.ready_prob = 1.0
        self.ready = 0
        self.ready_rule = None
        self.stall_until = 0
        self.cycle = 0
        self.jitter = 0.0
        self.actions = {}
        self.items = []
        self.item_cycles = []
        self.sym_start_cycles = []
        self.current = None
        self.events = 0
        self.captures = []
        self.frame_ends = 0
        self.frame_reqs = 0
        self.in_reset = False
        self.last_large_end = -(10**9)
        self.last_size = 0
        self.idle_ok = None
        self.ctl_log = []
        self.fe_model = False
        self.fe_power = self.running
        self.power_pipe = [self.running, self.running]
        self.sample_power = self.running
        self.sym_starts = 0
        self.hold_log = []
        self.fe_beats = [0] * 4
        self.frame_end_events = 0
        self.fixed_ack_delay = None

    # Inputs idle
    def idle(self):
        d = self.dut
        d.rst_n.value = 0
        d.fe_valid.value = 0
        d.fe_ant.value = 0
        d.fe_index.value = 0
        d.fe_data.value = 0
        d.fe_running.value = self.running
        d.sync_start_valid.value = 0
        d.sync_start_index.value = 0
        d.sync_step_valid.value = 0
        d.sync_step.value = 0
        d.ctl_frame_ack.value = 0
        d.ctl_frame_ok.value = 0
        d.act_tmpl.value = 0
        d.act_num_symbols.value = 0
        d.act_continue.value = 0
        d.sched_rd_data.value = 0
        d.pm_ant_request.value = self.pm
        d.fft_cp_ready.value = 0
        d.scan_enable.value = 0

    async def start(self):
        self.idle()
        await mrx_bench.start(self.dut, WATCHDOG_CYCLES, reset_cycles=2)
        await self.reset(8)

    async def reset(self, cycles):
        self.dut.rst_n.value = 0
        self.in_reset = True
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
            self.dut.fe_valid.value = 0
            self.dut.fft_cp_ready.value = 0
            assert int(self.dut.cp_fft_valid.value) == 0 or self.cycle == 0 or _ == 0
            gates = int(self.dut.gate_en.value)
            assert gates == (1 << (self.num_ant + 1)) - 1, "gate enables must be forced in reset"
        self.dut.rst_n.value = 1
        self.in_reset = False
        self.current = None
        self.sched_pipe = [None] * SCHED_LATENCY
        self.ack_delay = None

    def at(self, index, action):
        self.actions.setdefault(index, []).append(action)

    def queue_samples(self, count, lanes=None):
        """Beats for count samples, four clocks per sample, with optional jitter.

        lanes, if given, maps a sample index to the mask of antennas that deliver it.
        """
        slack = 0
        for _ in range(count):
            k = self.index
            run = lanes(k) if lanes else self.running
            ants = [a for a in range(self.num_ant) if run >> a & 1]
            first = True
            for a in ants:
                self.beats.append((a, k, first, run))
                first = False
            pad = 4 - len(ants)
            if self.jitter and self.rng.random() < self.jitter:
                extra = self.rng.randint(1, 6)
                pad += extra
                slack += extra
            elif slack and pad > 0:
                take = min(slack, pad)
                pad -= take
                slack -= take
            for _ in range(max(0, pad)):
                self.beats.append(None)
            self.index += 1

    def ready_now(self):
        if self.cycle < self.stall_until:
            return 0
        if self.ready_rule is not None and not self.ready_rule():
            return 0
        return 1 if self.rng.random() < self.ready_prob else 0

    async def run(self, limit):
        d = self.dut
        idle = 0
        for _ in range(limit):
            await FallingEdge(d.clk)
            self.cycle += 1
            self.ready = self.ready_now()
            d.fft_cp_ready.value = self.ready
            self.monitor()
            d.sync_start_valid.value = 0
            d.sync_step_valid.value = 0
            d.ctl_frame_ack.value = 0
            if self.idle_ok is not None:
                d.ctl_frame_ok.value = self.idle_ok

            # Schedule reads against pending requests
            # The clock that drives the ack still counts as waiting, because the
            # framer samples the ack on the next edge.
            waiting = self.ack_delay is not None or int(d.cp_frame_req.value)
            if int(d.sched_rd_en.value):
                self.ctl_log.append(
                    ("read", int(d.sched_rd_bank.value), int(d.sched_rd_addr.value), bool(waiting))
                )

            # ctl answer
            if int(d.cp_frame_req.value):
                self.frame_reqs += 1
                self.ack_delay = self.fixed_ack_delay or self.rng.randint(1, 4)
            elif self.ack_delay is not None:
                self.ack_delay -= 1
            if self.ack_delay == 0:
                self.ack_delay = None
                d.ctl_frame_ack.value = 1
                ok = self.ctl_ok and self.frame_acks < len(self.frames)
                d.ctl_frame_ok.value = int(ok)
                bank = get_field(self.frames[self.frame_acks].tmpl, "BANK") if ok else None
                self.ctl_log.append(("answer", int(ok), bank, False))
                if ok:
                    f = self.frames[self.frame_acks]
                    self.frame_acks += 1
                    d.act_tmpl.value = f.template()
                    d.act_num_symbols.value = f.num_symbols
                    d.act_continue.value = int(f.cont)
                    self.sched = f.sched

            # Schedule read, three cycles
            self.sched_pipe.insert(0, None)
            if int(d.sched_rd_en.value):
                self.sched_pipe[0] = int(d.sched_rd_addr.value)
            addr = self.sched_pipe.pop()
            d.sched_rd_data.value = self.sched[addr] if addr is not None else 0

            if int(d.desc_capture_valid.value):
                self.captures.append(int(d.desc_capture_bank.value))
            if int(d.cp_frame_end.value):
                self.frame_ends += 1
            if int(d.events.value) >> CP_DROP & 1:
                self.events += 1
            if int(d.events.value) >> FRAME_END & 1:
                self.frame_end_events += 1
            if int(d.cp_sym_start.value):
                self.sym_starts += 1
                self.sym_start_cycles.append(self.cycle)

            # mrx_ctl registers the request OR the hold, and mrx_fe stops or
            # restarts a lane one cycle after that, at a sample boundary
            hold = int(d.cp_ant_hold.value)
            self.fe_power = self.power_pipe.pop(0)
            self.power_pipe.append(self.pm | hold)
            self.hold_log.append(hold)

            # fe beat and timed actions
            if self.beats:
                beat = self.beats.pop(0)
                if beat is None:
                    d.fe_valid.value = 0
                else:
                    a, k, first, run = beat
                    if first:
                        for act in self.actions.pop(k, []):
                            act()
                        self.sample_power = self.fe_power
                    if self.fe_model:
                        run &= self.sample_power
                    if run >> a & 1:
                        self.fe_beats[a] += 1
                        d.fe_valid.value = 1
                        d.fe_ant.value = a
                        d.fe_index.value = k
                        d.fe_data.value = sample(a, k)
                        d.fe_running.value = run
                    else:
                        d.fe_valid.value = 0
            else:
                d.fe_valid.value = 0
            d.pm_ant_request.value = self.pm
            # The interleaver holds up to two fetched entries outside the
            # queue level, so the link must stay idle for a while
            if not self.beats and self.current is None and self.drained():
                idle += 1
                if idle >= DRAIN_CYCLES:
                    return
            else:
                idle = 0
        raise AssertionError("watchdog: cycle bound reached")

    def drained(self):
        return int(self.dut.cp_fft_valid.value) == 0 and int(self.dut.sts_queue_level.value) == 0

    def monitor(self):
        d = self.dut
        valid = int(d.cp_fft_valid.value)
        if self.current is not None:
            desc, ant, data, n = self.current
            assert valid, "window must stream on consecutive clocks"
            assert not int(d.cp_fft_sof.value)
            data.append(int(d.cp_fft_data.value))
            eof = int(d.cp_fft_eof.value)
            assert eof == (len(data) == n), "eof must mark sample N-1"
            if eof:
                self.items.append(("window", desc, ant, data, self.current_peak))
                self.item_cycles.append(self.cycle)
                self.current = None
                if n > self.last_size:
                    self.last_large_end = self.cycle
                self.last_size = n
            return
        if not valid:
            return
        assert int(d.cp_fft_sof.value), "a window starts with sof"
        if not self.ready:
            return
        desc = int(d.cp_fft_desc.value)
        if int(d.cp_fft_marker.value):
            assert int(d.cp_fft_eof.value)
            self.items.append(("marker", desc, None, None, None))
            self.item_cycles.append(self.cycle)
            return
        n = 1 << get_field(desc, "FFT_LOG2")
        self.current = (desc, int(d.cp_fft_ant.value), [int(d.cp_fft_data.value)], n)
        self.current_peak = int(d.cp_fft_peak.value)

    def start_frame(self, at_index, start_index):
        def pulse():
            self.dut.sync_start_valid.value = 1
            self.dut.sync_start_index.value = start_index

        self.at(at_index, pulse)

    def plan_steps_and_masks(self, symbols):
        for sym in symbols:
            if sym.step:
                mid = sym.start + (sym.g + sym.n) // 2

                def pulse(step=sym.step):
                    self.dut.sync_step_valid.value = 1
                    self.dut.sync_step.value = step & 3

                self.at(mid, pulse)

            def set_pm(pm=sym.pm):
                self.pm = pm

            self.at(sym.start - 8, set_pm)


def check_items(bench, expected, allow_drops=False):
    got = bench.items
    k = 0
    prev_marker = False
    markers = 0
    empty = 0
    for desc, windows in expected:
        assert k < len(got), f"missing symbol {get_field(desc, 'SYMBOL')}"
        kind, gdesc, _, _, _ = got[k]
        if not windows:
            # A symbol with no active antenna leaves as a marker without a drop event
            assert kind == "marker" and gdesc == set_field(desc, "DROP", 1), "empty-mask marker"
            k += 1
            empty += 1
            prev_marker = True
            continue
        if kind == "marker":
            assert allow_drops, "unexpected drop marker"
            assert gdesc == set_field(desc, "DROP", 1), "marker descriptor"
            k += 1
            markers += 1
            prev_marker = True
            continue
        want = desc
        if prev_marker:
            want = set_field(want, "SEG_START", 1)
        for ant, data, peak in windows:
            kind, gdesc, gant, gdata, gpeak = got[k]
            assert kind == "window", "window expected"
            assert gdesc == want, (
                f"descriptor of symbol {get_field(desc, 'SYMBOL')}: "
                f"{gdesc:#046x} != {want:#046x}"
            )
            assert gant == ant, f"antenna {gant} != {ant}"
            assert len(gdata) == len(data)
            bad = [q for q in range(len(data)) if gdata[q] != data[q]]
            assert not bad, f"symbol {get_field(desc, 'SYMBOL')} ant {ant}: samples {bad[:8]} differ"
            assert gpeak == peak, f"peak {gpeak} != {peak}"
            k += 1
        prev_marker = False
    assert k == len(got), f"{len(got) - k} unexpected items on the FFT link"
    assert bench.events == markers, f"CP_DROP events {bench.events} != markers {markers}"
    assert len(bench.captures) == len(expected), "one capture per non-skip symbol"
    return markers


def make_frame(rng, log2n, guard, offset, sched, cont=False, bank=0, frame=0, steps=None, masks=None):
    tmpl = rng.getrandbits(176)
    tmpl = set_field(tmpl, "BANK", bank)
    tmpl = set_field(tmpl, "FRAME", frame)
    return Frame(tmpl, log2n, guard, offset, sched, cont, steps or {}, masks or {})


def data_sched(count, burst_at=(0,), skips=(), pre=()):
    """Bursts start at burst_at and after every skip, and end before them, so
    no skip lies inside a burst."""
    starts = set(burst_at) | {j + 1 for j in skips}
    out = []
    for j in range(count):
        if j in skips:
            out.append(sched_entry(KIND_SKIP))
            continue
        kind = KIND_PREAMBLE if j in pre else KIND_DATA
        out.append(
            sched_entry(
                kind,
                pre_layer=j & 1,
                burst_start=int(j in starts),
                burst_end=int(j + 1 in starts or j + 1 in skips or j == count - 1),
                user=(j * 3) & 15,
                mod0=j & 3,
                mod1=(j >> 1) & 3,
                report=j & 7,
            )
        )
    return out


async def run_chain(bench, frames, lead=40, tail=600, limit=400000, model=None, setup=None):
    """Frames joined by continue, started by one sync start; returns expected items.

    setup, if given, is called with the symbol timeline and returns the lanes map of
    queue_samples.
    """
    start = bench.index + lead
    bench.frames += frames
    symbols, end = timeline(frames, start, bench.pm)
    bench.start_frame(bench.index + 2, start)
    bench.plan_steps_and_masks(symbols)
    lanes = setup(symbols) if setup else None
    bench.queue_samples(end - bench.index + tail, lanes)
    expected, model = expected_items(frames, symbols, bench.running, model)
    await bench.run(limit)
    return expected, model, symbols


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------


@cocotb.test()
async def test_basic_frame(dut):
    """One frame with skip, data and preamble symbols, and framing stops after it."""
    b = Bench(dut, 11)
    await b.start()
    f = make_frame(b.rng, 8, 1, 9, data_sched(6, skips=(2,), pre=(0,)), bank=1)
    exp, _, symbols = await run_chain(b, [f])
    check_items(b, exp)
    assert b.frame_ends == 1
    assert b.captures == [1] * 5, "one capture per non-skip symbol, with its bank"
    assert int(dut.cp_framing.value) == 0


@cocotb.test()
async def test_first_cycle_after_reset(dut):
    """Beats and a sync start on the first cycle after reset."""
    b = Bench(dut, 12)
    b.idle()
    f = make_frame(b.rng, 7, 3, 2, data_sched(3))
    b.frames.append(f)
    start = b.index + 30
    symbols, end = timeline([f], start, b.pm)
    exp, _ = expected_items([f], symbols, b.running)
    b.queue_samples(end - b.index + 400)
    await mrx_bench.start(dut, WATCHDOG_CYCLES, reset_cycles=5,
                          idle={"sync_start_valid": 1, "sync_start_index": start})
    d = b.dut
    d.sync_start_valid.value = 1
    d.sync_start_index.value = start
    a, k, _, _ = b.beats.pop(0)
    d.fe_valid.value = 1
    d.fe_ant.value = a
    d.fe_index.value = k
    d.fe_data.value = sample(a, k)
    await b.run(100000)
    check_items(b, exp)


@cocotb.test()
async def test_continue_and_sizes(dut):
    """512, 128 and 512 points joined by continue, with offset changes and a one-sample overlap."""
    b = Bench(dut, 13)
    await b.start()
    b.ready_prob = 0.9
    frames = [
        make_frame(b.rng, 9, 1, 0, data_sched(4), cont=True, bank=0, frame=1, steps={3: -1}),
        make_frame(b.rng, 7, 3, 4, data_sched(5, skips=(1,)), cont=True, bank=1, frame=2),
        make_frame(b.rng, 9, 2, 17, data_sched(3, burst_at=(0, 2)), cont=False, bank=0, frame=3),
    ]
    exp, _, _ = await run_chain(b, frames)
    check_items(b, exp)
    assert b.frame_ends == 3
    assert b.frame_reqs == 3
    assert b.frame_end_events == 3, "one FRAME_END per continued frame"


@cocotb.test()
async def test_timing_steps(dut):
    """Steps of -1 and +1 with the window at both ends of the prefix."""
    b = Bench(dut, 14)
    await b.start()
    frames = [
        make_frame(b.rng, 8, 1, 0, data_sched(6), cont=True, steps={0: -1, 1: -1, 3: 1}),
        make_frame(b.rng, 8, 1, 32, data_sched(6, burst_at=(0, 3)), cont=True,
                   steps={1: 1, 2: -1, 4: -1, 5: -1}),
        make_frame(b.rng, 7, 0, 32, data_sched(3), steps={0: -1}),
    ]
    exp, _, _ = await run_chain(b, frames)
    check_items(b, exp)
    steps = [get_field(d, "STEP_ACC") for d, _ in exp]
    assert any(s != 0 for s in steps)


@cocotb.test()
async def test_antenna_mask(dut):
    """pm_ant_request changes between symbols, including an empty mask."""
    b = Bench(dut, 15)
    await b.start()
    full = b.running
    masks = {0: full, 1: 1, 2: 2 if b.num_ant > 1 else 1, 3: full, 4: 0, 5: full}
    f = make_frame(b.rng, 7, 1, 8, data_sched(7), masks=masks)
    exp, _, _ = await run_chain(b, [f])
    assert sum(1 for d, w in exp if not w) == 1
    check_items(b, exp)


@cocotb.test()
async def test_overflow_drop(dut):
    """FFT ready held low until the window FIFO overflows, then released."""
    b = Bench(dut, 16)
    await b.start()
    n_max = 1 << int(os.environ.get("MRX_FFT_LOG2_MAX", "11"))
    f = make_frame(b.rng, 9, 1, 20, data_sched(4 * n_max // 512 + 6))
    b.stall_until = 4 * (512 + 64) * (2 * n_max // 512 + 3)
    exp, _, _ = await run_chain(b, [f])
    markers = check_items(b, exp, allow_drops=True)
    assert markers >= 1, "the stall must overflow the window FIFO"
    assert int(dut.sts_dropped.value) == markers


@cocotb.test()
async def test_reset_under_traffic(dut):
    """Reset in the middle of a frame, then a clean frame."""
    b = Bench(dut, 17)
    await b.start()
    b.ready_prob = 0.7
    f = make_frame(b.rng, 8, 1, 10, data_sched(6))
    b.frames.append(f)
    start = b.index + 30
    b.start_frame(b.index + 2, start)
    b.queue_samples(900)
    for _ in range(2600):
        await FallingEdge(dut.clk)
        b.cycle += 1
        b.ready = b.ready_now()
        dut.fft_cp_ready.value = b.ready
        b.monitor()
        if int(dut.cp_frame_req.value):
            b.ack_delay = 1
        if b.ack_delay == 0:
            dut.ctl_frame_ack.value = 1
            dut.ctl_frame_ok.value = 1
            dut.act_tmpl.value = f.template()
            dut.act_num_symbols.value = f.num_symbols
            b.sched = f.sched
            b.frame_acks = 1
            b.ack_delay = None
        else:
            dut.ctl_frame_ack.value = 0
            if b.ack_delay is not None:
                b.ack_delay -= 1
        dut.sync_start_valid.value = 0
        b.sched_pipe.insert(0, None)
        if int(dut.sched_rd_en.value):
            b.sched_pipe[0] = int(dut.sched_rd_addr.value)
        addr = b.sched_pipe.pop()
        dut.sched_rd_data.value = b.sched[addr] if addr is not None else 0
        beat = b.beats.pop(0)
        if beat and beat[2]:
            for act in b.actions.pop(beat[1], []):
                act()
        dut.fe_valid.value = int(beat is not None)
        if beat:
            dut.fe_ant.value = beat[0]
            dut.fe_index.value = beat[1]
            dut.fe_data.value = sample(beat[0], beat[1])
    assert b.items, "some windows must have left before the reset"
    await b.reset(6)
    assert int(dut.cp_framing.value) == 0
    b.beats = []
    b.items = []
    b.current = None
    b.frames = []
    b.frame_acks = 0
    b.events = 0
    f2 = make_frame(b.rng, 7, 2, 3, data_sched(4))
    exp, _, _ = await run_chain(b, [f2], model=DescModel())
    check_items(b, exp)


@cocotb.test()
async def test_late_and_rejected_start(dut):
    """A start index already passed is dropped and counted, a rejected start is not framed."""
    b = Bench(dut, 18)
    await b.start()
    f = make_frame(b.rng, 7, 1, 5, data_sched(2))
    b.frames.append(f)
    b.start_frame(b.index + 20, b.index + 10)
    b.queue_samples(200)
    await b.run(20000)
    assert b.frame_reqs == 0 and not b.items
    assert int(dut.sts_late_starts.value) == 1
    b.ctl_ok = False
    b.start_frame(b.index + 5, b.index + 60)
    b.queue_samples(200)
    await b.run(20000)
    assert b.frame_reqs == 1 and not b.items and int(dut.cp_framing.value) == 0
    b.ctl_ok = True
    exp, _, _ = await run_chain(b, [f])
    check_items(b, exp)
    assert b.frame_end_events == 1, "one FRAME_END for the one accepted frame"

    # An accepted start whose index passes before the answer raises FRAME_END
    b.fixed_ack_delay = 4
    b.frames.append(f)
    acks = b.frame_acks
    b.start_frame(b.index + 5, b.index + 6)
    b.queue_samples(200)
    await b.run(20000)
    assert b.frame_acks == acks + 1, "the late start must have been accepted"
    assert int(dut.sts_late_starts.value) == 2
    assert b.frame_end_events == 2, "an accepted start that passed raises FRAME_END"
    assert int(dut.cp_framing.value) == 0


@cocotb.test()
async def test_jitter(dut):
    """fe beats with bursts and gaps, FFT ready on half the cycles."""
    b = Bench(dut, 19)
    await b.start()
    b.jitter = 0.2
    b.ready_prob = 0.5
    frames = [
        make_frame(b.rng, 8, 0, 40, data_sched(4), cont=True, steps={1: 1}),
        make_frame(b.rng, 7, 1, 16, data_sched(4), steps={2: -1}),
    ]
    exp, _, _ = await run_chain(b, frames)
    check_items(b, exp)


@cocotb.test()
async def test_size_2048(dut):
    """One frame at 2048 points after a 128-point frame."""
    b = Bench(dut, 20)
    await b.start()
    frames = [
        make_frame(b.rng, 7, 3, 1, data_sched(3), cont=True),
        make_frame(b.rng, 11, 3, 60, data_sched(2)),
    ]
    exp, _, _ = await run_chain(b, frames)
    check_items(b, exp)


@cocotb.test(skip=os.environ.get("MRX_FFT_LOG2_MAX", "11") != "12")
async def test_size_drop_large(dut):
    """4096 to 128 and back to 4096 points at G = N/32 with the FFT holding small frames.

    Only the large build holds 4096-point windows, so the small build skips this case.
    """
    b = Bench(dut, 21)
    await b.start()

    def fft_rule():
        # A smaller window waits until the larger one has cleared the pipeline
        if b.current is not None or not int(dut.cp_fft_valid.value):
            return True
        n = 1 << get_field(int(dut.cp_fft_desc.value), "FFT_LOG2")
        if int(dut.cp_fft_marker.value) or n >= b.last_size:
            return True
        return b.cycle - b.last_large_end >= b.last_size

    b.ready_rule = fft_rule
    frames = [
        make_frame(b.rng, 12, 3, 64, data_sched(2), cont=True),
        make_frame(b.rng, 7, 3, 2, data_sched(30), cont=True),
        make_frame(b.rng, 12, 3, 64, data_sched(2)),
    ]
    exp, _, _ = await run_chain(b, frames, limit=600000)
    check_items(b, exp)


@cocotb.test()
async def test_answer_needs_ack(dut):
    """ctl_frame_ok held high between acks is ignored until the continuation is answered."""
    b = Bench(dut, 24)
    await b.start()
    b.idle_ok = 1
    frames = [
        make_frame(b.rng, 7, 2, 6, data_sched(3), cont=True, bank=0, frame=1),
        make_frame(b.rng, 7, 1, 0, data_sched(2), cont=True, bank=1, frame=2),
        make_frame(b.rng, 7, 3, 4, data_sched(2, skips=(0,)), cont=False, bank=0, frame=3),
    ]
    exp, _, _ = await run_chain(b, frames)
    check_items(b, exp)
    assert b.frame_ends == 3 and b.frame_reqs == 3

    # Read order against the answers
    answers = [entry for entry in b.ctl_log if entry[0] == "answer"]
    assert [entry[2] for entry in answers] == [get_field(f.tmpl, "BANK") for f in frames]

    # No read is legal before the answer, because every entry of the current
    # frame has been used and the bank of the next one is not yet known.
    early = [entry for entry in b.ctl_log if entry[0] == "read" and entry[3]]
    assert not early, f"schedule read before the frame answer: {early}"
    for position, entry in enumerate(b.ctl_log):
        if entry[0] != "answer":
            continue
        following = [e for e in b.ctl_log[position + 1:] if e[0] == "read"]
        assert following, "an accepted frame must read its schedule"
        assert following[0][1:3] == (entry[2], 0), (
            f"first read after the answer is bank {following[0][1]} entry {following[0][2]}"
        )


@cocotb.test()
async def test_open_burst_end(dut):
    """Frames whose last data symbol leaves its burst open and whose last
    symbols are skips. The first skip sends one marker with BURST_END set,
    BURST_START and REPORT clear, no windows and no CP_DROP, so the segment
    and burst end reach the later units. The marker leaves within one symbol
    period of the skip's start, right after the last data symbol's windows.
    A skip after a closed burst, and the later skips, send nothing."""
    b = Bench(dut, 31)
    await b.start()

    def open_sched(data, skips):
        out = [sched_entry(KIND_DATA, burst_start=int(j == 0), user=j, mod0=j & 3) for j in range(data)]
        return out + [sched_entry(KIND_SKIP, burst_start=1, user=5, report=7) for _ in range(skips)]

    closed = data_sched(4, skips=(3,))
    frames = [
        make_frame(b.rng, 7, 1, 4, open_sched(5, 1), cont=True, bank=0, frame=0),
        make_frame(b.rng, 7, 3, 0, open_sched(3, 3), cont=True, bank=1, frame=1),
        make_frame(b.rng, 7, 2, 2, closed, cont=False, bank=0, frame=2),
    ]
    exp, _, symbols = await run_chain(b, frames)
    check_items(b, exp)
    ends = [k for k, item in enumerate(b.items) if get_field(item[1], "KIND") == KIND_SKIP]
    assert len(ends) == 2, f"{len(ends)} burst-end markers for two open bursts"
    assert b.events == 0, "a burst-end marker raises no CP_DROP"
    assert int(dut.sts_dropped.value) == 0 and int(dut.sts_lost.value) == 0
    first_skips = [k for k, sym in enumerate(symbols)
                   if sym.entry & 3 == KIND_SKIP and symbols[k - 1].entry & 3 != KIND_SKIP and k > 0]
    for k, item in zip(first_skips[:2], ends):
        desc = b.items[item][1]
        assert get_field(desc, "BURST_END") and not get_field(desc, "BURST_START")
        assert get_field(desc, "SYMBOL") == symbols[k].index
        period = 4 * (symbols[k].n + symbols[k].g)
        delay = b.item_cycles[item] - b.sym_start_cycles[k]
        dut._log.info("burst-end marker of symbol %d leaves %d clocks after its start (T = %d)",
                      symbols[k].index, delay, period)
        assert 0 < delay < period, f"marker {delay} clocks after the skip start, T = {period}"


@cocotb.test()
async def test_open_burst_end_queue_full(dut):
    """A burst of 68 data symbols without BURST_END and one skip that ends the
    frame, with the FFT stalled until 40 clocks after the skip's start. The
    open burst stops short of the last queue entry, so the skip's burst-end
    marker takes it and leaves after every other symbol, once, with no
    CP_DROP of its own."""
    b = Bench(dut, 33)
    await b.start()
    count = 69
    sched = [sched_entry(KIND_DATA, burst_start=int(j == 0), user=j & 15) for j in range(count - 1)]
    sched.append(sched_entry(KIND_SKIP))
    f = make_frame(b.rng, 7, 3, 2, sched)
    b.ready_rule = lambda: len(b.sym_start_cycles) > count - 1 and b.cycle >= b.sym_start_cycles[count - 1] + 40
    await run_chain(b, [f], limit=300000)

    kinds = [(kind, get_field(desc, "KIND"), get_field(desc, "SYMBOL")) for kind, desc, _, _, _ in b.items]
    ends = [k for k, (kind, desc_kind, _) in enumerate(kinds) if desc_kind == KIND_SKIP]
    lost = int(dut.sts_lost.value)
    drops = sum(1 for kind, desc_kind, _ in kinds if kind == "marker" and desc_kind != KIND_SKIP)
    symbols = {symbol for _, _, symbol in kinds}
    dut._log.info("%d symbols on the link, %d dropped, %d lost", len(symbols), drops, lost)
    assert lost >= 1, "the skip must find the window queue full"
    assert ends == [len(kinds) - 1], f"burst-end markers at {ends} of {len(kinds)} items"
    assert kinds[-1][0] == "marker" and kinds[-1][2] == count - 1
    desc = b.items[-1][1]
    assert get_field(desc, "BURST_END") and not get_field(desc, "BURST_START") and get_field(desc, "DROP")
    assert get_field(desc, "FRAME_LAST") and get_field(desc, "REPORT") == 0 and get_field(desc, "ANT_MASK") == 0
    assert len(b.captures) == len(symbols), "every capture reaches the link once"
    assert int(dut.sts_dropped.value) == drops, "STS2 counts the overflow drops only"
    assert b.events == drops + lost, "no CP_DROP for the burst-end marker"
    assert int(dut.cp_framing.value) == 0


OPEN_DATA = 68
FIT_ML = 2
FIT_LS = 0


async def open_burst_at_queue_bound(dut, seed, target, skips, fit_change):
    """Frame A holds OPEN_DATA data symbols of one burst without BURST_END and
    ends in skip symbols. The continued frame B holds a burst of three data
    symbols, after one skip of its own when fit_change is set, in which case
    A runs in FIT_MODE 2 and B in FIT_MODE 0. The FFT is held so that the
    queue fills while A's burst is open and holds target entries when A's
    first skip starts, as far as the design lets it. One entry is then freed
    during A's skips, or, with fit_change, two during B's skip, and the FFT
    runs again 40 clocks after the first symbol of B's burst."""
    b = Bench(dut, seed)
    await b.start()
    skip_b = OPEN_DATA + skips
    burst_b = skip_b + int(fit_change)
    level_at_skip = []

    def floor():
        if not fit_change:
            return target - 1
        return target - 2 if len(b.sym_start_cycles) > skip_b else target

    def rule():
        starts = b.sym_start_cycles
        level = int(dut.sts_queue_level.value)
        if len(starts) < OPEN_DATA:
            return False
        if len(starts) == OPEN_DATA:
            if int(dut.cp_sym_start.value):
                level_at_skip.append(level)
            return b.cycle >= starts[-1] + 40 and level > target
        if len(starts) <= burst_b or b.cycle < starts[burst_b] + 40:
            return b.cycle >= starts[-1] + 40 and level > floor()
        return True

    sched_a = [sched_entry(KIND_DATA, burst_start=int(j == 0), user=j & 15) for j in range(OPEN_DATA)]
    sched_a += [sched_entry(KIND_SKIP, burst_start=1, report=5) for _ in range(skips)]
    sched_b = [sched_entry(KIND_SKIP)] if fit_change else []
    sched_b += [sched_entry(KIND_DATA, burst_start=int(j == 0), burst_end=int(j == 2), user=j) for j in range(3)]
    frame_a = make_frame(b.rng, 7, 0, 2, sched_a, cont=True, bank=0, frame=4)
    frame_b = make_frame(b.rng, 7, 0, 2, sched_b, cont=False, bank=1, frame=5)
    frame_a.tmpl = set_field(frame_a.tmpl, "FIT_MODE", FIT_ML if fit_change else FIT_LS)
    frame_b.tmpl = set_field(frame_b.tmpl, "FIT_MODE", FIT_LS)
    b.ready_rule = rule
    exp, _, _ = await run_chain(b, [frame_a, frame_b], limit=400000)

    lost = int(dut.sts_lost.value)
    dut._log.info("queue level %s at the first skip, %d symbols lost", level_at_skip, lost)
    assert level_at_skip and level_at_skip[0] >= 63, "the queue must be at its bound when the skip starts"

    # Items against the model, skipping the symbols that a full queue lost
    ignore = (1 << 176) - 1 ^ (1 << 47)
    expected = {(get_field(d, "FRAME"), get_field(d, "SYMBOL"), get_field(d, "KIND")): (d, w) for d, w in exp}
    want_markers = [d for d, _ in exp if get_field(d, "KIND") == KIND_SKIP]
    markers = []
    drops = 0
    windows = {}
    for k, (kind, desc, ant, data, _) in enumerate(b.items):
        key = (get_field(desc, "FRAME"), get_field(desc, "SYMBOL"), get_field(desc, "KIND"))
        assert key in expected, f"item {k} belongs to no symbol: {key}"
        want, want_windows = expected[key]
        assert desc & ignore == set_field(want, "DROP", int(kind == "marker")) & ignore, f"descriptor of {key}"
        if key[2] == KIND_SKIP:
            markers.append((k, desc))
        elif kind == "marker":
            drops += 1
        else:
            match = [w for w in want_windows if w[0] == ant]
            assert match and match[0][1] == data, f"window of {key} antenna {ant}"
            windows.setdefault(key, []).append(k)

    # One burst-end marker, after A's data symbols and before B's burst
    assert len(markers) == len(want_markers) == 1, f"{len(markers)} burst-end markers for one open burst"
    at, desc = markers[0]
    assert get_field(desc, "FIT_MODE") == (FIT_ML if fit_change else FIT_LS), "marker takes its own frame's FIT_MODE"
    assert get_field(desc, "FRAME") == 4 and get_field(desc, "BANK") == 0, "marker takes its own frame's descriptor"
    before = [k for k, item in enumerate(b.items) if get_field(item[1], "FRAME") == 4 and k != at]
    after = [k for k, item in enumerate(b.items) if get_field(item[1], "FRAME") == 5]
    assert before and max(before) < at, "the marker follows every item of the burst it ends"
    assert after and min(after) > at, "the marker precedes the next burst"

    # Every burst seen on the link is ended before the next one starts
    open_burst = False
    last = None
    for kind, desc, _, _, _ in b.items:
        key = (get_field(desc, "FRAME"), get_field(desc, "SYMBOL"))
        if key == last:
            continue
        last = key
        if get_field(desc, "BURST_START"):
            assert not open_burst, f"symbol {key} starts a burst while one is open"
        closes = get_field(desc, "BURST_END") or get_field(desc, "FRAME_LAST")
        open_burst = not closes and get_field(desc, "KIND") != KIND_SKIP
    assert not open_burst, "a burst is left open at the end"

    symbols = {(get_field(d, "FRAME"), get_field(d, "SYMBOL")) for _, d, _, _, _ in b.items}
    assert len(b.captures) == len(symbols), "every capture reaches the link once"
    assert int(dut.sts_dropped.value) == drops, "STS2 counts the overflow drops only"
    assert b.events == drops + lost, "CP_DROP counts drops and lost symbols, not the marker"
    assert int(dut.cp_framing.value) == 0 and int(dut.sts_queue_level.value) == 0


@cocotb.test()
async def test_open_burst_end_queue_63_one_skip(dut):
    """Open burst at a queue of 63 entries, one closing skip."""
    await open_burst_at_queue_bound(dut, 41, 63, 1, False)


@cocotb.test()
async def test_open_burst_end_queue_64_one_skip(dut):
    """Open burst at a full queue, one closing skip."""
    await open_burst_at_queue_bound(dut, 42, 64, 1, False)


@cocotb.test()
async def test_open_burst_end_queue_63_two_skips(dut):
    """Open burst at a queue of 63 entries, two closing skips."""
    await open_burst_at_queue_bound(dut, 43, 63, 2, False)


@cocotb.test()
async def test_open_burst_end_queue_64_two_skips(dut):
    """Open burst at a full queue, two closing skips."""
    await open_burst_at_queue_bound(dut, 44, 64, 2, False)


@cocotb.test()
async def test_open_burst_end_fit_mode_change(dut):
    """ML burst of frame A open at a full queue with one skip, and frame B in
    FIT_MODE 0 starting with a skip, during which two entries are freed."""
    await open_burst_at_queue_bound(dut, 45, 64, 1, True)


def prev_symbol(by_symbol, sym):
    """The non-skip symbol before sym in the frame."""
    earlier = [s for s in by_symbol if s < sym]
    return max(earlier) if earlier else None


@cocotb.test()
async def test_queue_full_lost(dut):
    """FFT ready held low until the window queue is full, then every capture is accounted for."""
    b = Bench(dut, 22)
    await b.start()
    count = 84
    f = make_frame(b.rng, 7, 3, 2, data_sched(count, skips=(3, 40), burst_at=(0, 50)))
    b.stall_until = 4 * 132 * 78
    exp, _, _ = await run_chain(b, [f], limit=200000)

    # Symbols that reached the link, as windows or a marker
    by_symbol = {get_field(d, "SYMBOL"): (d, w) for d, w in exp}
    seen = []
    markers = 0
    k = 0
    got = b.items
    while k < len(got):
        kind, gdesc, _, _, _ = got[k]
        sym = get_field(gdesc, "SYMBOL")
        assert sym in by_symbol, f"symbol {sym} is not a non-skip symbol of the frame"
        assert not seen or sym > seen[-1], f"symbol {sym} out of order"
        desc, windows = by_symbol[sym]
        if seen and seen[-1] != prev_symbol(by_symbol, sym):
            assert get_field(gdesc, "SEG_START"), f"symbol {sym} after a lost symbol starts a segment"
        if kind == "marker":
            assert set_field(gdesc, "SEG_START", 0) == set_field(
                set_field(desc, "DROP", 1), "SEG_START", 0
            ), "marker descriptor"
            markers += 1
            k += 1
        else:
            for ant, data, peak in windows:
                kind, gdesc, gant, gdata, gpeak = got[k]
                assert kind == "window" and get_field(gdesc, "SYMBOL") == sym
                assert set_field(gdesc, "SEG_START", 0) == set_field(desc, "SEG_START", 0)
                assert gant == ant and gdata == data and gpeak == peak, f"symbol {sym} ant {ant}"
                k += 1
        seen.append(sym)

    lost = len(exp) - len(seen)
    assert lost >= 1, "the stall must fill the window queue"
    assert len(b.captures) == len(seen), (
        f"{len(b.captures)} captures but {len(seen)} symbols reached the FFT link"
    )
    assert int(dut.sts_lost.value) == lost, "STS3 counts the lost symbols"
    assert int(dut.sts_dropped.value) == markers, "STS2 counts the overflow drops"
    assert b.events == markers + lost, "one CP_DROP per dropped or lost symbol"


@cocotb.test()
async def test_lane_stops(dut):
    """A masked lane stops delivering samples part way through a window."""
    b = Bench(dut, 23)
    await b.start()
    full = b.running
    last = 1 << (b.num_ant - 1)
    masks = {0: full, 2: full & ~last, 3: full}
    f = make_frame(b.rng, 8, 1, 10, data_sched(9), masks=masks)
    plan = {}

    def setup(symbols):
        # Symbol 1: the last antenna stops in the middle of its window
        down = symbols[1].window + 100
        up = symbols[3].start - 8

        def power_down():
            b.pm = full & ~last

        b.at(down, power_down)
        # Symbol 4: antenna 0 misses three samples and comes back
        gap = range(symbols[4].window + 60, symbols[4].window + 63)
        # Symbol 6: antenna 0 misses only the last sample of the window
        tail = symbols[6].window + symbols[6].n - 1
        # Symbol 7: antenna 0 misses only the first sample of the window
        head = symbols[7].window
        plan["dropped"] = {1, 4, 6, 7}

        def lanes(k):
            run = full
            if down <= k < up:
                run &= ~last
            if k in gap or k in (tail, head):
                run &= ~1
            return run

        return lanes

    exp, _, _ = await run_chain(b, [f], setup=setup)
    markers = [get_field(d, "SYMBOL") for kind, d, _, _, _ in b.items if kind == "marker"]
    assert set(markers) == plan["dropped"], f"markers for symbols {markers}"
    check_items(b, exp, allow_drops=True)
    assert int(dut.sts_dropped.value) == len(plan["dropped"])


@cocotb.test()
async def test_late_drop_last_antenna(dut):
    """The last antenna misses one of the last samples of its window, after
    the windows of the lower antennas have closed, with the FFT always
    ready. The symbol must leave as one marker and none of its windows may
    reach the FFT link, so its drop state is final before its first window
    is offered."""
    b = Bench(dut, 29)
    await b.start()
    full = b.running
    last = 1 << (b.num_ant - 1)
    f = make_frame(b.rng, 7, 3, 2, data_sched(10))
    plan = {}
    offered = set()

    def setup(symbols):
        # Symbols 2, 4 and 6 lose their last, second-to-last and fourth-to-last sample
        misses = {}
        for number, back in ((2, 1), (4, 2), (6, 4)):
            sym = symbols[number]
            misses[sym.window + sym.n - back] = number
        plan["dropped"] = set(misses.values())
        plan["symbols"] = symbols

        def lanes(k):
            return full & ~last if k in misses else full

        return lanes

    def watch_sof():
        d = b.dut
        if int(d.cp_fft_valid.value) and int(d.cp_fft_sof.value) and not int(d.cp_fft_marker.value):
            offered.add(get_field(int(d.cp_fft_desc.value), "SYMBOL"))

    monitor = b.monitor

    def monitor_with_offers():
        watch_sof()
        monitor()

    b.monitor = monitor_with_offers
    exp, _, _ = await run_chain(b, [f], setup=setup)
    markers = [get_field(d, "SYMBOL") for kind, d, _, _, _ in b.items if kind == "marker"]
    assert set(markers) == plan["dropped"], f"markers for symbols {markers}"
    early = offered & plan["dropped"]
    assert not early, f"windows of dropped symbols {sorted(early)} were offered to the FFT"
    check_items(b, exp, allow_drops=True)
    assert int(dut.sts_dropped.value) == len(plan["dropped"])


@cocotb.test()
async def test_power_change_no_drop(dut):
    """pm_ant_request changes inside windows, prefixes and at symbol starts.

    A model of mrx_ctl and mrx_fe powers a lane down only when neither the
    request nor cp_ant_hold holds it, and stops its beats from the next
    sample. No symbol may be dropped, and ANT_MASK follows the request at
    every symbol start.
    """
    b = Bench(dut, 31)
    await b.start()
    b.fe_model = True
    b.ready_prob = 0.8
    full = b.running
    frames = [
        make_frame(b.rng, 8, 1, 10, data_sched(10, skips=(4,)), cont=True, bank=0, frame=1),
        make_frame(b.rng, 7, 2, 0, data_sched(10), bank=1, frame=2, steps={2: -1, 5: -1, 7: 1}),
    ]
    start = b.index + 40
    b.frames += frames
    symbols, end = timeline(frames, start, b.pm)
    b.start_frame(b.index + 2, start)

    # Timing steps at mid-symbol, as the other cases do
    for sym in symbols:
        if sym.step:
            def pulse(step=sym.step):
                b.dut.sync_step_valid.value = 1
                b.dut.sync_step.value = step & 3

            b.at(sym.start + (sym.g + sym.n) // 2, pulse)

    # One request change per symbol, at a point that rotates through the
    # window middle, the window end, the prefix, the last sample and the
    # first sample of the next symbol
    changes = []
    pm = full
    for j in range(1, len(symbols)):
        prev, nxt = symbols[j - 1], symbols[j]
        point = j % 5
        if point == 0:
            index = prev.window + prev.n // 2
        elif point == 1:
            index = prev.window + prev.n - 1
        elif point == 2:
            index = prev.start + 3
        elif point == 3:
            index = nxt.start - 1
        else:
            index = nxt.start
        if index > nxt.start - 4:
            # A rise this close to the symbol start would meet the lane join,
            # which mrx_fe takes a few samples for
            new = pm & b.rng.randint(1, full)
            new = new or (pm & -pm)
        else:
            new = b.rng.randint(1, full)
        changes.append((index, new))
        pm = new

    for index, value in changes:
        def set_pm(value=value):
            b.pm = value

        b.at(index, set_pm)
    for sym in symbols:
        sym.pm = full
        for index, value in changes:
            if index <= sym.start:
                sym.pm = value
    b.queue_samples(end - b.index + 600)
    expected, _ = expected_items(frames, symbols, b.running)
    await b.run(600000)
    check_items(b, expected)
    assert b.events == 0, "a power change dropped a symbol"
    assert b.sym_starts == len(symbols), f"{b.sym_starts} cp_sym_start pulses for {len(symbols)} symbols"
    masks = [get_field(d, "ANT_MASK") for d, _ in expected]
    assert len(set(masks)) > 2, f"the request must vary, masks {masks}"
    assert min(b.fe_beats[:b.num_ant]) < max(b.fe_beats[:b.num_ant]), (
        "the fe model must have stopped a lane")
    assert int(dut.cp_ant_hold.value) == 0, "no hold once framing has stopped"


# ----------------------------------------------------------------------------
# pytest entries
# ----------------------------------------------------------------------------
# The small build runs every case of the module, which keeps the run directory
# name short, and test_size_drop_large skips itself there.
SMALL_TESTS = None
LARGE_TESTS = ["test_basic_frame", "test_timing_steps", "test_size_drop_large", "test_lane_stops",
               "test_late_drop_last_antenna", "test_power_change_no_drop", "test_open_burst_end",
               "test_open_burst_end_queue_full", "test_open_burst_end_queue_64_one_skip",
               "test_open_burst_end_fit_mode_change"]


def _sources():
    import mrx_runner

    common = ["mrx_clock_gate.v", "mrx_ram_sp.v", "mrx_ram_1r1w.v"]
    return [mrx_runner.RTL / "common" / c for c in common] + mrx_runner.filelist("cp/cp.f")


def _run(build, params, tests):
    import mrx_runner

    mrx_runner.run(
        toplevel="mrx_cp",
        sources=_sources(),
        test_module=sys.modules[__name__],
        build_name=build,
        parameters=params,
        checkers=["dv/sva/mrx_cp_checker.sv"],
        testcase=tests,
        extra_env={"MRX_FFT_LOG2_MAX": str(params["FFT_LOG2_MAX"])},
    )


def _select(tests):
    only = os.environ.get("MRX_CP_TESTS")
    return only.split(",") if only else tests


def test_cp_small():
    _run("cp_small", {"NUM_ANT": 2, "FFT_LOG2_MAX": 11}, _select(SMALL_TESTS))


def test_cp_large():
    _run("cp_large", {"NUM_ANT": 4, "FFT_LOG2_MAX": 12}, _select(LARGE_TESTS))
