# =============================================================================
# qpp.py : QPP interleavers of the turbo decoder
# =============================================================================
"""Quadratic permutation polynomial interleavers and their incremental form."""

import numpy as np

# -----------------------------------------------------------------------------
# Coefficients
# -----------------------------------------------------------------------------
# pi(i) = (f1 * i + f2 * i^2) mod K. The inverse of a QPP is not always a
# quadratic, so the deinterleaver of each K is listed as its own QPP and
# checked against the inverse table.
COEFFICIENTS = {
    # K      (f1,  f2)   inverse (g1, g2)
    1024: ((31, 64),  (991, 64)),
}


def permutation(size, f1, f2):
    index = np.arange(size, dtype=np.int64)
    return (f1 * index + f2 * index * index) % size


def interleaver(size):
    f1, f2 = COEFFICIENTS[size][0]
    return permutation(size, f1, f2)


def deinterleaver(size):
    g1, g2 = COEFFICIENTS[size][1]
    return permutation(size, g1, g2)


# -----------------------------------------------------------------------------
# Checks
# -----------------------------------------------------------------------------
def check(size):
    """Raises AssertionError unless both tables are permutations and inverse."""
    forward = interleaver(size)
    inverse = deinterleaver(size)
    for name, table in (("interleaver", forward), ("deinterleaver", inverse)):
        seen = np.zeros(size, dtype=np.int64)
        np.add.at(seen, table, 1)
        assert np.all(seen == 1), f"K={size}: {name} is not a permutation"
    assert np.array_equal(inverse[forward], np.arange(size)), \
        f"K={size}: the deinterleaver is not the inverse of the interleaver"


# -----------------------------------------------------------------------------
# Incremental form
# -----------------------------------------------------------------------------
# pi(i+1) = pi(i) + g(i) mod K with g(0) = f1 + f2 and g(i+1) = g(i) + 2 f2
# mod K. The kernel keeps both in bytes of 16-bit values, so every step and
# modulus is doubled.
def byte_increments(size, f1, f2):
    """Returns (first byte step, ADDM operand {modulus, step})."""
    modulus = 2 * size
    first = (2 * (f1 + f2)) % modulus
    step = (4 * f2) % modulus
    assert modulus < 1 << 16
    return first, (modulus << 16) | step


def addm(rs1, rs2):
    """ADDM of the scalar slot on 32-bit unsigned values."""
    total = (rs1 + (rs2 & 0xFFFF)) & 0xFFFFFFFF
    modulus = rs2 >> 16
    return (total - modulus) & 0xFFFFFFFF if total >= modulus else total


def circular_step(base, descriptor, address, increment):
    """New base of a CIRC post-increment by a register."""
    length = descriptor >> 16
    start = (address & 0xFFFF0000) | (descriptor & 0xFFFF)
    value = (address + increment) & 0xFFFFFFFF
    if value >= start + length:
        return value - length
    if value < start:
        return value + length
    return value


def gather_addresses(size, f1, f2, base):
    """Byte addresses of the LH gather as ADDM and CIRC produce them."""
    first, operand = byte_increments(size, f1, f2)
    descriptor = ((2 * size) << 16) | (base & 0xFFFF)
    address = base
    increment = first
    addresses = []
    for _ in range(size):
        addresses.append(address)
        address = circular_step(base, descriptor, address, increment)
        increment = addm(increment, operand)
    return np.array(addresses, dtype=np.int64)
