# =============================================================================
# fft_fixed.py : bit-exact model of the 128-point FFT kernels
# =============================================================================
"""Fixed-point model of the 128-point forward and inverse kernels, built from
VFFT4, VCMULR, VCILV and the kernel's data movement. Complex vectors are
int64 arrays whose last axis holds the real and imaginary parts."""

import numpy as np

SIZE = 128
STAGE_SHIFTS = (3, 2, 2, 1)
TOTAL_SHIFT = sum(STAGE_SHIFTS)
STICKY_MAC = 1 << 1
STICKY_VALU = 1 << 2
Q15 = 1 << 15
PART_MIN = -32768
PART_MAX = 32767

# -----------------------------------------------------------------------------
# DTCM layout
# -----------------------------------------------------------------------------
TIME_BASE = 0x0100
DATA_BASE = 0x1000
FORWARD_TABLE = 0x1810
INVERSE_TABLE = 0x1C30
INDEX_TABLE = 0x2000
AREA_END = 0x2100

# Twiddle vectors of a table, in order: stage 1 (group g, power m) at
# 3g + m - 1, stage 2 (half h) at 24 + 3h + m - 1, stage 3 at 30 + m - 1
STAGE1_VECTORS = 0
STAGE2_VECTORS = 24
STAGE3_VECTORS = 30
TABLE_VECTORS = 33


# -----------------------------------------------------------------------------
# Operations
# -----------------------------------------------------------------------------
def rnd(value, shift):
    """Rounding shift of the MAC section, ties towards plus infinity."""
    value = np.asarray(value, dtype=np.int64)
    if shift == 0:
        return value
    return (value + (1 << (shift - 1))) >> shift


def sat16(value):
    """Returns the clamped value and where it clamped."""
    value = np.asarray(value, dtype=np.int64)
    clamped = np.clip(value, PART_MIN, PART_MAX)
    return clamped, clamped != value


def rotate(b, inverse):
    """-j for the forward direction, +j for the inverse."""
    if inverse:
        return np.stack((-b[..., 1], b[..., 0]), axis=-1)
    return np.stack((b[..., 1], -b[..., 0]), axis=-1)


def vfft4(x0, x1, x2, x3, shift, inverse):
    """All four outputs of the butterflies and the saturation of each part."""
    x0, x1, x2, x3 = (np.asarray(x, dtype=np.int64) for x in (x0, x1, x2, x3))
    a0, a1 = x0 + x2, x0 - x2
    b0, b1 = x1 + x3, x1 - x3
    turned = rotate(b1, inverse)
    outputs = []
    flags = []
    for exact in (a0 + b0, a1 + turned, a0 - b0, a1 - turned):
        value, clamped = sat16(rnd(exact, shift))
        outputs.append(value)
        flags.append(clamped)
    return outputs, flags


def vcmulr(a, b, shift=15):
    a = np.asarray(a, dtype=np.int64)
    b = np.asarray(b, dtype=np.int64)
    real = a[..., 0] * b[..., 0] - a[..., 1] * b[..., 1]
    imag = a[..., 0] * b[..., 1] + a[..., 1] * b[..., 0]
    value, clamped = sat16(rnd(np.stack((real, imag), axis=-1), shift))
    return value, clamped


def vcilv(a, b, half):
    """Elements a[2h], b[2h], a[2h+1], b[2h+1] of two four-element vectors."""
    first = 2 * half
    return np.stack((a[first], b[first], a[first + 1], b[first + 1]))


# -----------------------------------------------------------------------------
# Twiddle tables
# -----------------------------------------------------------------------------
def q15(angle_turns):
    """Q15 value of exp(j 2 pi angle), rounded to nearest and clipped."""
    angle = 2.0 * np.pi * np.asarray(angle_turns, dtype=np.float64)
    parts = np.stack((np.cos(angle), np.sin(angle)), axis=-1) * Q15
    return np.clip(np.floor(parts + 0.5), PART_MIN, PART_MAX).astype(np.int64)


def twiddle_exponents():
    """Exponent e of W128^e for every element of the 33 table vectors."""
    exponents = np.zeros((TABLE_VECTORS, 4), dtype=np.int64)
    for group in range(8):
        n = 4 * group + np.arange(4)
        for m in (1, 2, 3):
            exponents[STAGE1_VECTORS + 3 * group + m - 1] = m * n
    for half in range(2):
        n = 4 * half + np.arange(4)
        for m in (1, 2, 3):
            exponents[STAGE2_VECTORS + 3 * half + m - 1] = 4 * m * n
    # Stage 3 elements are butterflies (block, n) = (0, 0), (1, 0), (0, 1), (1, 1)
    n = np.array([0, 0, 1, 1])
    for m in (1, 2, 3):
        exponents[STAGE3_VECTORS + m - 1] = 16 * m * n
    return exponents


def twiddle_table(inverse):
    """Vectors of Q15 twiddles, shape (33, 4, 2). The inverse table holds the
    conjugate twiddles, quantized the same way."""
    sign = 1 if inverse else -1
    return q15(sign * twiddle_exponents() / SIZE)


# -----------------------------------------------------------------------------
# Output order
# -----------------------------------------------------------------------------
def bin_at_position(position):
    """Frequency bin (time index for the inverse) held by output word p."""
    chunk, rest = divmod(position, 16)
    quarter, element = divmod(rest, 4)
    block = element >> 1
    m3 = 2 * (quarter >> 1) + (element & 1)
    m4 = quarter & 1
    m1, m2 = divmod(2 * chunk + block, 4)
    return m1 + 4 * m2 + 16 * m3 + 64 * m4


def index_table():
    """Entry k is the word index in the output that holds bin k."""
    table = np.zeros(SIZE, dtype=np.int64)
    for position in range(SIZE):
        table[bin_at_position(position)] = position
    return table


# -----------------------------------------------------------------------------
# Kernel
# -----------------------------------------------------------------------------
def transform(samples, inverse):
    """Runs the kernel on 128 complex samples in natural order. Returns the
    output in the kernel's memory order and the STICKY flags it sets."""
    data = np.array(samples, dtype=np.int64).reshape(SIZE, 2)
    table = twiddle_table(inverse)
    sticky = 0

    def butterflies(inputs, shift, twiddles):
        nonlocal sticky
        outputs, flags = vfft4(*inputs, shift, inverse)
        if any(flag.any() for flag in flags):
            sticky |= STICKY_VALU
        for m in (1, 2, 3):
            outputs[m], clamped = vcmulr(outputs[m], twiddles[m - 1])
            if clamped.any():
                sticky |= STICKY_MAC
        return outputs

    # Stage 1, span 32
    for group in range(8):
        n = 4 * group + np.arange(4)
        twiddles = table[STAGE1_VECTORS + 3 * group:STAGE1_VECTORS + 3 * group + 3]
        outputs = butterflies([data[n + 32 * l] for l in range(4)], STAGE_SHIFTS[0], twiddles)
        for m in range(4):
            data[n + 32 * m] = outputs[m]

    # Stage 2, span 8
    for block in range(4):
        for half in range(2):
            n = 32 * block + 4 * half + np.arange(4)
            twiddles = table[STAGE2_VECTORS + 3 * half:STAGE2_VECTORS + 3 * half + 3]
            outputs = butterflies([data[n + 8 * l] for l in range(4)], STAGE_SHIFTS[1], twiddles)
            for m in range(4):
                data[n + 8 * m] = outputs[m]

    # Stages 3 and 4 on two blocks of eight at a time, in registers
    twiddles = table[STAGE3_VECTORS:STAGE3_VECTORS + 3]
    zero = np.zeros((4, 2), dtype=np.int64)
    for chunk in range(8):
        base = 16 * chunk
        first_a, first_b, second_a, second_b = (data[base + 4 * q + np.arange(4)]
                                                for q in range(4))
        inputs = [vcilv(first_a, second_a, 0), vcilv(first_a, second_a, 1),
                  vcilv(first_b, second_b, 0), vcilv(first_b, second_b, 1)]
        y = butterflies(inputs, STAGE_SHIFTS[2], twiddles)
        results = []
        for low, high in ((y[0], y[1]), (y[2], y[3])):
            outputs, flags = vfft4(vcilv(low, high, 0), zero, vcilv(low, high, 1), zero,
                                   STAGE_SHIFTS[3], inverse)
            if flags[0].any() or flags[1].any():
                sticky |= STICKY_VALU
            results += outputs[:2]
        for q in range(4):
            data[base + 4 * q + np.arange(4)] = results[q]
    return data, sticky


def natural_order(output):
    """Kernel output reordered into bin order through the index table."""
    return np.asarray(output)[index_table()]


# -----------------------------------------------------------------------------
# Words
# -----------------------------------------------------------------------------
def to_words(samples):
    samples = np.asarray(samples, dtype=np.int64).reshape(-1, 2)
    return [int(((imag & 0xFFFF) << 16) | (real & 0xFFFF)) for real, imag in samples]


def from_words(words):
    words = np.asarray(words, dtype=np.int64)
    real = ((words & 0xFFFF) ^ 0x8000) - 0x8000
    imag = (((words >> 16) & 0xFFFF) ^ 0x8000) - 0x8000
    return np.stack((real, imag), axis=-1)


def table_image():
    """DTCM words of both twiddle tables and of the index table, by address."""
    image = {}
    for base, inverse in ((FORWARD_TABLE, False), (INVERSE_TABLE, True)):
        for index, word in enumerate(to_words(twiddle_table(inverse))):
            image[base + 4 * index] = word
    entries = index_table()
    for index in range(0, SIZE, 2):
        image[INDEX_TABLE + 2 * index] = int(entries[index] | (entries[index + 1] << 16))
    return image
