# ============================================================================
# test_ctl_sched_full.py : schedule table and SCHED_LEAD, RTL and netlist
# ============================================================================

import os
import random
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "lib"))

import mrx_bench  # noqa: E402
import mrx_runner  # noqa: E402
from model_ctl import lead_skips  # noqa: E402

SEED = int(os.environ.get("MRX_SEED", "1"))
ENTRIES = 256
BANKS = 2
LEAD_DELAY = 3
READ_DELAY = 3
CLEAR_CYCLES = 2 * ENTRIES
WATCHDOG_CYCLES = 200_000


# ----------------------------------------------------------------------------
# Stimulus
# ----------------------------------------------------------------------------
def entry(rng, skip):
    kind = 0 if skip else rng.choice((1, 2, 3))
    return (rng.getrandbits(14) << 2) | kind


def random_phase(rng, count):
    """Writes and reads around the group edges, where SCHED_LEAD changes."""
    hot = [0, 1, 14, 15, 16, 17, 31, 32, 33, 127, 128, 129, 239, 240, 254, 255]
    ops = []
    for _ in range(count):
        bank = rng.randrange(BANKS)
        index = rng.choice(hot) if rng.random() < 0.5 else rng.randrange(ENTRIES)
        if rng.random() < 0.25:
            ops.append(("read", bank, index, 0))
        else:
            ops.append(("write", bank, index, entry(rng, rng.random() < 0.7)))
    return ops


def fill_phase(rng, bank):
    """Every entry of one bank written as skip in a random order, so every
    group fills, then the last entry made data and skip again."""
    order = list(range(ENTRIES))
    rng.shuffle(order)
    ops = [("write", bank, index, entry(rng, True)) for index in order]
    ops += [("write", bank, ENTRIES - 1, entry(rng, False)), ("write", bank, ENTRIES - 1, entry(rng, True))]
    ops += [("read", bank, rng.randrange(ENTRIES), 0) for _ in range(8)]
    return ops


# ----------------------------------------------------------------------------
# Bench
# ----------------------------------------------------------------------------
class SchedBench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.table = [[0] * ENTRIES for _ in range(BANKS)]
        self.leads = []
        self.cp_reads = []
        self.access = None
        self.access_granted = False
        self.access_read = None
        self.cycle = 0
        self.reset_edges = []
        self.checked = {"lead": 0, "cp": 0, "access": 0, "full": 0}

    def lead(self, bank):
        return lead_skips(self.table[bank])

    def core_reset(self):
        self.table = [[0] * ENTRIES for _ in range(BANKS)]
        self.cp_reads.clear()
        self.access = None
        self.access_granted = False
        self.access_read = None

    async def step(self, ops, cp_rate, hold_rate, in_reset=False):
        """One clock: check the outputs of the last edge, drive the inputs of
        this cycle, and follow the grant in the model."""
        dut = self.dut
        await FallingEdge(dut.clk)
        self.check_outputs()

        dut.rst_n.value = 0 if in_reset else 1
        if self.access is None and ops and not in_reset:
            self.access = ops.pop(0)
        cp_read = not in_reset and self.rng.random() < cp_rate
        cp_bank = self.rng.randrange(BANKS)
        cp_index = self.rng.randrange(ENTRIES)
        dut.sched_rd_en.value = int(cp_read)
        dut.sched_rd_bank.value = cp_bank
        dut.sched_rd_addr.value = cp_index
        if self.access is not None:
            kind, bank, index, data = self.access
            dut.access_valid.value = 1
            dut.access_write.value = int(kind == "write")
            dut.access_bank.value = bank
            dut.access_index.value = index
            dut.access_wdata.value = data
            dut.access_hold.value = int(self.rng.random() < hold_rate)
        else:
            dut.access_valid.value = 0
            dut.access_hold.value = 0

        await ReadOnly()
        granted = int(dut.access_granted.value)
        if in_reset:
            self.core_reset()
        else:
            assert not (granted and cp_read), "an access was granted beside an mrx_cp read"
            assert not (granted and self.access_granted), "an access was granted twice"
            if cp_read:
                self.cp_reads.append((self.cycle + READ_DELAY, self.table[cp_bank][cp_index]))
            if granted:
                kind, bank, index, data = self.access
                if kind == "write":
                    self.table[bank][index] = data
                else:
                    self.access_read = self.table[bank][index]
                self.access_granted = True
        self.leads.append((self.lead(0), self.lead(1)))
        self.reset_edges.append(in_reset)
        await RisingEdge(dut.clk)
        self.cycle += 1

    def check_outputs(self):
        dut = self.dut
        cycle = self.cycle
        if cycle == 0:
            return

        # SCHED_LEAD, three cycles behind the grant, or all skip out of reset
        if self.reset_edges[cycle - 1]:
            expected = (ENTRIES, ENTRIES)
        elif cycle >= LEAD_DELAY:
            expected = self.leads[cycle - LEAD_DELAY]
        else:
            expected = None
        if expected is not None:
            seen = (int(dut.lead_skip0.value), int(dut.lead_skip1.value))
            assert seen == expected, f"cycle {cycle}: lead skips {seen}, expected {expected}"
            self.checked["lead"] += 1
            self.checked["full"] += expected.count(ENTRIES)

        # mrx_cp read data
        if self.cp_reads and self.cp_reads[0][0] == cycle:
            _, word = self.cp_reads.pop(0)
            seen = int(dut.sched_rd_data.value)
            assert seen == word, f"cycle {cycle}: sched_rd_data 0x{seen:04x}, expected 0x{word:04x}"
            self.checked["cp"] += 1

        # Register access completion
        if self.access_granted and int(dut.access_done.value):
            if self.access[0] == "read":
                seen = int(dut.access_rdata.value)
                assert seen == self.access_read, f"cycle {cycle}: access_rdata 0x{seen:04x}, expected 0x{self.access_read:04x}"
                self.checked["access"] += 1
            self.access = None
            self.access_granted = False

    async def run(self, ops, cp_rate, hold_rate, limit):
        ops = list(ops)
        for _ in range(limit):
            if not ops and self.access is None:
                break
            await self.step(ops, cp_rate, hold_rate)
        assert not ops and self.access is None, f"{len(ops)} accesses left after {limit} cycles"
        for _ in range(LEAD_DELAY + READ_DELAY):
            await self.step([], cp_rate, hold_rate)

    async def reset(self, cycles):
        for _ in range(cycles):
            await self.step([], 0.0, 0.0, in_reset=True)


@cocotb.test()
async def sched_full(dut):
    await mrx_bench.start(
        dut,
        WATCHDOG_CYCLES,
        reset_cycles=1,
        idle={
            "sched_rd_en": 0,
            "sched_rd_bank": 0,
            "sched_rd_addr": 0,
            "access_valid": 0,
            "access_hold": 0,
            "access_write": 0,
            "access_bank": 0,
            "access_index": 0,
            "access_wdata": 0,
        },
    )
    rng = random.Random(SEED)
    bench = SchedBench(dut, rng)
    await bench.reset(3)

    # Table clear with mrx_cp reading, then both banks all skip
    await bench.run([("read", 0, 0, 0), ("read", 1, 255, 0)], cp_rate=0.3, hold_rate=0.0, limit=4 * CLEAR_CYCLES)

    # Random traffic, every group of each bank filled, traffic again
    await bench.run(random_phase(rng, 600), cp_rate=0.3, hold_rate=0.1, limit=20_000)
    for bank in range(BANKS):
        await bench.run(fill_phase(rng, bank), cp_rate=0.2, hold_rate=0.05, limit=20_000)
    await bench.run(random_phase(rng, 300), cp_rate=0.5, hold_rate=0.1, limit=20_000)

    # Core reset in mid-traffic, then traffic from the cleared table
    ops = random_phase(rng, 200)
    await bench.run(ops[:40], cp_rate=0.3, hold_rate=0.1, limit=20_000)
    await bench.reset(2)
    await bench.run(ops[40:], cp_rate=0.3, hold_rate=0.1, limit=20_000)

    dut._log.info(f"checks: {bench.checked}")
    assert bench.checked["full"] > 2 * ENTRIES
    assert bench.checked["cp"] > 500 and bench.checked["access"] > 100


# ----------------------------------------------------------------------------
# pytest entries
# ----------------------------------------------------------------------------
THIS = sys.modules[__name__]
COMMON = ["rtl/common/mrx_ram_sp.v", "rtl/common/mrx_ram_sp_macro.v"]


# The netlist view is Yosys's generic synthesis of mrx_ctl_sched with the RAM
# wrapper kept as an instance. It runs the same checks as the RTL, so a
# construct that simulation and synthesis read differently (an out-of-range
# select, for one) shows up as a failing check.
@pytest.mark.parametrize("view", ["rtl", "netlist"])
def test_ctl_sched_full(view):
    sources = ["rtl/ctl/mrx_ctl_sched.v"]
    if view == "netlist":
        sources = [mrx_runner.netlist("mrx_ctl_sched", sources, "ctl_sched", blackboxes=["rtl/common/mrx_ram_sp.v"])]
    mrx_runner.run(
        "mrx_ctl_sched",
        sources + COMMON,
        THIS,
        f"ctl_sched_{view}",
        testcase="sched_full",
    )
