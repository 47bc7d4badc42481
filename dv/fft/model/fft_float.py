# =============================================================================
# fft_float.py : floating-point reference and error bound of the kernels
# =============================================================================
"""Floating-point FFT at the kernel's scaling, and the worst-case error of the
fixed-point kernel against it."""

import math

import numpy as np

import fft_fixed as fixed

# Figures the kernel tests use, in LSB of the output, as the modulus of the
# complex error. They must not be below the derived bounds.
ERROR_BOUND = 7.1
ROUND_TRIP_BOUND = 10.7


def reference(samples, inverse):
    """Exact transform of the input, scaled by 2^-8, in bin order."""
    samples = np.asarray(samples, dtype=np.float64).reshape(-1, 2)
    values = samples[:, 0] + 1j * samples[:, 1]
    if inverse:
        exact = np.fft.ifft(values) * fixed.SIZE
    else:
        exact = np.fft.fft(values)
    return exact / (1 << fixed.TOTAL_SHIFT)


def error(output, samples, inverse):
    """Modulus of the complex error of every bin of a kernel output given in
    memory order."""
    ordered = fixed.natural_order(output)
    return np.abs(ordered[:, 0] + 1j * ordered[:, 1] - reference(samples, inverse))


# -----------------------------------------------------------------------------
# Derived bound
# -----------------------------------------------------------------------------
def twiddle_error():
    """Largest modulus of a quantized twiddle's error, relative to 2^15."""
    worst = 0.0
    for inverse in (False, True):
        table = fixed.twiddle_table(inverse).reshape(-1, 2) / fixed.Q15
        sign = 1 if inverse else -1
        exact = np.exp(sign * 2j * np.pi * fixed.twiddle_exponents().reshape(-1) / fixed.SIZE)
        worst = max(worst, float(np.max(np.abs(table[:, 0] + 1j * table[:, 1] - exact))))
    return worst


def largest_twiddle():
    largest = 0.0
    for inverse in (False, True):
        table = fixed.twiddle_table(inverse).reshape(-1, 2).astype(np.float64)
        largest = max(largest, float(np.max(np.hypot(table[:, 0], table[:, 1]))) / fixed.Q15)
    return largest


def derived_bound():
    """Worst-case error modulus of one output, with the largest modulus after
    each stage. Every rounding of a part is within half an LSB, so a complex
    value is within sqrt(2)/2. A radix-4 butterfly shifted by 2, a radix-2
    shifted by 1 and a twiddle of modulus at most 'gain' pass an error on
    with a gain of at most 1, 1 and 'gain', and the first stage halves it."""
    half = math.sqrt(2.0) / 2.0
    delta = twiddle_error()
    gain = largest_twiddle()
    modulus = 4 * 32768 * math.sqrt(2.0) / 8 + half
    error_sum = half
    moduli = []
    for stage in range(3):
        if stage > 0:
            modulus = modulus + half
            error_sum = error_sum + half
        twiddled = modulus * gain + half
        error_sum = error_sum * gain + half + modulus * delta
        modulus = twiddled
        moduli.append(modulus)
    modulus = modulus + half
    error_sum = error_sum + half
    moduli.append(modulus)
    return error_sum, moduli


def round_trip_bound(bound):
    """The inverse passes the forward error on with a gain of 128 / 256."""
    return bound * fixed.SIZE / (1 << fixed.TOTAL_SHIFT) + bound
