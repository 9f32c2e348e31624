# ============================================================================
# test_firmware.py : table and register contents of the firmware model
# ============================================================================

import numpy as np
import pytest

from model.bittrue import tfit
from model.bittrue.chain import stream_list
from model.firmware import FrameSetup, RegisterMap, ffit_tables, pattern_words, pilot_seq_words, tfit_tables
from model.frame import Frame, data_burst, skip_symbols, two_layer_layout, worked_layout


def signed(word, width):
    return word - (1 << width) if word >> (width - 1) & 1 else word


def frame_of(layout, layers, lookback=4, lookahead=3):
    return Frame(
        fft_log2=8,
        guard=1,
        layout=layout,
        symbols=skip_symbols(1) + data_burst(8, mod=(1, 1)),
        num_layer=layers,
        lookback=lookback,
        lookahead=lookahead,
    )


@pytest.mark.parametrize("layers", [1, 2])
def test_time_weights_select_the_least_squares_rows(layers):
    layout = worked_layout(256, 8) if layers == 1 else two_layer_layout(256, 8)
    frame = frame_of(layout, layers)
    tables = tfit_tables(frame)
    shapes = tables["TFIT_SHAPE"]
    weights = tables["TFIT_WEIGHT"]
    for position, layer in stream_list(layout):
        for row in range(layout.period):
            rot = tfit.rot_mask(layout, layer, position, row)
            for la in range(frame.lookahead + 1):
                for lb in range(frame.lookback + 1):
                    shape = (shapes[la * 16 + lb] + shapes[128 + layer * 16 + rot]) % 256
                    terms = tfit.shape_terms(la, lb, rot, layout.period)
                    if len(terms) < 2:
                        continue
                    times = np.array([t for _, t in terms], dtype=float)
                    rows = np.linalg.pinv(np.stack([times, np.ones_like(times)], axis=1))
                    for column, (i, _) in enumerate(terms):
                        slope = signed(weights[shape * 32 + 2 * i], 24) / 2**18
                        intercept = signed(weights[shape * 32 + 2 * i + 1], 24) / 2**18
                        assert slope == pytest.approx(rows[0, column], abs=2**-18)
                        assert intercept == pytest.approx(rows[1, column], abs=2**-18)


def test_shapes_do_not_collide():
    layout = two_layer_layout(256, 8)
    frame = frame_of(layout, 2, lookback=7, lookahead=6)
    shapes = tfit_tables(frame)["TFIT_SHAPE"]
    seen = {}
    for position, layer in stream_list(layout):
        for row in range(layout.period):
            rot = tfit.rot_mask(layout, layer, position, row)
            for la in range(7):
                for lb in range(8):
                    shape = (shapes[la * 16 + lb] + shapes[128 + layer * 16 + rot]) % 256
                    key = (la, lb, layer, rot)
                    assert seen.setdefault(shape, key) == key


def test_frequency_sets_fit_present_streams():
    layout = worked_layout(256, 8)
    frame = frame_of(layout, 1)
    tables = ffit_tables(frame)
    streams = stream_list(layout)
    for index, word in tables["FFIT_MASK"].items():
        layer, mask = divmod(index, 256)
        assert word & 0x40
        number = word & 0x3F
        members = [n for n in range(len(streams)) if mask >> n & 1]
        if not members:
            continue
        positions = np.array([streams[n][0] for n in members], dtype=float)
        rows = np.linalg.pinv(np.stack([np.ones_like(positions), positions], axis=1))
        if len(members) == 1:
            rows = np.array([[1.0], [0.0]])
        for column, n in enumerate(members):
            assert signed(tables["FFIT_WEIGHT"][number * 16 + 2 * n], 32) / 2**24 == pytest.approx(rows[0, column], abs=2**-24)
            assert signed(tables["FFIT_WEIGHT"][number * 16 + 2 * n + 1], 32) / 2**24 == pytest.approx(rows[1, column], abs=2**-24)
    assert 0 not in tables["FFIT_MASK"], "a used layer without streams must erase"
    assert tables["FFIT_MASK"][256] & 0x40, "the unused layer needs a valid set for mask 0"


def test_pattern_and_pilot_words_decode():
    layout = two_layer_layout(256, 8)
    words = pattern_words(layout)
    for row in range(4):
        for position in range(layout.cluster_size):
            assert words[32 * row + position] == layout.pattern[row % layout.period, position]
    pilots = pilot_seq_words(layout, 256, 2)
    for row in range(layout.period):
        for layer in range(2):
            for sc in range(256):
                word = pilots[1024 * row + 512 * layer + sc // 8]
                assert (word >> (3 * (sc % 8))) & 7 == layout.pilot_seq[row, layer, sc]
    assert all(index < 1024 * layout.period for index in pilots)


def test_registers_follow_the_header():
    regs = RegisterMap()
    layout = worked_layout(256, 8)
    frame = frame_of(layout, 1)
    setup = FrameSetup(frame, 1, regs, fft_shift=5, llr_shift=3, noise_floor=77, frame_offset=-12)
    words = setup.registers()
    assert regs.get("FRAME_FFT", "FFT_LOG2", words[regs["FRAME_FFT"]]) == 8
    assert regs.get("FRAME_CTRL", "BANK", words[regs["FRAME_CTRL"]]) == 1
    assert regs.get("FRAME_CTRL", "NUM_SYMBOLS", words[regs["FRAME_CTRL"]]) == len(frame.symbols)
    assert regs.get("FRAME_CLUSTER", "CLUSTER_SIZE", words[regs["FRAME_CLUSTER"]]) == 14
    assert regs.get("FRAME_FIT", "PERIOD", words[regs["FRAME_FIT"]]) == 1
    assert regs.get("FRAME_SCALE", "LLR_SHIFT", words[regs["FRAME_SCALE"]]) == 3
    assert signed(regs.get("FRAME_SYNC", "FRAME_OFFSET", words[regs["FRAME_SYNC"]]), 16) == -12
    assert regs.get("FRAME_RBOOST", "RBOOST0", words[regs["FRAME_RBOOST"]]) == round(16384 * 3 / 4)
    addresses = [address for address, _ in setup.writes()]
    assert all(address >= 0x800000 for address in addresses[: -len(words)])


def test_unvisited_pattern_positions_reach_only_pattern():
    layout = two_layer_layout(256, 8)
    frame = frame_of(layout, 2)
    regs = RegisterMap()
    clear = FrameSetup(frame, 0, regs).tables()
    layout.unvisited = np.random.default_rng(9).integers(0, 4, size=(4, 32 - layout.cluster_size))
    filled = FrameSetup(frame, 0, regs).tables()
    for row in range(4):
        for position in range(32):
            word = filled["PATTERN"][32 * row + position]
            if position < layout.cluster_size:
                assert word == layout.pattern[row % layout.period, position]
            else:
                assert word == layout.unvisited[row, position - layout.cluster_size]
    assert {name: words for name, words in filled.items() if name != "PATTERN"} == {
        name: words for name, words in clear.items() if name != "PATTERN"
    }
