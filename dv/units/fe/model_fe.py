# ============================================================================
# model_fe.py : NumPy reference model of the front end
# ============================================================================

import numpy as np

SAMPLE_MAX = 32767
SAMPLE_MIN = -32768
ACC_MOD = 1 << 32


def wrap32(value):
    value = int(value) % ACC_MOD
    return value - ACC_MOD if value >= ACC_MOD // 2 else value


def dc_remove(samples, enable, shift):
    """Bit-true DC removal of a lane's pushed samples.

    samples is a sequence of complex integers. shift is one DC_SHIFT for all
    samples or a list with one per sample. Returns the output samples, a clip
    flag per sample and the DC value subtracted from each sample.
    """
    shifts = list(shift) if isinstance(shift, (list, tuple)) else [shift] * len(samples)
    acc = [0, 0]
    out, clips, dcs = [], [], []
    for sample, shift in zip(samples, shifts):
        parts = (int(sample.real), int(sample.imag))
        result, estimate, clipped = [], [], False
        for axis in range(2):
            dc = wrap32(acc[axis]) >> shift if enable else 0
            dc = ((dc + 0x8000) & 0xFFFF) - 0x8000
            difference = parts[axis] - dc
            if difference > SAMPLE_MAX or difference < SAMPLE_MIN:
                clipped = True
            result.append(min(max(difference, SAMPLE_MIN), SAMPLE_MAX))
            estimate.append(dc)
            if enable:
                acc[axis] = wrap32(acc[axis] + parts[axis] - (wrap32(acc[axis]) >> shift))
            else:
                acc[axis] = 0
        out.append(complex(result[0], result[1]))
        clips.append(clipped)
        dcs.append((estimate[0], estimate[1]))
    return out, clips, dcs


def power_windows(samples, log2_window):
    """Mean energy of every complete window of 2^log2_window samples."""
    size = 1 << log2_window
    means = []
    for start in range(0, len(samples) - size + 1, size):
        total = sum(int(s.real) ** 2 + int(s.imag) ** 2 for s in samples[start : start + size])
        means.append(total >> log2_window)
    return means


def nco_angle(index, freq):
    """Derotation angle of sample index for a constant frequency word, in 2^-16 turn."""
    phase = (index * freq) % ACC_MOD
    return ((~phase + 0x8001) % ACC_MOD) >> 16


def rotate(sample, angle):
    """Floating-point rotation by angle in 2^-16 turn."""
    return sample * np.exp(2j * np.pi * angle / 65536.0)


def tone(amplitude, cycles_per_sample, count, phase=0.0):
    """Quantized complex tone."""
    k = np.arange(count)
    values = amplitude * np.exp(2j * np.pi * (cycles_per_sample * k + phase))
    return [complex(round(v.real), round(v.imag)) for v in values]
