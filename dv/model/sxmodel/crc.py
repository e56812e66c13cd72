"""CRC of bit vectors, zero initial value and no final inversion."""

import functools

import numpy as np

from . import tables


@functools.lru_cache(maxsize=None)
def _byte_table(name):
    length, poly = tables.crc_polynomial(name)
    top = 1 << (length - 1)
    mask = (1 << length) - 1
    table = []
    for byte in range(256):
        reg = byte << (length - 8)
        for _ in range(8):
            reg = ((reg << 1) ^ poly) & mask if reg & top else (reg << 1) & mask
        table.append(reg)
    return length, mask, table


def remainder(bits, name):
    """CRC register after the bits, first bit first: bits times x^L mod g."""
    length, mask, table = _byte_table(name)
    bits = np.asarray(bits, dtype=np.uint8).ravel()

    # Pad zeros in front, which leave a zero-initial CRC unchanged
    pad = (-len(bits)) % 8
    if pad:
        bits = np.concatenate([np.zeros(pad, np.uint8), bits])
    reg = 0
    shift = length - 8
    for byte in np.packbits(bits).tolist():
        reg = ((reg << 8) & mask) ^ table[((reg >> shift) ^ byte) & 0xFF]
    return reg


def attach(bits, name):
    """Append the L parity bits, most significant first."""
    length, _, _ = _byte_table(name)
    reg = remainder(bits, name)
    parity = [(reg >> (length - 1 - i)) & 1 for i in range(length)]
    return np.concatenate([np.asarray(bits, np.uint8), np.array(parity, np.uint8)])


def check(bits, name):
    """True when the block with its parity is divisible by g."""
    return remainder(bits, name) == 0
