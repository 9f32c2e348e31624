# ============================================================================
# model_dma.py : report record and ring model of the report DMA
# ============================================================================

"""Records and ring rules of the interface datasheet, section 10.11."""

KIND_NOISE = 1
KIND_SINR = 2
KIND_SNAP = 3

BEAT = 16
PAGE = 4096

# Register offsets (register map, section 6.3)
DMA_CTRL = 0x400
DMA_STATUS = 0x404
DMA_BASE = 0x408
DMA_SIZE = 0x40C
DMA_WR_PTR = 0x410
DMA_RD_PTR = 0x414
DMA_SNAP = 0x418
DMA_DROPS = 0x41C
DMA_RECORDS = 0x420

STATUS_BUSY = 1 << 0
STATUS_ERROR = 1 << 1
STATUS_STOPPED = 1 << 2


# ----------------------------------------------------------------------------
# Symbols as they cross the tapped links
# ----------------------------------------------------------------------------
class Cluster:
    """One cluster of a symbol: its REs in subcarrier order."""

    def __init__(self, index, noise, erase, res):
        self.index = index
        self.noise = noise
        self.erase = erase
        # res: list of dicts with "h" (list over a*L + l of 32-bit words) and "sinr" (list over l)
        self.res = res


class Symbol:
    def __init__(self, frame, symbol, user, report, num_clusters, fft_log2, clusters, marker=False):
        self.frame = frame
        self.symbol = symbol
        self.user = user
        self.report = report
        self.num_clusters = num_clusters
        self.fft_log2 = fft_log2
        self.clusters = clusters
        self.marker = marker


# ----------------------------------------------------------------------------
# Entries
# ----------------------------------------------------------------------------
def recip(n):
    """R(n) = floor(2^16 / n + 1/2)."""
    return (2 * 65536 + n) // (2 * n)


def sinr_linear(word):
    """Linear value of a SINR word {E, F} in units of 2^-12."""
    return (word & 0xFFF) << ((word >> 12) & 0xF)


def mean_sinr(words):
    n = len(words)
    total = sum(sinr_linear(w) for w in words)
    assert total < 1 << 32
    return (total * recip(n) + (1 << 15)) >> 16


def length_of(kind, sym):
    if kind == KIND_NOISE:
        return 1 + (sym.num_clusters + 1) // 2
    if kind == KIND_SINR:
        return 1 + sym.num_clusters
    return 1 + (1 << sym.fft_log2) // 4


def payload(kind, sym, num_ant, num_layer, ant=0, layer=0):
    """Payload bytes and entry count of a record of sym."""
    clusters = [c for c in sym.clusters if c.res]
    data = bytearray()
    count = 0
    if kind == KIND_NOISE:
        for c in clusters:
            data += (c.noise & 0xFFFFFFFF).to_bytes(4, "little")
            data += (c.index | (c.erase << 16)).to_bytes(4, "little")
            count += 1
    elif kind == KIND_SINR:
        for c in clusters:
            n = len(c.res)
            word0 = c.index | (c.erase << 16) | (n << 24)
            means = [mean_sinr([re["sinr"][l] for re in c.res]) for l in range(num_layer)]
            mean1 = means[1] if num_layer > 1 else 0
            for word in (word0, means[0], mean1, 0):
                data += word.to_bytes(4, "little")
            count += 1
    else:
        inside = ant < num_ant and layer < num_layer
        for c in clusters:
            for re in c.res:
                value = re["h"][ant * num_layer + layer] if inside else 0
                data += value.to_bytes(4, "little")
                count += 1
    return bytes(data), count


def header(kind, sym, length, count, dropped=False, ant=0, layer=0):
    word0 = kind | (int(dropped) << 2) | (sym.frame << 8) | (sym.symbol << 16) | (sym.user << 24)
    if kind == KIND_SNAP:
        word0 |= (ant << 28) | (layer << 30)
    word1 = length | ((0 if dropped else count) << 16)
    return word0.to_bytes(4, "little") + word1.to_bytes(4, "little") + bytes(8)


def kinds_of(sym):
    """Record kinds requested by a symbol, in the order noise, SINR, snapshot."""
    if sym.marker:
        return []
    return [kind for bit, kind in ((0, KIND_NOISE), (1, KIND_SINR), (2, KIND_SNAP)) if sym.report >> bit & 1]


def expected_record(kind, sym, num_ant, num_layer, ant=0, layer=0):
    """(header bytes, payload bytes, length) of a record that is not dropped."""
    data, count = payload(kind, sym, num_ant, num_layer, ant, layer)
    length = length_of(kind, sym)
    assert len(data) <= 16 * (length - 1)
    return header(kind, sym, length, count, ant=ant, layer=layer), data, length


def strobe_bytes(kind, count):
    """Bytes written in the last payload beat (16 when it is full)."""
    size = {KIND_NOISE: 8, KIND_SINR: 16, KIND_SNAP: 4}[kind]
    used = (count * size) % BEAT
    return used or BEAT


# ----------------------------------------------------------------------------
# Ring
# ----------------------------------------------------------------------------
class Ring:
    """Free-space rule of section 10.11.1, in beats."""

    def __init__(self, size_bytes):
        self.size = size_bytes // BEAT
        self.alloc = 0
        self.rd = 0

    def free(self):
        if self.size == 0:
            return 0
        return self.size - 1 - ((self.alloc - self.rd) % self.size)

    def give(self, length):
        """Try to give space to a record of length beats; returns its base or None."""
        if self.size == 0 or length > self.free():
            return None
        base = self.alloc
        self.alloc = (self.alloc + length) % self.size
        return base


def read_ring(memory, base, size_bytes, start, end):
    """Parse the records between byte offsets start and end of the ring."""
    records = []
    offset = start
    guard = 0
    while offset != end:
        head = bytes(ring_bytes(memory, base, size_bytes, offset, BEAT))
        word0 = int.from_bytes(head[0:4], "little")
        word1 = int.from_bytes(head[4:8], "little")
        kind = word0 & 3
        length = word1 & 0x7FF
        assert kind in (KIND_NOISE, KIND_SINR, KIND_SNAP), f"bad record kind at 0x{offset:x}: {head.hex()}"
        assert length >= 1, f"bad record length at 0x{offset:x}"
        body = bytes(ring_bytes(memory, base, size_bytes, (offset + BEAT) % size_bytes, (length - 1) * BEAT))
        records.append({
            "offset": offset, "header": head, "kind": kind, "dropped": (word0 >> 2) & 1,
            "frame": (word0 >> 8) & 0xFF, "symbol": (word0 >> 16) & 0xFF, "user": (word0 >> 24) & 0xF,
            "ant": (word0 >> 28) & 3, "layer": (word0 >> 30) & 1, "length": length,
            "count": (word1 >> 16) & 0x1FFF, "body": body,
        })
        offset = (offset + length * BEAT) % size_bytes
        guard += 1
        assert guard < 100000
    return records


def ring_bytes(memory, base, size_bytes, offset, count):
    out = bytearray()
    while count:
        chunk = min(count, size_bytes - offset)
        out += memory.read(base + offset, chunk)
        count -= chunk
        offset = (offset + chunk) % size_bytes
    return out
