"""Fixed-point helpers."""
import numpy as np


def sat(value, bits):
    """Clamp to the bits-wide two's complement range."""
    limit = 1 << (bits - 1)
    return np.minimum(np.maximum(value, -limit), limit - 1)


def sat_range(value, low, high):
    return np.minimum(np.maximum(value, low), high)


def lfsr17_step(register, steps=1):
    """Fibonacci LFSR x^17 + x^14 + 1, shifting left and entering bit 16 xor bit 13."""
    for _ in range(steps):
        feedback = ((register >> 16) ^ (register >> 13)) & 1
        register = ((register << 1) | feedback) & 0x1FFFF
    return register


def lfsr16_step(register):
    """Fibonacci LFSR x^16 + x^14 + x^13 + x^11 + 1, entering bit 15 xor 13 xor 12 xor 10."""
    feedback = ((register >> 15) ^ (register >> 13) ^ (register >> 12) ^ (register >> 10)) & 1
    return ((register << 1) | feedback) & 0xFFFF


def dither_masks(lanes, offset=0):
    """Bit positions of the 10-bit canceller dither for global lanes offset .. offset + lanes - 1."""
    lane = np.arange(offset, offset + lanes)[:, None]
    return (7 * lane + np.arange(10)[None, :]) % 17


def dither_values(register, positions):
    """Return the dither of every lane from the 17-bit register."""
    bits = (register >> positions) & 1
    return (bits << np.arange(10)).sum(axis=-1)


def per_row(value, batch, dtype):
    """Return value as a (batch,) array, leaving an array of that shape as it is."""
    if isinstance(value, np.ndarray) and value.shape == (batch,):
        return value
    return np.full(batch, value, dtype=dtype)
