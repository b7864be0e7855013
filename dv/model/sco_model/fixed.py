import numpy as np

SAMPLE_MIN = -(1 << 15)
SAMPLE_MAX = (1 << 15) - 1


def rnd(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def sat16(value):
    return np.clip(value, SAMPLE_MIN, SAMPLE_MAX)


def fits(value, bits):
    limit = 1 << (bits - 1)
    return bool(np.all((value >= -limit) & (value < limit)))


def parity(delta):
    bits = np.asarray(delta, dtype=np.int64) & 0xFF
    result = np.zeros_like(bits)
    for bit in range(8):
        result ^= (bits >> bit) & 1
    return result


def make_entry(delta, parity_bit=None):
    delta = np.asarray(delta, dtype=np.int64)
    if parity_bit is None:
        parity_bit = parity(delta)
    return (np.asarray(parity_bit, dtype=np.int64) << 8) | (delta & 0xFF)


def entry_delta(entry):
    low = np.asarray(entry, dtype=np.int64) & 0xFF
    return np.where(low >= 128, low - 256, low)


def entry_parity_error(entry):
    entry = np.asarray(entry, dtype=np.int64)
    return ((entry >> 8) & 1) != parity(entry & 0xFF)
