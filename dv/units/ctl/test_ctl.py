# ============================================================================
# test_ctl.py : mrx_ctl unit tests
# ============================================================================

import logging
import os
import random
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge
from cocotbext.apb import ApbBus, ApbMaster

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "lib"))

import mrx_bench  # noqa: E402
import mrx_runner  # noqa: E402
import model_ctl  # noqa: E402
from model_ctl import (  # noqa: E402
    AntennaSelection,
    RegisterModel,
    agc_level,
    agc_update,
    frame_rules,
    lead_skips,
    regmap,
    set_to_words,
)

CLK_PS = 2000
PCLK_PS = int(os.environ.get("MRX_CTL_PCLK_PS", "10070"))
WATCHDOG_CYCLES = 400_000

EVT_REJECT = 8
EVT_SYNC_LOST = 9
EVT_FRAME_START = 15
EVT_FRAME_END = 16
EVT_APB_ERROR = 17
CTL_EVENTS = (EVT_REJECT, EVT_FRAME_START, EVT_APB_ERROR)

RESPONDER_IDS = (0x04, 0x10, 0x1C)
UNOWNED_ID = 0x3F
SCHED_ID = 0x00

UNITS = ["fe", "sync", "cp", "fft", "map", "ls", "tfit", "ffit", "eq", "llr"]

# Unit control and status fields as (port, unit, word, lowest bit), placed as
# the unit sections place them. A per-antenna port covers word + a for
# antenna a.
CFG_FIELDS = [
    ("cfg_fe_dc_enable", 0, 0, 0), ("cfg_fe_dc_shift", 0, 0, 4), ("cfg_fe_power_log2", 0, 0, 8),
    ("cfg_fe_nco_freq", 0, 1, 0),
    ("cfg_sync_framing_en", 1, 0, 0), ("cfg_sync_track_en", 1, 0, 1), ("cfg_sync_cp_shift", 1, 0, 4),
    ("cfg_sync_cp_metric_shift", 1, 0, 8), ("cfg_sync_xc_shift", 1, 0, 12), ("cfg_sync_ant_mask", 1, 0, 16),
    ("cfg_sync_cp_window", 1, 1, 0), ("cfg_sync_cp_symbols", 1, 1, 24), ("cfg_sync_cp_thresh", 1, 2, 0),
    ("cfg_sync_xc_start", 1, 3, 0), ("cfg_sync_xc_window", 1, 4, 0), ("cfg_sync_xc_thresh", 1, 5, 0),
    ("cfg_sync_frame_timeout", 1, 6, 0),
    ("cfg_sync_track_cp_window", 1, 8, 0), ("cfg_sync_track_xc_window", 1, 9, 0), ("cfg_sync_freq_p", 1, 10, 0),
    ("cfg_sync_freq_i", 1, 10, 4), ("cfg_sync_step_limit", 1, 10, 8), ("cfg_sync_track_lost", 1, 11, 0),
    ("cfg_eq_rank_log2", 8, 0, 0), ("cfg_eq_rank_own", 8, 0, 4),
]
STS_FIELDS = [
    ("sts_fe_power", 0, 0, 0), ("sts_fe_dc", 0, 4, 0), ("sts_fe_accepted", 0, 8, 0), ("sts_fe_index", 0, 12, 0),
    ("sts_fe_freq", 0, 13, 0), ("sts_fe_phase", 0, 14, 0), ("sts_fe_running", 0, 15, 0),
    ("sts_fe_joining", 0, 15, 4), ("sts_fe_powered", 0, 15, 8),
    ("sts_sync_state", 1, 0, 0), ("sts_sync_attempts", 1, 0, 16), ("sts_sync_cp_peak", 1, 1, 0),
    ("sts_sync_cp_magnitude", 1, 2, 0), ("sts_sync_cp_angle", 1, 2, 16), ("sts_sync_xc_peak", 1, 3, 0),
    ("sts_sync_xc_metric", 1, 4, 0), ("sts_sync_xc_energy", 1, 5, 0), ("sts_sync_coarse_angle", 1, 6, 0),
    ("sts_sync_integer_offset", 1, 6, 16), ("sts_sync_correction", 1, 7, 0), ("sts_sync_start", 1, 8, 0),
    ("sts_sync_track_time", 1, 9, 0), ("sts_sync_track_count", 1, 10, 0), ("sts_sync_track_freq", 1, 11, 0),
    ("sts_sync_track_symbol", 1, 12, 0), ("sts_sync_track_xc", 1, 13, 0),
    ("sts_cp_framing", 2, 0, 0), ("sts_cp_window_open", 2, 0, 1), ("sts_cp_queue_level", 2, 0, 8),
    ("sts_cp_late_starts", 2, 1, 0), ("sts_cp_dropped", 2, 2, 0), ("sts_cp_lost", 2, 3, 0),
    ("sts_cp_windows", 2, 4, 0), ("sts_cp_markers", 2, 5, 0),
    ("sts_fft_frames", 3, 0, 0), ("sts_fft_clips", 3, 1, 0), ("sts_fft_markers", 3, 2, 0),
    ("sts_fft_slots", 3, 3, 0), ("sts_fft_waits", 3, 4, 0),
    ("sts_map_rebuf_wr_ptr", 4, 0, 0), ("sts_map_slots_used", 4, 1, 0), ("sts_map_next_slot", 4, 1, 16),
    ("sts_map_pilots_used", 4, 2, 0), ("sts_map_frames", 4, 3, 0), ("sts_map_drops", 4, 4, 0),
    ("sts_ls_pilots", 5, 0, 0), ("sts_ls_cpes", 5, 1, 0), ("sts_ls_waiting", 5, 2, 0),
    ("sts_tfit_fitted", 6, 0, 0), ("sts_tfit_slot_waits", 6, 1, 0), ("sts_tfit_queue_overflow", 6, 2, 0),
    ("sts_tfit_queue_level", 6, 2, 8),
    ("sts_ffit_symbols", 7, 0, 0), ("sts_ffit_erased", 7, 1, 0), ("sts_ffit_ml_passes", 7, 2, 0),
    ("sts_ffit_ml_drops", 7, 3, 0), ("sts_ffit_ml_owned", 7, 4, 0), ("sts_ffit_ml_noise", 7, 5, 0),
    ("sts_eq_res", 8, 0, 0),
    ("sts_llr_beats", 9, 0, 0), ("sts_llr_packets", 9, 1, 0),
]
PER_ANTENNA = ("sts_fe_power", "sts_fe_dc", "sts_fe_accepted")


def status_words(values, num_ant):
    """Status words as the register map shows the port values, by (unit, word)."""
    words = {}
    for name, unit, word, low in STS_FIELDS:
        if name in PER_ANTENNA:
            for ant in range(num_ant):
                words[(unit, word + ant)] = (values[name] >> (32 * ant)) & 0xFFFFFFFF
        else:
            words[(unit, word)] = words.get((unit, word), 0) | values[name] << low
    return words


def params():
    return tuple(int(x) for x in os.environ["MRX_CTL_PARAMS"].split(","))


def table_addr(bank, table_id, index):
    return (regmap.TABLE_BASE + regmap.TABLE_BANK_STRIDE * bank + regmap.TABLE_ID_STRIDE * table_id
            + 4 * index)


VALID_SET = {
    "FFT_LOG2": 8, "GUARD": 1, "WIN_OFFSET": 16, "BANK": 0, "CONTINUE": 0, "NUM_SYMBOLS": 14,
    "CLUSTER_SIZE": 16, "FIRST_SC": 8, "NUM_CLUSTERS": 15, "FIT_MODE": 0, "LB": 4, "LA": 2,
    "PERIOD": 1, "ML_M": 0, "FFT_SHIFT": 3, "LLR_SHIFT": 5, "RBOOST0": 0x3000,
    "RBOOST1": 0x2D41, "NOISE_FLOOR": 0x000123, "FRAME_OFFSET": 0xFFF0, "SEQ_LEN": 128,
}


# ----------------------------------------------------------------------------
# Environment
# ----------------------------------------------------------------------------
class Env:
    def __init__(self, dut):
        self.dut = dut
        self.num_ant, self.num_layer, self.fft_log2_max = params()
        self.rng = random.Random(int(os.environ.get("MRX_SEED", "1")))
        self.model = RegisterModel(*params())
        self.table_mem = {}
        self.table_log = []
        self.responder_delay = None
        self.sts = {}
        self.sched = {0: [0] * 256, 1: [0] * 256}

    async def start(self):
        dut = self.dut
        dut.presetn.value = 0
        idle = {name: 0 for name in (
            "cp_frame_req", "sched_rd_en", "sched_rd_bank", "sched_rd_addr", "desc_capture_valid",
            "desc_capture_bank", "retire_valid", "retire_bank", "unit_events", "gate_en",
            "tbl_rsp_valid", "tbl_rsp_rdata", "cp_ant_hold", "cp_sym_start", "tfit_snr_valid",
            "tfit_snr_ant", "tfit_snr_signal", "tfit_snr_resid")}
        idle["map_chk_ok"] = 1
        for name, _, _, _ in STS_FIELDS:
            value = self.rng.getrandbits(len(getattr(dut, name)))
            if name == "sts_fe_power":
                # POWER words are below 2^31
                value &= sum(0x7FFFFFFF << (32 * ant) for ant in range(self.num_ant))
            self.sts[name] = value
            idle[name] = value
        self.apb = ApbMaster(ApbBus.from_prefix(dut, "s_apb"), dut.pclk, seednum=1)
        self.apb.return_int = True
        self.apb.log.setLevel(logging.WARNING)
        idle["presetn"] = 0
        await mrx_bench.start(dut, WATCHDOG_CYCLES, reset_cycles=4, period_ns=CLK_PS / 1000,
                              idle=idle, clocks=[(dut.pclk, PCLK_PS, "ps")])
        cocotb.start_soon(self.responder())
        await self.reset()

    async def reset(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.presetn.value = 0
        await ClockCycles(dut.pclk, 4)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await FallingEdge(dut.pclk)
        dut.presetn.value = 1
        self.reset_model()

    def reset_model(self):
        self.model = RegisterModel(*params())
        self.sched = {0: [0] * 256, 1: [0] * 256}
        words = status_words(self.sts, self.num_ant)
        for unit in range(len(UNITS)):
            for word in range(regmap.UNIT_WORDS):
                addr = regmap.UNIT_BASE + regmap.UNIT_STRIDE * unit + regmap.UNIT_STS_OFFSET + 4 * word
                self.model.regs[addr]["value"] = words.get((unit, word), 0)

    async def responder(self):
        """Tiny table owner for a few ids, answering after a random delay."""
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if not dut.tbl_req_valid.value:
                continue
            table_id = int(dut.tbl_req_id.value)
            key = (int(dut.tbl_req_bank.value), table_id, int(dut.tbl_req_addr.value))
            write = int(dut.tbl_req_write.value)
            wdata = int(dut.tbl_req_wdata.value)
            self.table_log.append((write, key, wdata))
            if table_id not in RESPONDER_IDS:
                continue
            delay = self.responder_delay or self.rng.randint(1, 8)
            for _ in range(delay - 1):
                await FallingEdge(dut.clk)
            if write:
                self.table_mem[key] = wdata
                dut.tbl_rsp_rdata.value = self.rng.getrandbits(32)
            else:
                dut.tbl_rsp_rdata.value = self.table_mem.get(key, 0)
            dut.tbl_rsp_valid.value = 1
            await FallingEdge(dut.clk)
            dut.tbl_rsp_valid.value = 0

    async def read(self, addr, error=False):
        return await self.apb.read(addr, error_expected=error)

    async def write(self, addr, data, error=False, strb=-1):
        await self.apb.write(addr, data, strb=strb, error_expected=error)

    async def check_read(self, addr):
        value = await self.read(addr)
        expected = self.model.read(addr)
        assert value == expected, (
            f"{self.model.name(addr)} @0x{addr:06x}: read 0x{value:08x}, expected 0x{expected:08x}")

    async def write_set(self, fields):
        for offset, value in set_to_words(fields).items():
            await self.write(regmap.SHADOW_BASE + offset, value)
            assert not self.model.write(regmap.SHADOW_BASE + offset, value)

    async def pulse(self, name, value=1, cycles=1):
        signal = getattr(self.dut, name)
        await FallingEdge(self.dut.clk)
        signal.value = value
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
        signal.value = 0

    async def frame_start(self, map_ok=1):
        """Pulse cp_frame_req; return (ok, cycles to ack, chk_bank, chk_cluster_size)."""
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.map_chk_ok.value = map_ok
        dut.cp_frame_req.value = 1
        await FallingEdge(dut.clk)
        dut.cp_frame_req.value = 0
        chk = (int(dut.chk_bank.value), int(dut.chk_cluster_size.value))
        for cycles in range(1, 9):
            if dut.ctl_frame_ack.value:
                return int(dut.ctl_frame_ok.value), cycles, chk
            await FallingEdge(dut.clk)
        raise AssertionError("no ctl_frame_ack within 8 cycles")

    async def write_sched(self, bank, entries, start=0):
        for index, entry in enumerate(entries):
            await self.write(table_addr(bank, SCHED_ID, start + index), entry)
            self.sched[bank][start + index] = entry & 0xFFFF


def abort_master(env):
    """Drop the APB master's transfer in progress, as its own reset would."""
    env.apb.clear()
    env.apb._restart()
    bus = env.apb.bus
    bus.psel.value = 0
    bus.penable.value = 0


# ----------------------------------------------------------------------------
# Registers
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_register_reset_values(dut):
    env = Env(dut)
    await env.start()
    for addr in sorted(env.model.regs):
        await env.check_read(addr)
    assert int(dut.irq.value) == 0
    assert int(dut.rf_gain.value) == 0
    assert int(dut.rf_ant_en.value) == 0
    assert int(dut.pm_ant_active.value) == (1 << env.num_ant) - 1
    assert int(dut.pm_ant_request.value) == (1 << env.num_ant) - 1


@cocotb.test()
async def test_register_read_write(dut):
    env = Env(dut)
    await env.start()
    model = env.model
    skip = {"EVENT_STATUS", "COUNTER_CLEAR", "COMMIT", "CONTROL"}
    addrs = [a for a in sorted(model.regs) if model.name(a) not in skip]
    env.rng.shuffle(addrs)
    for addr in addrs:
        value = env.rng.getrandbits(32)
        if model.name(addr) in ("AGC_CTRL", "ANT_SEL"):
            # The power manager stays off so that its registers hold still
            value &= ~1
        await env.write(addr, value)
        assert not model.write(addr, value)
    for addr in sorted(addrs):
        await env.check_read(addr)

    # Unit fields reach their ports
    for name, unit, word, low in CFG_FIELDS:
        port = getattr(dut, name)
        addr = regmap.UNIT_BASE + regmap.UNIT_STRIDE * unit + 4 * word
        assert int(port.value) == (model.read(addr) >> low) & ((1 << len(port)) - 1), name
    await ClockCycles(dut.clk, 3)
    assert int(dut.rf_gain.value) == model.read(0x030)
    assert int(dut.rf_ant_en.value) == model.read(0x034) & model.read(0x038)
    assert int(dut.pm_ant_active.value) == model.read(0x038)
    assert int(dut.pm_ant_request.value) == model.read(0x038)

    # Partial strobes are refused and change nothing
    target = regmap.UNIT_BASE + 4
    for strb in (0x0, 0x1, 0x7, 0xE):
        await env.write(target, env.rng.getrandbits(32), error=True, strb=strb)
    await env.check_read(target)

    # Search set follows the active set while nothing is committed
    assert int(dut.srch_fft_log2.value) == 0


@cocotb.test()
async def test_unmapped_addresses(dut):
    env = Env(dut)
    await env.start()
    unmapped = [0x00000C, 0x00002C, 0x000040, 0x0000BC, 0x0000E2, 0x0001D0, 0x0001FC, 0x000220,
                0x00023C, 0x000244, 0x000320, 0x000340, 0x000FFC, 0x001040, 0x00107C, 0x0010C0,
                0x001A00, 0x001F80, 0x002000, 0x100000, 0x7FFFFC, 0x000002, 0x001001]
    for addr in unmapped:
        assert not env.model.mapped(addr)
        await env.read(addr, error=True)
        await env.write(addr, 0xFFFFFFFF, error=True)
    await ClockCycles(dut.clk, 3)
    assert await env.read(0x020) == 1 << EVT_APB_ERROR
    assert await env.read(0x100 + 4 * EVT_APB_ERROR) == 2 * len(unmapped)
    for addr in sorted(env.model.regs)[:7]:
        await env.check_read(addr)


# ----------------------------------------------------------------------------
# Tables
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_table_access(dut):
    env = Env(dut)
    await env.start()
    expected = {}
    for _ in range(40):
        key = (env.rng.randint(0, 1), env.rng.choice(RESPONDER_IDS), env.rng.randint(0, 511))
        value = env.rng.getrandbits(32)
        await env.write(table_addr(*key), value)
        expected[key] = value
        assert env.table_log[-1] == (1, key, value)
    for key, value in expected.items():
        assert await env.read(table_addr(*key)) == value
        assert env.table_log[-1][:2] == (0, key)

    # Unanswered id and slow answers
    await env.read(table_addr(0, UNOWNED_ID, 3), error=True)
    await env.write(table_addr(1, UNOWNED_ID, 3), 5, error=True)
    env.responder_delay = 8
    key = (1, 0x10, 77)
    await env.write(table_addr(*key), 0x12345678)
    assert await env.read(table_addr(*key)) == 0x12345678
    env.responder_delay = None

    # Partial strobes on a table write
    await env.write(table_addr(0, 0x10, 9), 1, error=True, strb=0x3)


@cocotb.test()
async def test_sched_table(dut):
    env = Env(dut)
    await env.start()
    # A core reset leaves every entry at zero, a skip
    sched = {0: [0] * 256, 1: [0] * 256}
    written = {0: set(range(256)), 1: set(range(256))}

    async def put(bank, index, entry):
        await env.write(table_addr(bank, SCHED_ID, index), entry)
        sched[bank][index] = entry
        written[bank].add(index)

    async def check_lead():
        await ClockCycles(dut.clk, 4)
        value = await env.read(0x01C)
        lead = [lead_skips(sched[b]) for b in (0, 1)]
        assert value & 0x1FF == lead[0] and (value >> 16) & 0x1FF == lead[1], (
            f"SCHED_LEAD 0x{value:08x}, expected {lead}")

    await check_lead()
    for index in range(6):
        await put(0, index, env.rng.getrandbits(16) & ~0x3)
    await put(0, 6, (env.rng.getrandbits(14) << 2) | 1)
    await check_lead()
    await put(1, 0, 2)
    await check_lead()
    await put(0, 3, 0x40 | 2)
    await check_lead()
    await put(0, 3, 0x40)
    await check_lead()

    # A whole bank of skips
    for index in range(256):
        await put(1, index, (env.rng.getrandbits(14) << 2))
    await check_lead()
    await put(1, 200, 1)
    await check_lead()

    # Random contents through APB and through the mrx_cp read port at once
    for _ in range(60):
        bank = env.rng.randint(0, 1)
        await put(bank, env.rng.randint(0, 255), env.rng.getrandbits(16))
    stop = False

    async def cp_reader():
        checked = 0
        pipe = [None, None, None]
        while not stop or any(p is not None for p in pipe):
            await FallingEdge(dut.clk)
            if pipe[2] is not None:
                bank, index = pipe[2]
                data = int(dut.sched_rd_data.value)
                assert data == sched[bank][index], f"sched_rd bank {bank} entry {index}"
                checked += 1
            issue = None
            if not stop and env.rng.random() < 0.5:
                issue = (env.rng.randint(0, 1), env.rng.choice(sorted(written[0] & written[1])))
            dut.sched_rd_en.value = int(issue is not None)
            if issue is not None:
                dut.sched_rd_bank.value = issue[0]
                dut.sched_rd_addr.value = issue[1]
            pipe = [issue, pipe[0], pipe[1]]
        return checked

    reader = cocotb.start_soon(cp_reader())
    for _ in range(40):
        bank = env.rng.randint(0, 1)
        index = env.rng.choice(sorted(written[bank]))
        assert await env.read(table_addr(bank, SCHED_ID, index)) == sched[bank][index]
    stop = True
    checked = await reader
    dut.sched_rd_en.value = 0
    assert checked > 50

    # Out of range entries
    await env.write(table_addr(0, SCHED_ID, 256), 1, error=True)
    await env.read(table_addr(1, SCHED_ID, 300), error=True)


@cocotb.test()
async def test_busy_bank(dut):
    env = Env(dut)
    await env.start()
    key0 = (0, 0x10, 5)
    key1 = (1, 0x10, 5)
    await env.write(table_addr(*key0), 0xA0)
    await env.write(table_addr(*key1), 0xB0)

    # Symbols in flight on bank 1
    for _ in range(3):
        await env.pulse("desc_capture_valid")
    dut.desc_capture_bank.value = 1
    for _ in range(3):
        await env.pulse("desc_capture_valid")
    dut.desc_capture_bank.value = 0
    assert await env.read(0x018) == (3 << 16) | 3
    assert (await env.read(0x014) >> 4) & 3 == 3
    await env.write(table_addr(*key1), 0xB1, error=True)
    await env.write(table_addr(1, SCHED_ID, 0), 1, error=True)
    assert await env.read(table_addr(*key1)) == 0xB0
    for _ in range(3):
        await env.pulse("retire_valid")
    assert await env.read(0x018) == 3 << 16
    await env.write(table_addr(*key0), 0xA1)
    dut.retire_bank.value = 1
    for _ in range(3):
        await env.pulse("retire_valid")
    dut.retire_bank.value = 0
    assert await env.read(0x018) == 0
    await env.write(table_addr(*key1), 0xB2)

    # Committed set naming bank 1
    fields = dict(VALID_SET, BANK=1)
    await env.write_set(fields)
    await env.write(0x240, 1)
    await env.write(table_addr(*key1), 0xB3, error=True)
    await env.write(table_addr(*key0), 0xA2)
    await env.write(0x240, 2)
    await env.write(table_addr(*key1), 0xB4)

    # Running frame on bank 1 until FRAME_END
    await env.write(0x010, 1)
    await env.write(0x240, 1)
    ok, _, _ = await env.frame_start()
    assert ok
    assert (await env.read(0x014)) & 0x3 == 0x2
    await env.write(table_addr(*key1), 0xB5, error=True)
    await env.write(table_addr(*key0), 0xA3)
    await env.pulse("unit_events", 1 << EVT_FRAME_END)
    await ClockCycles(dut.clk, 3)
    assert (await env.read(0x014)) & 0x2 == 0
    await env.write(table_addr(*key1), 0xB6)
    assert await env.read(table_addr(*key1)) == 0xB6

    # A symbol captured in the cycle the write is decided makes the bank busy
    async def capture_in_exec():
        while True:
            await FallingEdge(dut.clk)
            if int(dut.u_regs.state_reg.value) == 1:
                dut.desc_capture_valid.value = 1
                await FallingEdge(dut.clk)
                dut.desc_capture_valid.value = 0
                return

    task = cocotb.start_soon(capture_in_exec())
    await env.write(table_addr(*key0), 0xA4, error=True)
    await task
    assert await env.read(0x018) == 1
    assert await env.read(table_addr(*key0)) == 0xA3

    # A SCHED write held off by mrx_cp reads is refused once a frame request
    # makes its bank busy
    sched_key = table_addr(1, SCHED_ID, 9)
    await env.write(sched_key, 0x0101)
    dut.sched_rd_bank.value = 1
    dut.sched_rd_addr.value = 0
    dut.sched_rd_en.value = 1
    task = cocotb.start_soon(env.write(sched_key, 0x0202, error=True))
    while int(dut.u_regs.state_reg.value) != 3:
        await FallingEdge(dut.clk)
    await ClockCycles(dut.clk, 2)
    ok, _, _ = await env.frame_start()
    assert ok
    await task
    dut.sched_rd_en.value = 0
    assert await env.read(sched_key) == 0x0101


# ----------------------------------------------------------------------------
# Frame start
# ----------------------------------------------------------------------------
async def try_frame(env, fields, map_ok=1, lead=None):
    """Commit fields, start a frame and check the outcome against the model."""
    dut = env.dut
    model = env.model
    prev_la = model_ctl.words_to_set(model.active_words())["LA"]
    await env.write_set(fields)
    await env.write(0x240, 1)
    model.write(0x240, 1)
    assert int(dut.srch_fft_log2.value) == fields["FFT_LOG2"]
    assert int(dut.srch_guard.value) == fields["GUARD"]
    assert int(dut.srch_bank.value) == fields["BANK"]
    assert int(dut.srch_frame_offset.value) == fields["FRAME_OFFSET"]
    assert int(dut.srch_seq_len.value) == fields["SEQ_LEN"]
    before = int(dut.act_tmpl.value)
    await env.write(0x020, 0xFFFFFFFF)
    if lead is None:
        lead = lead_skips(env.sched[fields["BANK"]])
    broken = frame_rules(fields, prev_la, lead, env.fft_log2_max)
    frame_enable = model.read(0x010) & 1
    expect_ok = not broken and map_ok and frame_enable
    ok, cycles, chk = await env.frame_start(map_ok)
    assert cycles <= 4, f"ack after {cycles} cycles"
    assert chk == (fields["BANK"], fields["CLUSTER_SIZE"])
    assert ok == expect_ok, f"ok {ok}, expected {expect_ok} (rules broken {broken})"
    await ClockCycles(dut.clk, 3)
    status = await env.read(0x020)
    if expect_ok:
        env.frames += 1
        model.committed = False
        model.set_active(set_to_words(fields))
        expected = model_ctl.template(fields, env.frames)
        assert int(dut.act_tmpl.value) == expected, "act_tmpl"
        assert int(dut.act_num_symbols.value) == fields["NUM_SYMBOLS"]
        assert int(dut.act_continue.value) == fields["CONTINUE"]
        assert status >> EVT_FRAME_START & 1 and not status >> EVT_REJECT & 1
        assert await env.read(0x014) >> 8 & 0xFF == env.frames & 0xFF
    else:
        assert int(dut.act_tmpl.value) == before
        assert status >> EVT_REJECT & 1 and not status >> EVT_FRAME_START & 1
        assert await env.read(0x240) == 1
        await env.write(0x240, 2)
        model.write(0x240, 2)
    for addr in range(regmap.ACTIVE_BASE, regmap.ACTIVE_BASE + 0x20, 4):
        await env.check_read(addr)
    return ok


@cocotb.test()
async def test_frame_rules(dut):
    env = Env(dut)
    await env.start()
    env.frames = 0
    await env.write(0x010, 1)
    env.model.write(0x010, 1)
    maximum = env.fft_log2_max
    size = 1 << maximum
    cases = [
        {},
        {"FFT_LOG2": 6}, {"FFT_LOG2": 7, "NUM_CLUSTERS": 7}, {"FFT_LOG2": maximum},
        {"FFT_LOG2": maximum + 1},
        {"WIN_OFFSET": 32}, {"WIN_OFFSET": 33},
        {"FFT_LOG2": 7, "GUARD": 3, "WIN_OFFSET": 4, "NUM_CLUSTERS": 7},
        {"FFT_LOG2": 7, "GUARD": 3, "WIN_OFFSET": 5, "NUM_CLUSTERS": 7},
        {"FFT_LOG2": maximum, "GUARD": 0, "WIN_OFFSET": size // 4},
        {"FFT_LOG2": maximum, "GUARD": 0, "WIN_OFFSET": size // 4 + 1},
        {"CLUSTER_SIZE": 7}, {"CLUSTER_SIZE": 8}, {"CLUSTER_SIZE": 32, "NUM_CLUSTERS": 7},
        {"CLUSTER_SIZE": 33, "NUM_CLUSTERS": 1},
        {"FIRST_SC": 16, "NUM_CLUSTERS": 15}, {"FIRST_SC": 17, "NUM_CLUSTERS": 15},
        {"NUM_CLUSTERS": 0},
        {"FFT_LOG2": maximum, "FIRST_SC": 0, "CLUSTER_SIZE": 8, "NUM_CLUSTERS": 512},
        {"FFT_LOG2": maximum, "FIRST_SC": size - 32 * 16, "CLUSTER_SIZE": 32, "NUM_CLUSTERS": 16},
        {"FFT_LOG2": maximum, "FIRST_SC": size - 32 * 16 + 1, "CLUSTER_SIZE": 32,
         "NUM_CLUSTERS": 16},
        {"LB": 11, "LA": 2}, {"LB": 12, "LA": 2}, {"LB": 7, "LA": 6}, {"LB": 0, "LA": 7},
        {"NUM_SYMBOLS": 0}, {"NUM_SYMBOLS": 1}, {"NUM_SYMBOLS": 256},
    ]
    for case in cases:
        await try_frame(env, dict(VALID_SET, **case))

    # Layout check from mrx_map and framing enable
    await try_frame(env, dict(VALID_SET), map_ok=0)
    await env.write(0x010, 0)
    env.model.write(0x010, 0)
    await try_frame(env, dict(VALID_SET))
    await env.write(0x010, 1)
    env.model.write(0x010, 1)

    # R6: LA falls from 5 to 2, leading skips of the new bank decide
    await try_frame(env, dict(VALID_SET, LA=5, LB=4, BANK=0))
    for lead, symbols in ((2, 14), (3, 14), (5, 2), (4, 3), (3, 3)):
        entries = [0] * lead + [1]
        await env.write_sched(1, entries)
        await ClockCycles(dut.clk, 4)
        assert (await env.read(0x01C) >> 16) & 0x1FF == lead
        ok = await try_frame(env, dict(VALID_SET, LA=2, LB=4, BANK=1, NUM_SYMBOLS=symbols),
                             lead=lead)
        if ok:
            await try_frame(env, dict(VALID_SET, LA=5, LB=4, BANK=0))
        await env.pulse("unit_events", 1 << EVT_FRAME_END)

    # Reuse of the active set when nothing is committed
    before = int(dut.act_tmpl.value)
    ok, _, chk = await env.frame_start()
    assert ok and chk[1] == model_ctl.words_to_set(env.model.active_words())["CLUSTER_SIZE"]
    env.frames += 1
    assert int(dut.act_tmpl.value) == (before & ~0xFF) | (env.frames & 0xFF)


@cocotb.test()
async def test_layout_check_link(dut):
    """map_chk_ok from a check that registers chk_* twice decides each frame."""
    env = Env(dut)
    await env.start()
    model = env.model
    await env.write(0x010, 1)
    model.write(0x010, 1)

    # The check passes only the (bank, size) pair in link["pass"], seen two
    # cycles before the cycle in which map_chk_ok is sampled
    link = {"pass": None, "seen": []}

    async def layout_check():
        while True:
            await FallingEdge(dut.clk)
            seen = link["seen"]
            seen.append((int(dut.chk_bank.value), int(dut.chk_cluster_size.value)))
            dut.map_chk_ok.value = int(len(seen) > 2 and seen[-3] == link["pass"])

    checker = cocotb.start_soon(layout_check())

    def key(fields):
        return fields["BANK"], fields["CLUSTER_SIZE"]

    set_a = dict(VALID_SET, BANK=0, CLUSTER_SIZE=16)
    set_b = dict(VALID_SET, BANK=1, CLUSTER_SIZE=8)
    set_c = dict(VALID_SET, BANK=0, CLUSTER_SIZE=12)

    # Each step differs from the pair on chk_* before it, so a check that
    # settles or is sampled one cycle off flips the outcome. None reuses the
    # active set.
    steps = [(set_a, True), (set_b, False), (set_c, True), (set_b, True), (set_a, False),
             (None, True)]
    active = None
    for fields, passes in steps:
        candidate = active if fields is None else fields
        assert not frame_rules(candidate, VALID_SET["LA"], lead_skips(env.sched[candidate["BANK"]]),
                               env.fft_log2_max)
        before = (int(dut.chk_bank.value), int(dut.chk_cluster_size.value))
        assert before != key(candidate)
        if fields is not None:
            await env.write_set(fields)
            await env.write(0x240, 1)
            model.write(0x240, 1)
        link["pass"] = key(candidate) if passes else before

        await FallingEdge(dut.clk)
        dut.cp_frame_req.value = 1
        await FallingEdge(dut.clk)
        dut.cp_frame_req.value = 0
        held = []
        for _ in range(8):
            held.append((int(dut.chk_bank.value), int(dut.chk_cluster_size.value)))
            if dut.ctl_frame_ack.value:
                break
            await FallingEdge(dut.clk)
        else:
            raise AssertionError("no ctl_frame_ack within 8 cycles")
        assert all(pair == key(candidate) for pair in held), f"chk_* from the request to the ack {held}"
        assert int(dut.ctl_frame_ok.value) == int(passes), f"{key(candidate)} after {before}"

        if passes:
            active = candidate
            model.committed = False
            model.set_active(set_to_words(candidate))
        elif fields is not None:
            await env.write(0x240, 2)
            model.write(0x240, 2)
    checker.cancel()


@cocotb.test()
async def test_commit_against_frame_start(dut):
    """Frame starts land between firmware writes, with and without a commit."""
    env = Env(dut)
    await env.start()
    await env.write(0x010, 1)
    sets = [dict(VALID_SET, FFT_LOG2=8 + (i % 2), WIN_OFFSET=10 + i, RBOOST0=0x1000 + i,
                 NOISE_FLOOR=0x10000 + 3 * i, SEQ_LEN=100 + i, FIRST_SC=i)
            for i in range(6)]
    await env.write_set(sets[0])
    await env.write(0x240, 1)
    ok, _, _ = await env.frame_start()
    assert ok
    taken = []
    state = {"stop": False, "pause": False, "idle": True}

    async def requester():
        while not state["stop"]:
            await ClockCycles(dut.clk, env.rng.randint(5, 60))
            if state["pause"]:
                state["idle"] = True
                continue
            state["idle"] = False
            ok, _, _ = await env.frame_start()
            assert ok
            taken.append(int(dut.act_tmpl.value) & ~0xFF)
            state["idle"] = state["pause"]

    task = cocotb.start_soon(requester())
    templates = [model_ctl.template(s, 0) for s in sets]
    for index in range(1, len(sets)):
        fields = sets[index]
        while await env.read(0x240) & 1:
            pass
        start = len(taken)
        for offset, value in set_to_words(fields).items():
            await env.write(regmap.SHADOW_BASE + offset, value)
        assert all(t == templates[index - 1] for t in taken[start:]), "frame took a partial set"

        # With frame starts held off, a committed set refuses writes
        state["pause"] = True
        while not state["idle"]:
            await ClockCycles(dut.clk, 1)
        await env.write(0x240, 1)
        await env.write(regmap.SHADOW_BASE + 0x14, 0x55555555, error=True)
        assert await env.read(regmap.SHADOW_BASE + 0x14) == set_to_words(fields)[0x14]
        assert await env.read(0x014) & 1
        state["pause"] = False
    while await env.read(0x240) & 1:
        pass
    state["stop"] = True
    await task
    allowed = set(templates)
    assert all(t in allowed for t in taken), "a frame ran on a set that was never complete"
    order = [templates.index(t) for t in taken]
    assert order == sorted(order), f"sets taken out of order: {order}"
    assert set(order) == set(range(len(sets))), f"some committed sets never ran: {set(order)}"

    # A COMMIT write in the same cycle as a frame request leaves the commit for the next start
    fields = dict(VALID_SET, RBOOST1=0x7777)
    await env.write_set(fields)

    async def request_at_commit():
        while True:
            await FallingEdge(dut.clk)
            if int(dut.u_regs.state_reg.value) == 1:
                dut.cp_frame_req.value = 1
                await FallingEdge(dut.clk)
                dut.cp_frame_req.value = 0
                return

    before = int(dut.act_tmpl.value) & ~0xFF
    meet = cocotb.start_soon(request_at_commit())
    await env.write(0x240, 1)
    await meet
    await ClockCycles(dut.clk, 6)
    assert int(dut.act_tmpl.value) & ~0xFF == before, "the meeting frame took the new commit"
    assert await env.read(0x240) == 1
    ok, _, _ = await env.frame_start()
    assert ok and int(dut.act_tmpl.value) & ~0xFF == model_ctl.template(fields, 0)
    assert await env.read(0x240) == 0


@cocotb.test()
async def test_running_across_continued_frames(dut):
    """The FRAME_END of a frame whose successor is accepted leaves RUNNING set."""
    env = Env(dut)
    await env.start()
    await env.write(0x010, 1)
    await env.write_set(dict(VALID_SET))
    await env.write(0x240, 1)

    async def running():
        await ClockCycles(dut.clk, 3)
        return (await env.read(0x014)) >> 1 & 1

    ok, _, _ = await env.frame_start()
    assert ok and await running() == 1
    ok, _, _ = await env.frame_start()
    assert ok
    await env.pulse("unit_events", 1 << EVT_FRAME_END)
    assert await running() == 1, "the continued frame is still running"
    await env.pulse("unit_events", 1 << EVT_FRAME_END)
    assert await running() == 0
    await env.pulse("unit_events", 1 << EVT_FRAME_END)
    assert await running() == 0

    # A FRAME_END applied in the cycle of an accept keeps RUNNING set. The
    # event is registered on entry, so it is pulsed one cycle ahead.
    async def end_at_accept():
        while not int(dut.u_frame.stage_reg.value) >> 1 & 1:
            await FallingEdge(dut.clk)
        dut.unit_events.value = 1 << EVT_FRAME_END
        await FallingEdge(dut.clk)
        dut.unit_events.value = 0

    task = cocotb.start_soon(end_at_accept())
    ok, _, _ = await env.frame_start()
    await task
    assert ok and await running() == 1
    await env.pulse("unit_events", 1 << EVT_FRAME_END)
    assert await running() == 0


# ----------------------------------------------------------------------------
# Events, interrupt and counters
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_events_and_irq(dut):
    env = Env(dut)
    await env.start()
    # Events 20 to 31 are driven too and must leave no trace
    unit_bits = [b for b in range(32) if b not in CTL_EVENTS]
    counts = [0] * 32
    status = 0
    defined = (1 << 20) - 1

    async def drive(cycles, density):
        nonlocal status
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            value = 0
            for bit in unit_bits:
                if env.rng.random() < density:
                    value |= 1 << bit
            dut.unit_events.value = value
            for bit in unit_bits:
                if value >> bit & 1 and bit < 20:
                    counts[bit] += 1
            status |= value & defined
        await FallingEdge(dut.clk)
        dut.unit_events.value = 0
        await ClockCycles(dut.clk, 3)

    await drive(300, 0.05)
    assert await env.read(0x020) == status
    for bit in range(32):
        assert await env.read(0x100 + 4 * bit) == counts[bit], f"EVENT_COUNT{bit}"

    # Mask and interrupt
    assert int(dut.irq.value) == 0
    mask = 1 << unit_bits[3]
    await env.write(0x024, mask)
    await ClockCycles(dut.clk, 3)
    assert int(dut.irq.value) == int(bool(status & mask))
    await env.write(0x020, mask)
    status &= ~mask
    await ClockCycles(dut.clk, 3)
    assert int(dut.irq.value) == 0
    assert await env.read(0x020) == status
    await env.pulse("unit_events", mask)
    await ClockCycles(dut.clk, 3)
    assert int(dut.irq.value) == 1
    status |= mask
    counts[unit_bits[3]] += 1

    # Write one to clear only the written bits
    clear = env.rng.getrandbits(32)
    await env.write(0x020, clear)
    status &= ~clear
    assert await env.read(0x020) == status
    await ClockCycles(dut.clk, 3)
    assert int(dut.irq.value) == int(bool(status & mask))

    # Counter clear of events leaves gate counters alone
    dut.gate_en.value = 1
    await ClockCycles(dut.clk, 10)
    dut.gate_en.value = 0
    await env.write(0x028, 1)
    for bit in range(32):
        assert await env.read(0x100 + 4 * bit) == 0
    assert await env.read(0x180) >= 10

    # The core's own events: APB_ERROR on PSLVERR
    await env.write(0x020, 0xFFFFFFFF)
    await env.read(0x00000C, error=True)
    await env.read(0x00000C, error=True)
    await ClockCycles(dut.clk, 3)
    assert await env.read(0x020) == 1 << EVT_APB_ERROR
    assert await env.read(0x100 + 4 * EVT_APB_ERROR) == 2

    # Counting resumes from the clear
    counts = [0] * 32
    counts[EVT_APB_ERROR] = 2
    status = 0
    await env.write(0x020, 0xFFFFFFFF)
    await drive(200, 0.2)
    assert await env.read(0x020) == status
    for bit in range(32):
        assert await env.read(0x100 + 4 * bit) == counts[bit], f"EVENT_COUNT{bit}"


@cocotb.test()
async def test_sync_lost_control(dut):
    env = Env(dut)
    await env.start()
    await env.write(0x010, 1)
    assert int(dut.frame_enable.value) == 1
    await env.pulse("unit_events", 1 << EVT_SYNC_LOST)
    await ClockCycles(dut.clk, 3)
    assert int(dut.frame_enable.value) == 0
    assert await env.read(0x010) == 0
    await env.write(0x010, 3)
    await env.pulse("unit_events", 1 << EVT_SYNC_LOST)
    await ClockCycles(dut.clk, 3)
    assert await env.read(0x010) == 3

    # A CONTROL write meeting sync lost: framing ends disabled
    await env.write(0x010, 0)

    async def lost_at_write():
        while True:
            await FallingEdge(dut.clk)
            if int(dut.u_bridge.req_core.value) and int(dut.u_regs.state_reg.value) == 0:
                dut.unit_events.value = 1 << EVT_SYNC_LOST
                await FallingEdge(dut.clk)
                dut.unit_events.value = 0
                return

    task = cocotb.start_soon(lost_at_write())
    await env.write(0x010, 1)
    await task
    await ClockCycles(dut.clk, 3)
    assert await env.read(0x010) == 0


async def meet_trial(env, offset, bit, clear_addr, clear_data):
    """Pulse event `bit` at `offset` cycles from the request reaching the core.

    Returns the cycles in which the event and the write take effect. Both are
    counted at falling edges: a write takes effect at the rising edge after the
    falling edge where wr_en is seen, and an event pulse takes effect at the
    rising edge after the falling edge where its registered copy is first seen.
    """
    dut = env.dut
    cycle = {"now": 0, "event": None, "write": None}

    async def clock():
        while True:
            await FallingEdge(dut.clk)
            cycle["now"] += 1
            if int(dut.u_regs.wr_en.value) and cycle["write"] is None:
                cycle["write"] = cycle["now"]
            if int(dut.unit_events_reg.value) >> bit & 1 and cycle["event"] is None:
                cycle["event"] = cycle["now"]

    async def inject():
        while True:
            await FallingEdge(dut.clk)
            if int(dut.u_bridge.u_sync_req.stage1_reg.value):
                break
        for _ in range(offset):
            await FallingEdge(dut.clk)
        dut.unit_events.value = 1 << bit
        await FallingEdge(dut.clk)
        dut.unit_events.value = 0

    clock_task = cocotb.start_soon(clock())
    inject_task = cocotb.start_soon(inject())
    await env.write(clear_addr, clear_data)
    await inject_task
    await ClockCycles(dut.clk, 4)
    clock_task.cancel()
    return cycle["event"], cycle["write"]


@cocotb.test()
async def test_event_clear_meets(dut):
    """Same-cycle meets of an event with its W1C clear and with COUNTER_CLEAR."""
    env = Env(dut)
    await env.start()
    bit = 5
    seen_meet = {"status": False, "count": False}
    for offset in range(0, 5):
        # Status bit: W1C against the event
        await env.pulse("unit_events", 1 << bit)
        applied, write = await meet_trial(env, offset, bit, 0x020, 1 << bit)
        expected = 1 if applied >= write else 0
        seen_meet["status"] |= applied == write
        assert (await env.read(0x020)) >> bit & 1 == expected, (
            f"offset {offset}: event applied {applied}, clear {write}")

        # Counter: COUNTER_CLEAR against the event
        await env.pulse("unit_events", 1 << bit)
        applied, write = await meet_trial(env, offset, bit, 0x028, 1)
        expected = 1 if applied >= write else 0
        seen_meet["count"] |= applied == write
        assert await env.read(0x100 + 4 * bit) == expected, (
            f"offset {offset}: event applied {applied}, clear {write}")
        await env.write(0x020, 0xFFFFFFFF)
    assert all(seen_meet.values()), f"no same-cycle meet was produced: {seen_meet}"


@cocotb.test()
async def test_gate_counters(dut):
    env = Env(dut)
    await env.start()
    present = [True] * 20
    for lane in range(4):
        if lane >= env.num_ant:
            present[1 + lane] = False
            present[8 + lane] = False
    counts = [0] * 20

    async def drive(cycles):
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            value = env.rng.getrandbits(20)
            dut.gate_en.value = value
            for gate in range(20):
                if present[gate] and value >> gate & 1:
                    counts[gate] += 1
        await FallingEdge(dut.clk)
        dut.gate_en.value = 0
        await ClockCycles(dut.clk, 3)

    await drive(500)
    for gate in range(20):
        assert await env.read(0x180 + 4 * gate) == counts[gate], f"GATE_COUNT{gate}"

    # Enables forced on during reset are not counted
    dut.gate_en.value = (1 << 20) - 1
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 20)
    await FallingEdge(dut.clk)
    dut.gate_en.value = 0
    dut.rst_n.value = 1
    await ClockCycles(dut.clk, 3)
    for gate in range(20):
        assert await env.read(0x180 + 4 * gate) == 0, f"GATE_COUNT{gate} after reset"

    counts = [0] * 20
    await drive(100)
    await env.write(0x028, 2)
    for gate in range(20):
        assert await env.read(0x180 + 4 * gate) == 0


# ----------------------------------------------------------------------------
# Resets of one domain
# ----------------------------------------------------------------------------
async def traffic(env, count):
    """count checked writes and reads to unit control words."""
    for index in range(count):
        addr = regmap.UNIT_BASE + regmap.UNIT_STRIDE * env.rng.randint(0, 9) + 4 * env.rng.randint(0, 15)
        if index % 2 == 0:
            value = env.rng.getrandbits(32)
            await env.write(addr, value)
            env.model.write(addr, value)
        else:
            await env.check_read(addr)


@cocotb.test()
async def test_presetn_alone(dut):
    env = Env(dut)
    await env.start()
    for count in (1, 2, 3, 4, 7, 8):
        await traffic(env, count)

        # A write in flight when presetn is asserted
        addr = regmap.UNIT_BASE + 4 * count
        old = env.model.read(addr)
        new = env.rng.getrandbits(32)
        pending = cocotb.start_soon(env.write(addr, new))
        await ClockCycles(dut.pclk, 1 + count % 3)
        await FallingEdge(dut.pclk)
        dut.presetn.value = 0
        abort_master(env)
        pending.cancel()
        await ClockCycles(dut.pclk, 1 + count % 2)
        await FallingEdge(dut.pclk)
        dut.presetn.value = 1

        # Access in the first cycle after the reset ends
        await first_access_after_presetn(env, count)
        landed = await env.read(addr)
        assert landed in (old, new), f"interrupted write left 0x{landed:08x}"
        env.model.write(addr, landed)

        # A slow table read in the core when presetn is asserted: its answer
        # must not complete the next transfer
        key = (1, 0x10, count)
        env.table_mem[key] = 0xC0DE0000 | count
        env.responder_delay = 8
        pending = cocotb.start_soon(env.read(table_addr(*key)))
        while not dut.tbl_req_valid.value:
            await FallingEdge(dut.clk)
        await FallingEdge(dut.pclk)
        dut.presetn.value = 0
        abort_master(env)
        pending.cancel()
        await FallingEdge(dut.pclk)
        dut.presetn.value = 1
        await first_access_after_presetn(env, count + 8)
        env.responder_delay = None
        await traffic(env, 4)
    for addr in sorted(env.model.regs):
        if env.model.name(addr).startswith(("CFG", "STS")):
            await env.check_read(addr)


async def first_access_after_presetn(env, index):
    """Write and read back a control word, starting in the first pclk cycle."""
    probe = regmap.UNIT_BASE + 0x100 + 4 * (index % 16)
    value = env.rng.getrandbits(32)
    await env.write(probe, value)
    env.model.write(probe, value)
    await env.check_read(probe)


async def pending_table_read(env, error):
    """Start a table read that its owner answers after 8 cycles.

    Returns once the core has issued the request, so a core reset in the
    next few cycles lands while the transfer waits in the core.
    """
    dut = env.dut
    env.responder_delay = 8
    task = cocotb.start_soon(env.read(table_addr(0, 0x10, 1), error=error))
    while True:
        await FallingEdge(dut.clk)
        if dut.tbl_req_valid.value:
            return task


@cocotb.test()
async def test_rst_n_alone(dut):
    env = Env(dut)
    await env.start()
    for count in (1, 2, 3, 4, 5, 6):
        await traffic(env, count)

        # Core reset while a transfer waits in the core: it ends with PSLVERR
        task = await pending_table_read(env, error=True)
        await ClockCycles(dut.clk, count)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 300)
        env.responder_delay = None

        # A transfer during the reset ends with PSLVERR
        await task
        await env.read(0x000, error=True)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        env.reset_model()

        # Access in the first cycle after the reset ends
        await env.check_read(0x000)
        await env.check_read(regmap.UNIT_BASE + 4 * count)
        await traffic(env, 4)


@cocotb.test()
async def test_rst_n_one_cycle_pulse(dut):
    """A one-cycle core reset while an access is pending withdraws it, and it
    is served again after the reset."""
    env = Env(dut)
    await env.start()
    for count in (1, 2, 3, 4):
        await traffic(env, count)
        env.table_mem[(0, 0x10, 1)] = 0x7AB1E000 | count
        task = await pending_table_read(env, error=False)
        await ClockCycles(dut.clk, count)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await ClockCycles(dut.clk, 10)
        env.responder_delay = None
        env.reset_model()
        assert await task == 0x7AB1E000 | count, "table read issued again after the reset"
        await env.check_read(0x004)
        await traffic(env, 3)


async def apb_write_raw(dut, addr, data):
    """One APB write driven without the master, returning PSLVERR.

    The master raises on an unexpected response, and here either response
    can be right, so the bench drives the bus itself.
    """
    await FallingEdge(dut.pclk)
    dut.s_apb_paddr.value = addr
    dut.s_apb_pwrite.value = 1
    dut.s_apb_pwdata.value = data
    dut.s_apb_pstrb.value = 0xF
    dut.s_apb_penable.value = 0
    dut.s_apb_psel.value = 1
    await FallingEdge(dut.pclk)
    dut.s_apb_penable.value = 1
    while True:
        await FallingEdge(dut.pclk)
        if dut.s_apb_pready.value:
            error = int(dut.s_apb_pslverr.value)
            break
    await RisingEdge(dut.pclk)
    await FallingEdge(dut.pclk)
    dut.s_apb_psel.value = 0
    dut.s_apb_penable.value = 0
    return error


@cocotb.test()
async def test_write_meets_short_core_reset(dut):
    """A write that meets a core reset of one or two cycles completes
    normally, performed before the reset and then cleared, or withdrawn and
    performed after it."""
    env = Env(dut)
    await env.start()
    outcomes = {"written": 0, "cleared": 0}
    for trial in range(96):
        value = 1 + trial
        lead = trial % 12
        length = 1 + (trial // 12) % 2
        await ClockCycles(dut.clk, env.rng.randint(1, 7))

        # Write posted lead cycles before rst_n falls
        await FallingEdge(dut.clk)
        write = cocotb.start_soon(apb_write_raw(dut, 0x030, value))
        await ClockCycles(dut.clk, lead)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, length)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        env.reset_model()
        error = await write

        await ClockCycles(dut.clk, 12)
        gain = await env.read(0x030)
        assert gain in (0, value), f"trial {trial}: RF_GAIN 0x{gain:02x} after writing 0x{value:02x}"
        if error:
            check_reset_write(dut, f"trial {trial}", value, error, gain)
        else:
            outcomes["written" if gain == value else "cleared"] += 1
        await env.write(0x030, 0)
    dut._log.info(f"short core reset outcomes: {outcomes}")
    assert outcomes["written"], f"no write performed after the reset: {outcomes}"


async def core_reset_pulse(dut, length):
    """Hold rst_n low for length clk cycles from the next falling edge."""
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, length)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1


async def indication_cleared(dut):
    """Wait for the falling edge of clk after the core clears its
    core-in-reset indication."""
    bridge = dut.u_bridge
    while not bridge.core_reset_reg.value:
        await FallingEdge(dut.clk)
    while bridge.core_reset_reg.value:
        await FallingEdge(dut.clk)


async def echo_low_cycle(dut):
    """clk cycles from now until the core sees the echo low."""
    cycles = 0
    while dut.u_bridge.core_echo_core.value:
        await FallingEdge(dut.clk)
        cycles += 1
    return cycles


def check_reset_write(dut, label, value, error, gain):
    """A write that ends with PSLVERR leaves RF_GAIN at its reset value, and
    one that ends without it is performed. The datasheet allows PSLVERR for a
    short reset only when the pclk period is below half the clk period."""
    if error:
        assert gain == 0, f"{label}: write of 0x{value:02x} ended with PSLVERR but left 0x{gain:02x}"
        assert 2 * PCLK_PS < CLK_PS, f"{label}: PSLVERR after a short reset at pclk {PCLK_PS} ps"
    else:
        assert gain == value, f"{label}: write of 0x{value:02x} completed but RF_GAIN reads 0x{gain:02x}"


@cocotb.test()
async def test_second_reset_during_echo(dut):
    """Two short core resets, the second placed at every clk offset from the
    clear of the first one's indication until the core sees the echo low,
    with a write of RF_GAIN posted at the clear so that its request follows
    the echo's drop."""
    env = Env(dut)
    await env.start()

    # Span from the clear to echo low at this pclk, over a few phases
    span = 0
    for trial in range(4):
        await ClockCycles(dut.clk, 20 + trial)
        cleared = cocotb.start_soon(indication_cleared(dut))
        await core_reset_pulse(dut, 1)
        await cleared
        span = max(span, await echo_low_cycle(dut))
    env.reset_model()

    placed = set()
    trial = 0
    for offset in range(span + 1):
        for length in (1, 2):
            trial += 1
            value = 1 + trial % 255
            await ClockCycles(dut.clk, 20 + trial % 7)
            cleared = cocotb.start_soon(indication_cleared(dut))
            await core_reset_pulse(dut, 1)
            await cleared
            echo_low = cocotb.start_soon(echo_low_cycle(dut))
            write = cocotb.start_soon(apb_write_raw(dut, 0x030, value))
            await ClockCycles(dut.clk, offset)
            if not echo_low.done():
                placed.add(offset)
            await core_reset_pulse(dut, length)
            error = await write
            await ClockCycles(dut.clk, 12)
            gain = await env.read(0x030)
            check_reset_write(dut, f"offset {offset}, reset of {length}", value, error, gain)
            await env.write(0x030, 0)
    env.reset_model()
    dut._log.info(f"span {span} clk, second reset placed before echo low at offsets {sorted(placed)}")
    assert placed >= set(range(span - 2)), f"offsets before echo low: {sorted(placed)} of span {span}"


@cocotb.test()
async def test_first_access_after_short_reset(dut):
    """A write whose setup phase falls at every clk offset in the first three
    pclk cycles after a core reset of one or two cycles is performed."""
    env = Env(dut)
    await env.start()
    trial = 0
    for length in (1, 2):
        for offset in range(3 * PCLK_PS // CLK_PS + 2):
            trial += 1
            value = 1 + trial % 255
            await ClockCycles(dut.clk, 40 + trial % 5)
            await core_reset_pulse(dut, length)
            env.reset_model()
            await ClockCycles(dut.clk, offset)
            error = await apb_write_raw(dut, 0x030, value)
            await ClockCycles(dut.clk, 12)
            gain = await env.read(0x030)
            check_reset_write(dut, f"offset {offset}, reset of {length}", value, error, gain)
            await env.write(0x030, 0)


# ----------------------------------------------------------------------------
# Schedule table across a core reset
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_sched_after_core_reset(dut):
    """A core reset clears the table, and SCHED_LEAD agrees with it at once."""
    env = Env(dut)
    await env.start()
    for reset_point in ("idle", "mid_clear"):
        await env.write_sched(0, [0, 0, 0x21, 0])
        await env.write_sched(1, [0x40, 0x41])
        await ClockCycles(dut.clk, 4)
        assert await env.read(0x01C) == (1 << 16) | 2

        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 3)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        env.reset_model()
        if reset_point == "mid_clear":
            # A second reset while the clear is half way through
            await ClockCycles(dut.clk, 200)
            await FallingEdge(dut.clk)
            dut.rst_n.value = 0
            await FallingEdge(dut.clk)
            dut.rst_n.value = 1

        # mrx_cp reads from the first cycle on see zero, cleared or not yet
        seen = []
        for step in range(40):
            dut.sched_rd_en.value = 1
            dut.sched_rd_bank.value = step & 1
            dut.sched_rd_addr.value = step % 4
            await FallingEdge(dut.clk)
            dut.sched_rd_en.value = 0
            await FallingEdge(dut.clk)
            await FallingEdge(dut.clk)
            seen.append(int(dut.sched_rd_data.value))
        assert seen == [0] * 40, f"stale schedule entries after reset: {seen}"

        assert await env.read(0x01C) == 0x01000100
        for bank, index in ((0, 2), (1, 0), (1, 1), (0, 255)):
            assert await env.read(table_addr(bank, SCHED_ID, index)) == 0

        # The table and the counts move together again
        await env.write_sched(1, [0, 0, 0, 1])
        await ClockCycles(dut.clk, 4)
        assert await env.read(0x01C) == (3 << 16) | 256


# ----------------------------------------------------------------------------
# Power manager
# ----------------------------------------------------------------------------
def set_powers(env, powers):
    value = env.sts["sts_fe_power"]
    for ant, power in enumerate(powers):
        value = (value & ~(0xFFFFFFFF << (32 * ant))) | power << (32 * ant)
    env.sts["sts_fe_power"] = value
    env.dut.sts_fe_power.value = value


@cocotb.test()
async def test_agc_frame_boundaries(dut):
    """The gain moves only three cycles after FRAME_END, within its limits."""
    env = Env(dut)
    await env.start()
    ones = (1 << env.num_ant) - 1
    trials = 0
    limits_hit = set()
    for case in range(60):
        low = env.rng.randint(1 << 20, 1 << 24)
        high = low + env.rng.randint(0, 1 << 22)
        step = env.rng.choice([1, 7, 40, 200, 255])
        gain_min = env.rng.randint(0, 120)
        gain_max = env.rng.choice([env.rng.randint(130, 255), env.rng.randint(0, 60)])
        gain = env.rng.randint(0, 255)
        allowed = env.rng.randint(0, ones)
        await env.write(0x030, gain)
        await env.write(0x0C4, gain_min | gain_max << 8)
        await env.write(0x0C8, low)
        await env.write(0x0CC, high)
        await env.write(0x038, allowed)
        await env.write(0x0C0, 1 | step << 8)

        # POWER of cycle t - 3 counts, and a change from cycle t - 2 does not
        used = [env.rng.choice([env.rng.randint(0, low), env.rng.randint(low, high),
                                env.rng.randint(high, 1 << 30)]) for _ in range(env.num_ant)]
        late = [env.rng.randint(0, 1 << 30) for _ in range(env.num_ant)]
        await FallingEdge(dut.clk)
        set_powers(env, used)
        for _ in range(4):
            await FallingEdge(dut.clk)
        gain_before = int(dut.rf_gain.value)
        assert gain_before == gain
        set_powers(env, late)
        await FallingEdge(dut.clk)
        dut.unit_events.value = 1 << EVT_FRAME_END
        await FallingEdge(dut.clk)
        dut.unit_events.value = 0
        await FallingEdge(dut.clk)
        assert int(dut.rf_gain.value) == gain, "gain moved before cycle t + 3"
        await FallingEdge(dut.clk)
        level = agc_level(used, allowed)
        expected = agc_update(gain, level, step, gain_min, gain_max, low, high)
        assert int(dut.rf_gain.value) == expected, (
            f"case {case}: gain {int(dut.rf_gain.value)}, expected {expected} "
            f"(level {level}, low {low}, high {high}, step {step}, limits {gain_min} {gain_max})")
        if expected != gain and expected in (gain_min, gain_max):
            limits_hit.add(expected == gain_min)
        for _ in range(20):
            await FallingEdge(dut.clk)
            assert int(dut.rf_gain.value) == expected, "gain moved without a trigger"
        assert await env.read(0x0D4) == level
        trials += expected != gain
    assert trials > 20, f"only {trials} updates moved the gain"
    assert limits_hit == {True, False}, "both limits must be reached"

    # A firmware write next to an update keeps the written value
    set_powers(env, [1 << 30] * env.num_ant)
    await env.write(0x038, ones)
    await env.write(0x0C4, 0xFF00)
    await env.write(0x0CC, 1 << 24)
    await env.write(0x0C0, 1 | 5 << 8)
    await env.write(0x030, 100)
    await ClockCycles(dut.clk, 6)

    async def frame_end_before_write(lead):
        # The write executes in the cycle after the request reaches an idle engine
        while not (int(dut.u_regs.req_valid.value) and int(dut.u_regs.state_reg.value) == 0):
            await FallingEdge(dut.clk)
        for _ in range(1 - lead):
            await FallingEdge(dut.clk)
        dut.unit_events.value = 1 << EVT_FRAME_END
        await FallingEdge(dut.clk)
        dut.unit_events.value = 0

    # Write in cycle t + 1 of the update: the written value stays
    task = cocotb.start_soon(frame_end_before_write(1))
    await env.write(0x030, 77)
    await task
    await ClockCycles(dut.clk, 6)
    assert int(dut.rf_gain.value) == 77

    # Write in the cycle of the pulse: the update steps from the written value
    task = cocotb.start_soon(frame_end_before_write(0))
    await env.write(0x030, 88)
    await task
    await ClockCycles(dut.clk, 6)
    assert int(dut.rf_gain.value) == 83


@cocotb.test()
async def test_agc_acquisition(dut):
    """Updates every PERIOD cycles while no frame runs, none while one runs."""
    env = Env(dut)
    await env.start()
    period = 37
    set_powers(env, [1 << 10] * env.num_ant)
    await env.write(0x0C8, 1 << 20)
    await env.write(0x0CC, 1 << 21)
    await env.write(0x030, 10)
    await env.write(0x0D0, period)
    changes = []

    async def watch():
        cycle = 0
        last = int(dut.rf_gain.value)
        while True:
            await FallingEdge(dut.clk)
            cycle += 1
            value = int(dut.rf_gain.value)
            if value != last:
                changes.append((cycle, value))
                last = value

    watcher = cocotb.start_soon(watch())
    await env.write(0x0C0, 1 | 3 << 8)
    await ClockCycles(dut.clk, 20 * period)
    steps = [b[0] - a[0] for a, b in zip(changes, changes[1:])]
    assert len(changes) >= 18 and all(s == period for s in steps), f"acquisition steps {steps}"
    assert [v for _, v in changes] == [10 + 3 * (k + 1) for k in range(len(changes))]

    # A running frame stops acquisition updates, FRAME_END makes one
    await env.write(0x010, 1)
    await env.write_set(dict(VALID_SET))
    await env.write(0x240, 1)
    ok, _, _ = await env.frame_start()
    assert ok
    await ClockCycles(dut.clk, 2)
    before = len(changes)
    await ClockCycles(dut.clk, 10 * period)
    assert len(changes) == before, "the gain moved while a frame was running"
    gain = int(dut.rf_gain.value)
    await env.pulse("unit_events", 1 << EVT_FRAME_END)
    await ClockCycles(dut.clk, 4)
    assert int(dut.rf_gain.value) == min(gain + 3, 255)
    await ClockCycles(dut.clk, 3 * period)
    assert len(changes) >= before + 3, "acquisition did not resume after FRAME_END"
    watcher.cancel()

    # Enable clear stops every update
    await env.write(0x0C0, 0)
    gain = int(dut.rf_gain.value)
    await env.pulse("unit_events", 1 << EVT_FRAME_END)
    await ClockCycles(dut.clk, 4 * period)
    assert int(dut.rf_gain.value) == gain


async def snr_pulse(dut, ant, signal, resid):
    await FallingEdge(dut.clk)
    dut.tfit_snr_valid.value = 1
    dut.tfit_snr_ant.value = ant
    dut.tfit_snr_signal.value = signal
    dut.tfit_snr_resid.value = resid
    await FallingEdge(dut.clk)
    dut.tfit_snr_valid.value = 0


def random_snr(rng):
    kind = rng.random()
    if kind < 0.05:
        return 0, 0
    if kind < 0.1:
        return rng.getrandbits(32), 0
    if kind < 0.15:
        return 0xFFFFFFFF, rng.getrandbits(32)
    return rng.getrandbits(rng.randint(8, 32)), rng.getrandbits(rng.randint(8, 32))


@cocotb.test()
async def test_antenna_selection(dut):
    """Scripted and random SNR sequences against the selection model."""
    env = Env(dut)
    await env.start()
    num_ant = env.num_ant
    ones = (1 << num_ant) - 1
    model = AntennaSelection(num_ant)
    sel = {"enabled": False, "min": 2, "hyst": 2, "interval": 4, "period": 3}
    allowed = ones
    probes = 0
    changes = 0

    async def configure(**changes_to):
        sel.update(changes_to)
        await env.write(0x0DC, sel["interval"] | sel["period"] << 16)
        await env.write(0x0D8, int(sel["enabled"]) | sel["min"] << 4 | sel["hyst"] << 8)
        if not sel["enabled"]:
            model.disable()

    async def symbol(same_cycle_snr=None):
        """One cp_sym_start; checks the request before and after cycle t + 32."""
        nonlocal probes, changes
        before = model.request(sel["enabled"], allowed)
        await FallingEdge(dut.clk)
        dut.cp_sym_start.value = 1
        if same_cycle_snr is not None:
            dut.tfit_snr_valid.value = 1
            dut.tfit_snr_ant.value = same_cycle_snr[0]
            dut.tfit_snr_signal.value = same_cycle_snr[1]
            dut.tfit_snr_resid.value = same_cycle_snr[2]
        if sel["enabled"]:
            model.symbol_start(allowed, sel["min"], sel["hyst"], sel["interval"], sel["period"])
        await FallingEdge(dut.clk)
        dut.cp_sym_start.value = 0
        dut.tfit_snr_valid.value = 0
        if same_cycle_snr is not None:
            model.snr(*same_cycle_snr)
        # Falling edges t + 1 to t + 31 see the old request, t + 32 the new one
        for _ in range(31):
            assert int(dut.pm_ant_request.value) == before, "request changed before t + 32"
            await FallingEdge(dut.clk)
        after = model.request(sel["enabled"], allowed)
        assert int(dut.pm_ant_request.value) == after, (
            f"request {int(dut.pm_ant_request.value):#x}, expected {after:#x}, keep "
            f"{model.keep:#x}, probing {model.probing}, snr {model.signal} {model.resid}")
        status = await env.read(0x03C)
        assert status & 0xF == after and (status >> 8) & 0xF == model.keep
        assert (status >> 16) & 1 == int(model.probing)
        probes += model.probing and not (before == allowed and after == allowed)
        changes += before != after

    async def snr(ant, signal, resid):
        await snr_pulse(dut, ant, signal, resid)
        model.snr(ant, signal, resid)

    # Selection off: the request is the allowed mask, and symbols change nothing
    for ant in range(num_ant):
        await snr(ant, 1000 * (ant + 1), 100)
    await symbol()
    allowed = ones & 0b1011
    await env.write(0x038, allowed)
    await symbol()
    allowed = ones
    await env.write(0x038, allowed)

    # Scripted: antenna 0 strong, the last antenna weak, a probe of three
    # symbols, then a slow fade of antenna 0 across the hysteresis
    await configure(enabled=True, min=max(1, num_ant // 2), hyst=2, interval=4, period=3)
    for ant in range(num_ant):
        await snr(ant, [9000, 5000, 3000, 1000][ant], 100)
    for _ in range(4):
        await symbol()
    assert not model.probing and model.keep == ([0b0011, 0b01][num_ant == 2])
    for level in (8000, 6000, 5200, 4000, 3400, 3000, 2500, 2000):
        await snr(0, level, 100)
        await symbol()
    for _ in range(8):
        await symbol()

    # Hysteresis boundary cases: the kept antenna counts 1.25 times its SNR
    await configure(enabled=True, min=1, hyst=3, interval=50, period=1)
    await snr(0, 1000, 100)
    await snr(1, 800, 100)
    for ant in range(2, num_ant):
        await snr(ant, 50 * ant, 100)
    for _ in range(3):
        await symbol()
    for signal in (1249, 1250, 1251, 1000, 1300, 1250):
        kept = model.keep.bit_length() - 1
        await snr(kept, 1000, 100)
        await snr(1 - kept, signal, 100)
        await symbol()
    await snr(0, 0, 0)
    await snr(1, 0, 0)
    await symbol()
    await snr(1, 5, 0)
    await symbol()
    await symbol(same_cycle_snr=(0, 0xFFFFFFFF, 1))
    await symbol()

    # Random settings and SNRs
    for round_index in range(6):
        await configure(enabled=True, min=env.rng.randint(0, 7), hyst=env.rng.randint(0, 15),
                        interval=env.rng.randint(0, 5), period=env.rng.choice([0, 1, 2, 4]))
        for _ in range(12):
            for _ in range(env.rng.randint(0, 3)):
                await snr(env.rng.randrange(num_ant), *random_snr(env.rng))
            if env.rng.random() < 0.15:
                allowed = env.rng.randint(0, ones)
                await env.write(0x038, allowed)
            same = None
            if env.rng.random() < 0.1:
                same = (env.rng.randrange(num_ant), *random_snr(env.rng))
            await symbol(same)
        if round_index == 3:
            await configure(enabled=False)
            await symbol()
    await configure(enabled=False)
    await symbol()
    assert changes > 10, f"only {changes} request changes were seen"

    # The stored SNR reads back
    for ant in range(num_ant):
        assert await env.read(0x0E0 + 8 * ant) == model.signal[ant]
        assert await env.read(0x0E4 + 8 * ant) == model.resid[ant]


@cocotb.test()
async def test_power_hold_and_rf_enable(dut):
    """The applied mask is the request OR the hold of mrx_cp, one cycle later."""
    env = Env(dut)
    await env.start()
    ones = (1 << env.num_ant) - 1
    await env.write(0x034, ones & 0b0111)
    en = ones & 0b0111
    stop = False

    async def drive_and_check():
        previous = None
        checked = 0
        while not stop:
            await FallingEdge(dut.clk)
            applied = int(dut.pm_ant_active.value)
            if previous is not None:
                request, hold, applied_before = previous
                assert applied == request | hold, "applied mask"
                assert int(dut.rf_ant_en.value) == en & applied_before, "rf_ant_en"
                checked += 1
            hold = env.rng.randint(0, ones) if env.rng.random() < 0.3 else 0
            dut.cp_ant_hold.value = hold
            previous = (int(dut.pm_ant_request.value), hold, applied)
        return checked

    checker = cocotb.start_soon(drive_and_check())
    for _ in range(12):
        await env.write(0x038, env.rng.randint(0, ones))
        await ClockCycles(dut.clk, env.rng.randint(5, 40))
    stop = True
    assert await checker > 200


# ----------------------------------------------------------------------------
# pytest entries
# ----------------------------------------------------------------------------
SOURCES = ["rtl/common/mrx_sync2.v", "rtl/common/mrx_ram_sp.v", "rtl/common/mrx_ram_sp_macro.v"]


def _run(build, values, testcase=None, pclk_ps=None):
    sources = SOURCES + [str(p) for p in mrx_runner.filelist("ctl/ctl.f")]
    mrx_runner.run(
        toplevel="mrx_ctl",
        sources=sources,
        test_module=sys.modules[__name__],
        build_name=build,
        parameters=values,
        checkers=[f"dv/sva/mrx_ctl_{name}.sv" for name in
                  ("checker", "bridge_checker", "event_checker", "frame_checker")],
        extra_args=["--public-flat-rw"],
        testcase=testcase,
        extra_env={
            "MRX_CTL_PARAMS": ",".join(str(values[k]) for k in
                                       ("NUM_ANT", "NUM_LAYER", "FFT_LOG2_MAX")),
            "MRX_CTL_PCLK_PS": str(pclk_ps or PCLK_PS),
        },
    )


@pytest.mark.parametrize("case", mrx_runner.testcases(__file__))
def test_ctl_large(case):
    _run("ctl_large", mrx_runner.LARGE, testcase=case)


def test_ctl_small():
    _run("ctl_small", mrx_runner.SMALL)


def test_ctl_fast_pclk():
    """presetn alone with pclk faster than clk, so a new request can follow a
    discarded one while the core is still busy with it."""
    _run("ctl_large", mrx_runner.LARGE, testcase="test_presetn_alone", pclk_ps=1130)


@pytest.mark.parametrize("pclk_ps", [1130, 5300, 7700, 20000])
def test_ctl_short_reset_pclk(pclk_ps):
    """Writes that meet a short core reset, at other pclk periods."""
    _run("ctl_large", mrx_runner.LARGE, testcase="test_write_meets_short_core_reset", pclk_ps=pclk_ps)


@pytest.mark.parametrize("pclk_ps", [1000, 5300, 20000])
@pytest.mark.parametrize("testcase", ["test_second_reset_during_echo", "test_first_access_after_short_reset"])
def test_ctl_reset_exchange_pclk(testcase, pclk_ps):
    """Short core resets against the indication's exchange, at other pclk
    periods (1 ns is half the clk period, the fastest allowed)."""
    _run("ctl_large", mrx_runner.LARGE, testcase=testcase, pclk_ps=pclk_ps)
