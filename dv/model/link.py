# ============================================================================
# link.py : transmitter, channel and receiver input in one call
# ============================================================================

from dataclasses import dataclass

import numpy as np

from .channel import Channel, ChannelConfig
from .frame import KIND_SKIP
from .tx import modulate, quantize


@dataclass
class Link:
    signal: object
    channel: Channel
    received: np.ndarray
    gain: float
    window_start: np.ndarray
    references: dict


def run_link(frame, num_ant, channel_config=None, backoff_db=None, seed=1, sync=None, fill_unallocated=False):
    """Transmit a frame, pass it through the channel and, with backoff_db, quantize
    it to 16-bit I/Q. Window starts and reference responses are in receive
    units, so estimates compare with them directly."""
    channel_config = channel_config or ChannelConfig()
    signal = modulate(frame, seed=seed, sync=sync, fill_unallocated=fill_unallocated)
    channel = Channel(channel_config, num_ant, frame.num_layer, frame.fft_size)
    tail = np.zeros((frame.num_layer, frame.symbol_length), dtype=complex)
    clean = channel.apply(np.concatenate([signal.samples, tail], axis=1))
    received = channel.impair(clean)
    gain = 1.0
    if backoff_db is not None:
        received, gain = quantize(received, backoff_db)

    # windows and references per symbol
    guard = frame.guard_size
    delay = channel.bulk_delay
    window_start = np.zeros(len(frame.symbols), dtype=np.int64)
    references = {}
    for index, symbol in enumerate(frame.symbols):
        useful = int(signal.symbol_start[index]) + guard
        window = useful - frame.win_offset + delay
        window_start[index] = window + channel_config.timing_offset
        if symbol.kind != KIND_SKIP:
            references[index] = channel.response(useful, window) * gain
    return Link(signal, channel, received, gain, window_start, references)


# ----------------------------------------------------------------------------
# Several frames on one stream
# ----------------------------------------------------------------------------
@dataclass
class StreamFrame:
    frame: object
    signal: object
    offset: int
    window_start: np.ndarray


@dataclass
class Stream:
    received: np.ndarray
    gain: float
    frames: list
    channels: list
    beacon_start: int = -1


def run_stream(
    frames,
    num_ant,
    channel_configs,
    lead_in=2048,
    backoff_db=12,
    seed=1,
    sync=None,
    symbol_phase=None,
    user_channel=None,
    phase_spread=np.pi / 32,
    beacon_copies=0,
    beacon_gap=0,
):
    """Frames back to back after a lead-in of noise. channel_configs holds one
    channel per user; user_channel maps a symbol's user to its channel (all
    users share channel 0 without it). symbol_phase, when given, is a random
    generator that rotates every symbol by its own phase.

    With beacon_copies, that many copies of the first frame's sync symbol end
    the lead-in, followed by beacon_gap silent samples. The receiver's frame
    start is found after its correlation window has closed, so acquisition
    uses the beacon and places the start on the first frame."""
    layers = max(f.num_layer for f in frames)
    lead = np.zeros((layers, lead_in), dtype=complex)
    beacon_start = -1
    if beacon_copies:
        first = modulate(frames[0], seed=seed, sync=sync)
        symbol = first.samples[:, : frames[0].symbol_length]
        beacon_start = lead_in - beacon_copies * symbol.shape[1] - beacon_gap
        if beacon_start < 0:
            raise ValueError("the lead-in cannot hold the beacon")
        for copy in range(beacon_copies):
            start = beacon_start + copy * symbol.shape[1]
            lead[: frames[0].num_layer, start : start + symbol.shape[1]] = symbol
    pieces = [lead]
    placed = []
    owner = [np.zeros(lead_in, dtype=np.int64)]
    position = lead_in
    for number, frame in enumerate(frames):
        signal = modulate(frame, seed=seed + number, sync=sync)
        samples = np.zeros((layers, signal.samples.shape[1]), dtype=complex)
        samples[: frame.num_layer] = signal.samples
        users = np.zeros(samples.shape[1], dtype=np.int64)
        for index, symbol in enumerate(frame.symbols):
            start = signal.symbol_start[index]
            stop = start + frame.symbol_length
            if user_channel is not None:
                users[start:stop] = user_channel.get(symbol.user, 0)
            if symbol_phase is not None and symbol.kind != KIND_SKIP:
                samples[:, start:stop] *= np.exp(1j * symbol_phase.uniform(-phase_spread, phase_spread))
        pieces.append(samples)
        owner.append(users)
        placed.append((frame, signal, position))
        position += samples.shape[1]
    tail = max(f.symbol_length for f in frames)
    pieces.append(np.zeros((layers, tail), dtype=complex))
    owner.append(np.zeros(tail, dtype=np.int64))
    transmit = np.concatenate(pieces, axis=1)
    owner = np.concatenate(owner)

    # one channel per user, spliced sample by sample
    channels = []
    received = np.zeros((num_ant, transmit.shape[1]), dtype=complex)
    for number, config in enumerate(channel_configs):
        channel = Channel(config, num_ant, layers, frames[0].fft_size)
        output = channel.impair(channel.apply(transmit))
        output = output[:, : transmit.shape[1]]
        received[:, owner == number] = output[:, owner == number]
        channels.append(channel)
    received, gain = quantize(received, backoff_db)

    out = []
    for frame, signal, offset in placed:
        delay = channels[0].bulk_delay + channel_configs[0].timing_offset
        window = offset + signal.symbol_start + frame.guard_size - frame.win_offset + delay
        out.append(StreamFrame(frame=frame, signal=signal, offset=offset, window_start=window))
    return Stream(received=received, gain=gain, frames=out, channels=channels, beacon_start=beacon_start)
