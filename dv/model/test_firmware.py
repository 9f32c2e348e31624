# ============================================================================
# test_firmware.py : table and register contents of the firmware model
# ============================================================================

import numpy as np
import pytest

from model import float_ml
from model.bittrue import ml, tfit
from model.bittrue.chain import stream_list
from model.firmware import FrameSetup, RegisterMap, ffit_tables, pattern_words, pilot_seq_words, tfit_tables
from model.frame import FIT_ML, Frame, data_burst, ml_burst, skip_symbols, two_layer_layout, worked_layout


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


# ----------------------------------------------------------------------------
# ML_TAPS
# ----------------------------------------------------------------------------
# Every set that rule R8 accepts, with the roll-off on a grid of 1/16
ML_SETS = [
    (q, half, rolloff)
    for q in range(2, 17)
    for half in range(2 * q, 3 * q + 1)
    for rolloff in list(range(0, 257, 16)) + [255]
    if not ml.taps_refused(q, half, rolloff)
]


def ml_taps(q, rolloff, half=None):
    """Tap words of ML_TAPS as the firmware model loads them."""
    frame = Frame(
        fft_log2=9,
        guard=1,
        layout=worked_layout(512, 8),
        symbols=skip_symbols(1) + ml_burst(1, 1, 1),
        num_layer=1,
        fit_mode=FIT_ML,
        ml_q=q,
        ml_rolloff=rolloff / 256,
    )
    frame.extra["ml_rolloff_word"] = rolloff
    if half is not None:
        frame.extra["ml_half_length"] = half
    half = float_ml.firmware_half(q) if half is None else half
    words = FrameSetup(frame, 0, RegisterMap()).tables()["ML_TAPS"]
    assert words[0] == q | half << 8 | rolloff << 16
    return np.array([signed(words[16 + t], 16) for t in range(2 * half + 1)])


def projection_rows(taps, q, size):
    """Projection of 10.8.6.3 over a full band, without rounding. Its
    transpose is the re-expansion."""
    half = (len(taps) - 1) // 2
    grid = np.arange(-(half // q), (size - 1 + half) // q + 1)
    offsets = np.arange(size)[None, :] - q * grid[:, None]
    inside = np.abs(offsets) <= half
    rows = np.zeros((len(grid), size))
    rows[inside] = np.asarray(taps, dtype=float)[offsets[inside] + half]
    return rows / 32768


def test_ml_firmware_half_lengths():
    """Firmware loads K = min(3Q, 32) up to Q = 13 and K = 2Q above, and R8
    accepts every set it loads."""
    for q in range(2, 17):
        half = min(3 * q, 32) if q <= 13 else 2 * q
        assert float_ml.firmware_half(q) == half, f"Q {q}"
        assert not ml.taps_refused(q, half, 128), f"Q {q} K {half}"


def test_ml_r8_half_lengths():
    """R8 accepts K = 2Q and K with 5Q <= 2K + 1 up to min(3Q, 32), and no
    other K of the 6-bit field."""
    for q in range(2, 17):
        accepted = [k for k in range(64) if not ml.taps_refused(q, k, 0)]
        expected = [2 * q] + [k for k in range(2 * q + 1, min(3 * q, 32) + 1) if 2 * k + 1 >= 5 * q]
        assert accepted == expected, f"Q {q}: {accepted}"


@pytest.mark.parametrize("q", [2, 3, 4, 8, 13, 16])
def test_ml_taps_meet_the_branch_rules(q):
    """Each branch d = r mod Q sums to 1/sqrt(Q) and has zero moments of
    orders 1 to P - 1, within the rounding of its words."""
    for _, half, rolloff in [s for s in ML_SETS if s[0] == q]:
        taps = ml_taps(q, rolloff, half)
        offsets = np.arange(-half, half + 1)
        count = 3 if half == 2 * q else 5
        assert np.array_equal(taps, taps[::-1]), f"Q {q} K {half} roll-off {rolloff}: taps not symmetric"
        for branch in range(q):
            members = offsets % q == branch
            d = offsets[members]
            words = taps[members]
            rounding = 0.5 * len(d)
            assert abs(words.sum() - 32768 / np.sqrt(q)) <= rounding, f"Q {q} K {half} roll-off {rolloff} branch {branch}"
            for order in range(1, count):
                assert abs(np.sum(d**order * words)) <= rounding * half**order, f"Q {q} K {half} branch {branch} order {order}"


# Served span of 10.8.6.1 in units of N/Q
SERVED_SPAN = {3: 1 / 6, 5: 2 / 7}


@pytest.mark.parametrize("q", range(2, 17))
def test_ml_taps_reproduce_the_span(q):
    """For every set that R8 accepts, a path at the centre of the span comes
    back below -75 dB in centre subcarriers (-70 dB for the sets longer than
    K = 2Q), and every path within half the served span of the centre below
    -40 dB."""
    size = 512
    k = np.arange(size)
    for _, half, rolloff in [s for s in ML_SETS if s[0] == q]:
        centre = slice(2 * half + 2, size - 2 * half - 2)
        count = 3 if half == 2 * q else 5
        reach = SERVED_SPAN[count] * size / q / 2
        rows = projection_rows(ml_taps(q, rolloff, half), q, size)
        delays = np.array([0.0] + [f * reach for f in np.linspace(-1.0, 1.0, 17) if f != 0.0])
        bounds = np.array([-75.0 if count == 3 else -70.0] + [-40.0] * (len(delays) - 1))
        channels = np.exp(-2j * np.pi * np.outer(k, delays) / size)
        errors = np.mean(np.abs(rows.T @ (rows @ channels) - channels)[centre] ** 2, axis=0)
        levels = 10 * np.log10(np.maximum(errors, 1e-30))
        for delay, bound, level in zip(delays, bounds, levels):
            assert level <= bound, f"Q {q} K {half} roll-off {rolloff} delay {delay:.2f}: {level:.1f} dB"


def bit_true_error(q, rolloff, snr_db, ml_m, rng, size=512, amplitude=8000.0):
    """Error of the bit-true pass against the true channel in centre
    subcarriers, per unit of the filter-energy prediction, for channels of
    three paths within N/(20Q) samples of the centre of the span."""
    taps = ml.tap_words(q, rolloff, float_ml.firmware_half(q))
    k = np.arange(size)
    allocated = np.ones(size, dtype=bool)
    cosine, sine = ml.ramp_table(size, 0)
    centre = np.arange(8 * q + 2, size - 8 * q - 2)
    sigma = amplitude * 10 ** (-snr_db / 20)
    errors = []
    for _ in range(16 * q):
        delays = rng.uniform(-1.0, 1.0, 3) * size / (20 * q)
        gains = rng.normal(size=3) + 1j * rng.normal(size=3)
        channel = amplitude * (gains @ np.exp(-2j * np.pi * np.outer(delays, k) / size)) / np.linalg.norm(gains)
        sum_i = np.zeros(size, dtype=np.int64)
        sum_q = np.zeros(size, dtype=np.int64)
        for _ in range(ml_m):
            raw = channel + sigma * (rng.normal(size=size) + 1j * rng.normal(size=size)) / np.sqrt(2)
            sum_i += np.clip(np.round(raw.real), -32768, 32767).astype(np.int64)
            sum_q += np.clip(np.round(raw.imag), -32768, 32767).astype(np.int64)
        h_i, h_q, _ = ml.smoothing_pass(sum_i, sum_q, allocated, taps, q, ml_m, cosine, sine)
        errors.append(np.mean(np.abs(h_i + 1j * h_q - channel)[centre] ** 2))
    predicted = float_ml.predicted_variance(sigma**2, centre, q, np.array(taps) / 32768, ml_m)
    return float(np.mean(errors)) / predicted


@pytest.mark.parametrize("q", [2, 4, 8, 16])
@pytest.mark.parametrize("rolloff", [64, 128, 256])
def test_ml_acceptance_bit_true(q, rolloff):
    """The bit-true pass with the firmware taps, at raw-estimate SNRs of 0 to
    30 dB: the error against the true channel is within 0.5 dB of the
    filter-energy prediction for M = 1 and 4, and M = 4 divides it by four
    within 0.3 dB. Q = 2 takes roll-off 255/256, the largest that R8 accepts."""
    rolloff = min(rolloff, 255) if q == 2 else rolloff
    rng = np.random.default_rng(1000 * q + rolloff)
    for snr_db in (0, 10, 20, 30):
        single = bit_true_error(q, rolloff, snr_db, 1, rng)
        averaged = bit_true_error(q, rolloff, snr_db, 4, rng)
        case = f"Q {q} roll-off {rolloff} at {snr_db} dB"
        assert abs(10 * np.log10(single)) <= 0.5, f"{case}, M = 1: {10 * np.log10(single):+.2f} dB"
        assert abs(10 * np.log10(averaged)) <= 0.5, f"{case}, M = 4: {10 * np.log10(averaged):+.2f} dB"
        assert abs(10 * np.log10(averaged / single)) <= 0.3, f"{case}: M = 4 ratio {10 * np.log10(averaged / single):+.2f} dB"
