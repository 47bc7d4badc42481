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
    # K      (f1,  f2)     inverse (g1, g2)
    40:   ((3, 10),     (27, 10)),
    1008: ((55, 84),    (55, 420)),
    1024: ((31, 64),    (991, 64)),
    6144: ((263, 480),  (2231, 2784)),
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


# -----------------------------------------------------------------------------
# Address generator engines
# -----------------------------------------------------------------------------
LANES = 8
ENGINE_BITS = 13


def residues_distinct(size, f1, f2):
    """True when every eight consecutive indices of the QPP, taken cyclically,
    fall on eight different residues mod 8."""
    table = permutation(size, f1, f2)
    start = np.arange(size)[:, None]
    window = table[(start + np.arange(LANES)[None, :]) % size] % LANES
    return bool(np.all(np.sort(window, axis=1) == np.arange(LANES)[None, :]))


def engine_step(size, step, lanes, increments):
    """One advance of an engine after an access, P first with the old H."""
    lanes = np.asarray(lanes, dtype=np.int64)
    increments = np.asarray(increments, dtype=np.int64)
    total = lanes + increments
    lanes = np.where(total >= size, total - size, total) % (1 << ENGINE_BITS)
    total = increments + step
    increments = np.where(total >= size, total - size, total) % (1 << ENGINE_BITS)
    return lanes, increments


def qpp_start(size, f1, f2, first, descending=False):
    """Lane indices, lane increments and step of an engine whose next access
    covers steps first to first + 7 and then moves eight steps up or down."""
    index = first + np.arange(LANES, dtype=np.int64)
    lanes = (f1 * index + f2 * index * index) % size
    if descending:
        increments = (-8 * f1 - 16 * f2 * index + 64 * f2) % size
    else:
        increments = (8 * f1 + 16 * f2 * index + 64 * f2) % size
    return lanes, increments, (128 * f2) % size


def stride_start(size, first, descending=False):
    """The same for the natural order, eight elements a access."""
    lanes = (first + np.arange(LANES, dtype=np.int64)) % size
    increments = np.full(LANES, size - 8 if descending else 8, dtype=np.int64)
    return lanes, increments, 0
