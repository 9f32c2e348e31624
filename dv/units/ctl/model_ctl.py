# ============================================================================
# model_ctl.py : register file, frame-start and descriptor model of mrx_ctl
# ============================================================================

import importlib.util
from pathlib import Path

REPO = Path(__file__).resolve().parents[3]

_spec = importlib.util.spec_from_file_location("gen_mrx_regs", REPO / "sw" / "gen_mrx_regs.py")
regmap = importlib.util.module_from_spec(_spec)
_spec.loader.exec_module(regmap)

# ----------------------------------------------------------------------------
# Descriptor layout (interface datasheet, section 4)
# ----------------------------------------------------------------------------
DESC_FIELDS = {
    "FRAME": (0, 8), "SYMBOL": (8, 8), "BANK": (16, 1), "FFT_LOG2": (17, 4), "GUARD": (21, 2),
    "WIN_OFFSET": (23, 11), "KIND": (34, 2), "PRE_LAYER": (36, 1), "BURST_START": (37, 1),
    "BURST_END": (38, 1), "BURST_SYM": (39, 8), "SEG_START": (47, 1), "USER": (48, 4),
    "MOD0": (52, 2), "MOD1": (54, 2), "FIT_MODE": (56, 2), "LB": (58, 4), "LA": (62, 3),
    "ANT_MASK": (65, 4), "REPORT": (69, 3), "STEP_ACC": (72, 4), "DROP": (76, 1),
    "CLUSTER_SIZE": (77, 6), "FIRST_SC": (83, 12), "NUM_CLUSTERS": (95, 10), "PERIOD": (105, 2),
    "RBOOST0": (107, 16), "RBOOST1": (123, 16), "FFT_SHIFT": (139, 4), "NOISE_FLOOR": (143, 24),
    "LLR_SHIFT": (167, 4), "ML_M": (171, 3), "FRAME_LAST": (174, 1),
}

# Frame-level fields carried into the template; the rest stay zero
TEMPLATE_FIELDS = ["BANK", "FFT_LOG2", "GUARD", "WIN_OFFSET", "FIT_MODE", "LB", "LA",
                   "CLUSTER_SIZE", "FIRST_SC", "NUM_CLUSTERS", "PERIOD", "RBOOST0", "RBOOST1",
                   "FFT_SHIFT", "NOISE_FLOOR", "LLR_SHIFT", "ML_M"]

SET_FIELDS = {}
for _word, (_name, _offset, _fields) in enumerate(regmap.FRAME_WORDS):
    for _field, _lsb, _width in _fields:
        SET_FIELDS[_field] = (_offset, _lsb, _width)


def set_to_words(fields):
    """Frame set field values to {offset: word}."""
    words = {offset: 0 for _, offset, _ in regmap.FRAME_WORDS}
    for name, value in fields.items():
        offset, lsb, width = SET_FIELDS[name]
        words[offset] |= (value & ((1 << width) - 1)) << lsb
    return words


def words_to_set(words):
    fields = {}
    for name, (offset, lsb, width) in SET_FIELDS.items():
        fields[name] = (words[offset] >> lsb) & ((1 << width) - 1)
    return fields


def template(fields, frame):
    value = frame & 0xFF
    for name in TEMPLATE_FIELDS:
        lsb, width = DESC_FIELDS[name]
        value |= (fields[name] & ((1 << width) - 1)) << lsb
    return value


# ----------------------------------------------------------------------------
# Frame-start rules (interface datasheet, section 9, and the registers section)
# ----------------------------------------------------------------------------
def lead_skips(entries):
    count = 0
    for entry in entries:
        if entry & 0x3:
            break
        count += 1
    return count


def frame_rules(cand, prev_la, lead, fft_log2_max):
    """Names of the rules that cand breaks, checked by mrx_ctl itself."""
    broken = []
    fft_log2 = cand["FFT_LOG2"]
    if fft_log2 < 7 or fft_log2 > fft_log2_max:
        broken.append("R1")
    else:
        guard = (1 << fft_log2) >> (2 + cand["GUARD"])
        if cand["WIN_OFFSET"] > guard:
            broken.append("R1")
    size = cand["CLUSTER_SIZE"]
    span = cand["FIRST_SC"] + cand["NUM_CLUSTERS"] * size
    if size < 8 or size > 32 or cand["NUM_CLUSTERS"] == 0 or span > (1 << fft_log2):
        broken.append("R2")
    if cand["LB"] + cand["LA"] + 1 > 14 or cand["LA"] > 6:
        broken.append("R5")
    if cand["LA"] < prev_la and min(lead, cand["NUM_SYMBOLS"]) < prev_la - cand["LA"]:
        broken.append("R6")
    if cand["NUM_SYMBOLS"] == 0:
        broken.append("R7")
    return broken


# ----------------------------------------------------------------------------
# Register file
# ----------------------------------------------------------------------------
class RegisterModel:
    """Scoreboard of the static part of the register map."""

    def __init__(self, num_ant, num_layer, fft_log2_max):
        self.num_ant = num_ant
        self.params = (num_ant, num_layer, fft_log2_max)
        self.regs = {}
        for name, offset, access, reset, fields in regmap.REGISTERS + regmap.frame_registers():
            mask = regmap.word_mask(fields, num_ant)
            value = regmap.reset_value(reset, *self.params)
            self.regs[offset] = {"name": name, "access": access, "mask": mask, "value": value}
        for name, base, count, stride in (regmap.EVENT_COUNT, regmap.GATE_COUNT,
                                          regmap.ANT_SNR_SIG, regmap.ANT_SNR_RES):
            for index in range(count):
                self.regs[base + stride * index] = {
                    "name": f"{name}{index}", "access": "RO", "mask": 0xFFFFFFFF, "value": 0}
        for unit in range(len(regmap.UNITS)):
            for word in range(regmap.UNIT_WORDS):
                base = regmap.UNIT_BASE + regmap.UNIT_STRIDE * unit + 4 * word
                mask = regmap.UNIT_CFG_MASKS.get((regmap.UNITS[unit], word), 0)
                if (regmap.UNITS[unit], word) == ("SYNC", 0):
                    # ANT_MASK has no bit for an absent antenna
                    mask &= ~(((1 << (4 - num_ant)) - 1) << (16 + num_ant))
                self.regs[base + regmap.UNIT_CFG_OFFSET] = {
                    "name": f"CFG{unit}_{word}", "access": "RW", "mask": mask, "value": 0}
                self.regs[base + regmap.UNIT_STS_OFFSET] = {
                    "name": f"STS{unit}_{word}", "access": "RO", "mask": 0xFFFFFFFF, "value": 0}
        self.committed = False

    def mapped(self, addr):
        return addr in self.regs

    def name(self, addr):
        return self.regs[addr]["name"]

    def access(self, addr):
        return self.regs[addr]["access"]

    def read(self, addr):
        reg = self.regs[addr]
        if reg["access"] == "WO":
            return 0
        if reg["name"] == "COMMIT":
            return int(self.committed)
        return reg["value"]

    def write(self, addr, data):
        """Apply a full-strobe write; returns True when it must end with PSLVERR."""
        reg = self.regs[addr]
        name = reg["name"]
        if name == "COMMIT":
            if data & 1:
                self.committed = True
            elif data & 2:
                self.committed = False
            return False
        if name.startswith("FRAME_"):
            if self.committed:
                return True
            reg["value"] = data & reg["mask"]
            return False
        if reg["access"] == "RW":
            reg["value"] = data & reg["mask"]
            if name == "ANT_ACTIVE":
                # Selection off and nothing held: requested and applied follow
                status = self.regs[regmap.REGISTERS_BY_NAME["ANT_STATUS"]]
                ones = (1 << self.num_ant) - 1
                status["value"] = reg["value"] | reg["value"] << 4 | ones << 8
        elif reg["access"] == "W1C":
            reg["value"] &= ~data & 0xFFFFFFFF
        return False

    def shadow_words(self):
        return {offset: self.regs[regmap.SHADOW_BASE + offset]["value"]
                for _, offset, _ in regmap.FRAME_WORDS}

    def set_active(self, words):
        for offset, value in words.items():
            self.regs[regmap.ACTIVE_BASE + offset]["value"] = value

    def active_words(self):
        return {offset: self.regs[regmap.ACTIVE_BASE + offset]["value"]
                for _, offset, _ in regmap.FRAME_WORDS}


# ----------------------------------------------------------------------------
# Power manager (registers section, power manager)
# ----------------------------------------------------------------------------
def agc_update(gain, level, step, gain_min, gain_max, low, high):
    """Gain word after one AGC update at level."""
    if level > high:
        moved = gain - step
    elif level < low:
        moved = gain + step
    else:
        return gain
    return min(max(moved, gain_min), gain_max)


def agc_level(powers, applied):
    """Largest POWER word over the antennas of the applied mask."""
    return max([p for a, p in enumerate(powers) if applied >> a & 1], default=0)


class AntennaSelection:
    """Selection state of mrx_ctl, advanced once per symbol start."""

    def __init__(self, num_ant):
        self.num_ant = num_ant
        self.ones = (1 << num_ant) - 1
        self.signal = [0] * num_ant
        self.resid = [0] * num_ant
        self.disable()

    def disable(self):
        self.keep = self.ones
        self.probing = False
        self.due = True
        self.count = 0

    def snr(self, ant, signal, resid):
        self.signal[ant] = signal
        self.resid[ant] = resid

    def effective(self, ant, hyst):
        signal = self.signal[ant]
        if hyst and self.keep >> ant & 1:
            signal = min(signal + (signal >> (hyst - 1)), 0xFFFFFFFF)
        return signal

    def beats(self, a, b, hyst):
        ea, eb = self.effective(a, hyst), self.effective(b, hyst)
        ra = 1 if self.signal[a] == 0 and self.resid[a] == 0 else self.resid[a]
        rb = 1 if self.signal[b] == 0 and self.resid[b] == 0 else self.resid[b]
        left, right = ea * rb, eb * ra
        return left > right or (left == right and a < b)

    def select(self, allowed, min_active, hyst):
        ants = [a for a in range(self.num_ant) if allowed >> a & 1]
        keep_n = min(max(min_active, 1), len(ants))
        keep = 0
        for a in ants:
            rank = sum(1 for b in ants if b != a and self.beats(b, a, hyst))
            if rank < keep_n:
                keep |= 1 << a
        return keep

    def symbol_start(self, allowed, min_active, hyst, interval, period):
        """One symbol start with selection enabled."""
        if self.probing:
            self.count += 1
            if self.count == period:
                self.probing = False
                self.count = 0
                self.keep = self.select(allowed, min_active, hyst)
        elif period != 0 and (self.due or self.count + 1 >= interval):
            self.probing = True
            self.count = 0
            self.due = False
        else:
            self.count = (self.count + 1) & 0xFFFF
            self.keep = self.select(allowed, min_active, hyst)

    def request(self, enabled, allowed):
        if not enabled or self.probing:
            return allowed
        return allowed & self.keep
