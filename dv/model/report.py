# ============================================================================
# report.py : report records of the DMA and their ring
# ============================================================================

from dataclasses import dataclass, field

import numpy as np

from .frame import RE_DATA

KIND_NOISE = 1
KIND_SINR = 2
KIND_SNAPSHOT = 3
BEAT = 16

REPORT_BIT = {KIND_NOISE: 1, KIND_SINR: 2, KIND_SNAPSHOT: 4}


# ----------------------------------------------------------------------------
# Records
# ----------------------------------------------------------------------------
@dataclass
class Record:
    kind: int
    frame: int
    symbol: int
    user: int
    ant: int = 0
    layer: int = 0
    length: int = 0
    count: int = 0
    dropped: bool = False
    entries: list = field(default_factory=list)

    def key(self):
        return (self.kind, self.frame, self.symbol)


def record_length(kind, num_clusters, fft_size):
    if kind == KIND_NOISE:
        return 1 + (num_clusters + 1) // 2
    if kind == KIND_SINR:
        return 1 + num_clusters
    return 1 + fft_size // 4


def mean_sinr(words):
    """MEAN of one layer from the SINR words of a cluster's REs."""
    total = sum((w & 0xFFF) << (w >> 12) for w in words)
    recip = int(np.floor(65536 / len(words) + 0.5))
    return (total * recip + (1 << 15)) >> 16


def word(value):
    return int(value) & 0xFFFFFFFF


def iq_word(value):
    return (int(value.real) & 0xFFFF) | (int(value.imag) & 0xFFFF) << 16


def cluster_layout(frame, index):
    """Allocated clusters and data positions of a data symbol."""
    layout = frame.layout
    row = frame.burst_symbol_index()[index] % layout.period
    positions = [p for p in range(layout.cluster_size) if layout.pattern[row, p] == RE_DATA]
    return layout.allocated_clusters(), positions


def expected_records(frame, frame_count, results, num_layer_build, snap_ant, snap_layer, num_ant):
    """Records of every data symbol of a frame from the bit-true chain results
    (after equalization with the design's CPE phasors)."""
    records = []
    layout = frame.layout
    for index in sorted(results):
        result = results[index]
        symbol = frame.symbols[index]
        clusters, positions = cluster_layout(frame, index)
        if not positions:
            continue
        per = len(positions)
        erased = getattr(result, "erased", False)

        if symbol.report & 1:
            entries = []
            for ordinal, cluster in enumerate(clusters):
                entries.append((word(result.noise[ordinal]), cluster, int(erased)))
            records.append(
                Record(KIND_NOISE, frame_count, index, symbol.user, 0, 0, record_length(KIND_NOISE, layout.num_clusters, frame.fft_size), len(entries), False, entries)
            )

        if symbol.report & 4:
            entries = []
            if snap_ant < num_ant and snap_layer < num_layer_build:
                for re in range(len(clusters) * per):
                    if snap_layer < result.channel.shape[2]:
                        entries.append(iq_word(result.channel[re, snap_ant, snap_layer]))
                    else:
                        entries.append(0)
            records.append(
                Record(KIND_SNAPSHOT, frame_count, index, symbol.user, snap_ant, snap_layer, record_length(KIND_SNAPSHOT, layout.num_clusters, frame.fft_size), len(entries), False, entries)
            )

        if symbol.report & 2:
            entries = []
            for ordinal, cluster in enumerate(clusters):
                means = []
                for layer in range(num_layer_build):
                    if erased or layer >= frame.num_layer:
                        means.append(0)
                        continue
                    words = [result.sinr_words[ordinal * per + offset][layer] for offset in range(per)]
                    means.append(mean_sinr(words))
                if num_layer_build == 1:
                    means.append(0)
                entries.append((cluster, int(erased), per, means[0], means[1]))
            records.append(
                Record(KIND_SINR, frame_count, index, symbol.user, 0, 0, record_length(KIND_SINR, layout.num_clusters, frame.fft_size), len(entries), False, entries)
            )
    return records


def records_from_links(frame, frame_count, channel, equalizer, num_layer_build, snap_ant, snap_layer, num_ant):
    """Records as the datasheet forms them from the beats of the ffit_eq
    link (channel: [(cluster, sc, H, noise, erase)]) and the eq_llr link
    (equalizer: [(cluster, [(X, SINR word) per layer], erase)]) of every
    data symbol, keyed by (frame, symbol)."""
    records = []
    layout = frame.layout
    for index, symbol in enumerate(frame.symbols):
        beats = channel.get((frame_count, index))
        if not beats:
            continue
        clusters = []
        for cluster, _, _, noise, erase in beats:
            if not clusters or clusters[-1][0] != cluster:
                clusters.append((cluster, noise, erase))
        if symbol.report & 1:
            entries = [(word(noise), cluster, int(erase)) for cluster, noise, erase in clusters]
            records.append(Record(KIND_NOISE, frame_count, index, symbol.user, 0, 0, record_length(KIND_NOISE, layout.num_clusters, frame.fft_size), len(entries), False, entries))
        if symbol.report & 4:
            entries = []
            if snap_ant < num_ant and snap_layer < num_layer_build:
                entries = [iq_word(h[snap_ant, snap_layer]) for _, _, h, _, _ in beats]
            records.append(Record(KIND_SNAPSHOT, frame_count, index, symbol.user, snap_ant, snap_layer, record_length(KIND_SNAPSHOT, layout.num_clusters, frame.fft_size), len(entries), False, entries))
        if symbol.report & 2:
            groups = []
            for cluster, layers, erase in equalizer.get((frame_count, index), []):
                if not groups or groups[-1][0] != cluster:
                    groups.append((cluster, erase, []))
                groups[-1][2].append([w for _, w in layers])
            entries = []
            for cluster, erase, words in groups:
                means = [mean_sinr([w[layer] for w in words]) for layer in range(num_layer_build)] + [0]
                entries.append((cluster, int(erase), len(words), means[0], means[1]))
            records.append(Record(KIND_SINR, frame_count, index, symbol.user, 0, 0, record_length(KIND_SINR, layout.num_clusters, frame.fft_size), len(entries), False, entries))
    return records


# ----------------------------------------------------------------------------
# Binary layout
# ----------------------------------------------------------------------------
def header_words(record):
    first = (
        record.kind
        | int(record.dropped) << 2
        | (record.frame & 0xFF) << 8
        | (record.symbol & 0xFF) << 16
        | (record.user & 0xF) << 24
        | (record.ant & 3) << 28
        | (record.layer & 1) << 30
    )
    second = (record.length & 0x7FF) | (record.count & 0x1FFF) << 16
    return [first, second, 0, 0]


def payload_bytes(record):
    out = bytearray()
    for entry in record.entries:
        if record.kind == KIND_NOISE:
            noise, cluster, erase = entry
            out += noise.to_bytes(4, "little") + ((cluster & 0x1FF) | erase << 16).to_bytes(4, "little")
        elif record.kind == KIND_SINR:
            cluster, erase, count, mean0, mean1 = entry
            head = (cluster & 0x1FF) | erase << 16 | (count & 0x3F) << 24
            out += head.to_bytes(4, "little") + (mean0 & 0xFFFFFFF).to_bytes(4, "little")
            out += (mean1 & 0xFFFFFFF).to_bytes(4, "little") + bytes(4)
        else:
            out += word(entry).to_bytes(4, "little")
    return bytes(out)


def entry_size(kind):
    return {KIND_NOISE: 8, KIND_SINR: 16, KIND_SNAPSHOT: 4}[kind]


def last_strobe(record):
    """WSTRB of the last payload beat."""
    used = (record.count * entry_size(record.kind)) % BEAT
    return 0xFFFF if used == 0 else (1 << used) - 1


# ----------------------------------------------------------------------------
# Ring
# ----------------------------------------------------------------------------
def parse_header(data):
    first = int.from_bytes(data[0:4], "little")
    second = int.from_bytes(data[4:8], "little")
    return Record(
        kind=first & 3,
        dropped=bool(first >> 2 & 1),
        frame=first >> 8 & 0xFF,
        symbol=first >> 16 & 0xFF,
        user=first >> 24 & 0xF,
        ant=first >> 28 & 3,
        layer=first >> 30 & 1,
        length=second & 0x7FF,
        count=second >> 16 & 0x1FFF,
    ), int.from_bytes(data[8:16], "little"), (first & ~0x7FFFFF07) | (second & ~0x1FFF07FF)


def ring_read(memory, base, size, offset, count):
    """count bytes of the ring from a byte offset, wrapping at its end."""
    out = bytearray()
    while count:
        take = min(count, size - offset)
        out += memory.read(base + offset, take)
        count -= take
        offset = (offset + take) % size
    return bytes(out)


def parse_record(memory, base, size, offset):
    """Header and payload bytes of the record at a byte offset."""
    record, zero_words, stray = parse_header(ring_read(memory, base, size, offset, BEAT))
    payload = ring_read(memory, base, size, (offset + BEAT) % size, (record.length - 1) * BEAT) if record.length else b""
    return record, payload, zero_words, stray


def walk_ring(memory, base, size, start, end):
    """Records from byte offset start up to end."""
    records = []
    offset = start
    while offset != end:
        record, payload, zero_words, stray = parse_record(memory, base, size, offset)
        assert record.length > 0, f"record at ring offset {offset:#x} has LENGTH 0"
        assert zero_words == 0 and stray == 0, f"record at ring offset {offset:#x}: reserved header bits set"
        records.append((offset, record, payload))
        offset = (offset + record.length * BEAT) % size
    return records


# ----------------------------------------------------------------------------
# Float comparison
# ----------------------------------------------------------------------------
def float_records(frame, results, scale, snap_ant, snap_layer):
    """Noise per cluster, mean linear SINR per cluster and layer, and the
    snapshot channel of every data symbol from the floating-point model, in
    FFT output units (scale is the FFT output per float spectrum unit)."""
    out = {}
    for index, result in results.items():
        clusters, positions = cluster_layout(frame, index)
        per = len(positions)
        noise = [max(result.noise[c], frame.noise_floor) * scale**2 for c in clusters]
        sinr = [result.sinr[o * per : (o + 1) * per].mean(axis=0) for o in range(len(clusters))]
        snapshot = result.channel[:, snap_ant, snap_layer] * scale if snap_layer < result.channel.shape[2] else None
        out[index] = (noise, sinr, snapshot)
    return out
