#!/usr/bin/env python3
# =============================================================================
# check_model.py : self-checks of the FFT kernel model and cases
# =============================================================================
"""Checks the fixed-point FFT kernel model against a literal reading of VFFT4
and VCMULR, the worked examples, the tables, the committed cases and the
floating-point FFT within the derived error bound."""

import re
import sys
import time
from pathlib import Path

import numpy as np

import fft_fixed as fixed
import fft_float
import gen_cases

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
import case_check  # noqa: E402

SEED = 12800
RANDOM_TRANSFORMS = 300
KERNEL_PACKAGE = gen_cases.REPO / "dv" / "tb" / "kernels" / "cas_fft_pkg.sv"


# -----------------------------------------------------------------------------
# Literal operations
# -----------------------------------------------------------------------------
# One element at a time with Python integers, straight from the equations of
# the butterfly and of VCMULR.
def clamp(value):
    return max(-32768, min(32767, value))


def literal_round(value, shift):
    if shift == 0:
        return value
    return (value + (1 << (shift - 1))) // (1 << shift)


def literal_vfft4(x, shift, inverse):
    (x0r, x0i), (x1r, x1i), (x2r, x2i), (x3r, x3i) = x
    a0 = (x0r + x2r, x0i + x2i)
    a1 = (x0r - x2r, x0i - x2i)
    b0 = (x1r + x3r, x1i + x3i)
    br, bi = x1r - x3r, x1i - x3i
    turned = (-bi, br) if inverse else (bi, -br)
    exact = [(a0[0] + b0[0], a0[1] + b0[1]), (a1[0] + turned[0], a1[1] + turned[1]),
             (a0[0] - b0[0], a0[1] - b0[1]), (a1[0] - turned[0], a1[1] - turned[1])]
    return [tuple(clamp(literal_round(part, shift)) for part in value) for value in exact]


def literal_vcmulr(a, b):
    real = a[0] * b[0] - a[1] * b[1]
    imag = a[0] * b[1] + a[1] * b[0]
    return (clamp(literal_round(real, 15)), clamp(literal_round(imag, 15)))


def random_parts(rng, count):
    extremes = np.array([-32768, -32767, -1, 0, 1, 32766, 32767])
    values = rng.integers(-32768, 32768, size=count)
    pick = rng.random(count) < 0.3
    values[pick] = rng.choice(extremes, size=int(pick.sum()))
    return values


def check_operations(failures):
    rng = np.random.default_rng(SEED)
    count = 4000
    parts = random_parts(rng, count * 8).reshape(count, 4, 2)
    wrong = 0
    for shift in range(4):
        for inverse in (False, True):
            outputs, _ = fixed.vfft4(parts[:, 0], parts[:, 1], parts[:, 2], parts[:, 3],
                                     shift, inverse)
            for index in range(0, count, 8):
                x = [tuple(int(v) for v in parts[index, l]) for l in range(4)]
                expected = literal_vfft4(x, shift, inverse)
                seen = [tuple(int(v) for v in outputs[m][index]) for m in range(4)]
                wrong += seen != expected
    products, _ = fixed.vcmulr(parts[:, 0], parts[:, 1])
    for index in range(count):
        a = tuple(int(v) for v in parts[index, 0])
        b = tuple(int(v) for v in parts[index, 1])
        wrong += tuple(int(v) for v in products[index]) != literal_vcmulr(a, b)
    ties = [int(fixed.rnd(value, 1)) for value in (-3, -1, 1, 3)]
    print(f"operations: {4 * 2 * count // 8} butterflies and {count} products against the "
          f"literal forms, {wrong} differences; rnd(-3, -1, 1, 3; 1) = {ties}")
    if wrong:
        failures.append("the vector model differs from the literal operations")
    if ties != [-1, 0, 1, 2]:
        failures.append(f"ties do not round towards plus infinity: {ties}")


def check_worked_examples(failures):
    """The two examples of the VFFT4 definition."""
    x = [(100, 200), (10, 20), (30, 40), (1, 2)]
    outputs, flags = fixed.vfft4(*[np.array([value]) for value in x], 1, False)
    seen = [tuple(int(v) for v in outputs[m][0]) for m in range(4)]
    expected = [(71, 131), (44, 76), (60, 109), (26, 85)]
    if seen != expected:
        failures.append(f"worked example: outputs at s = 1 are {seen}, not {expected}")

    f1 = [np.array([value]) for value in gen_cases.F1_INPUTS]
    at_two, flags_two = fixed.vfft4(*f1, 2, False)
    at_one, flags_one = fixed.vfft4(*f1, 1, False)
    y1_two = tuple(int(v) for v in at_two[1][0])
    y1_one = tuple(int(v) for v in at_one[1][0])
    saturating = [bool(flag.any()) for flag in flags_one]
    print(f"worked examples: {seen}; F1 y1 at s = 2 {y1_two}, at s = 1 {y1_one}, "
          f"saturating outputs at s = 1 {saturating}")
    if y1_two != (32767, 32767) or any(flag.any() for flag in flags_two):
        failures.append(f"F1 at s = 2: y1 {y1_two} or a saturation")
    if y1_one != (32767, 32767) or saturating != [False, True, False, False]:
        failures.append(f"F1 at s = 1: y1 {y1_one}, saturating outputs {saturating}")


# -----------------------------------------------------------------------------
# Tables and order
# -----------------------------------------------------------------------------
def check_tables(failures):
    forward = fixed.twiddle_table(False)
    inverse = fixed.twiddle_table(True)
    conjugate = np.stack((forward[..., 0], np.clip(-forward[..., 1], -32768, 32767)), axis=-1)
    clipped = int(np.sum(np.any(conjugate != inverse, axis=-1)))
    offsets = {name: base % 64 for name, base in (("data", fixed.DATA_BASE),
                                                   ("forward", fixed.FORWARD_TABLE),
                                                   ("inverse", fixed.INVERSE_TABLE))}
    print(f"tables: inverse differs from the conjugated forward table in {clipped} elements; "
          f"bank offsets {offsets}; twiddle error at most "
          f"{fft_float.twiddle_error() * fixed.Q15:.3f} LSB of Q15")
    if clipped:
        failures.append("the inverse table is not the conjugated forward table")
    if len(set(offsets.values())) != 3:
        failures.append(f"the data and the tables share a bank offset: {offsets}")
    if fixed.FORWARD_TABLE + 16 * fixed.TABLE_VECTORS > fixed.INVERSE_TABLE or \
            fixed.INVERSE_TABLE + 16 * fixed.TABLE_VECTORS > fixed.INDEX_TABLE or \
            fixed.INDEX_TABLE + 2 * fixed.SIZE > fixed.AREA_END:
        failures.append("the DTCM areas overlap")


def check_order(failures):
    """Each bin's tone must peak at the position the index table gives."""
    table = fixed.index_table()
    wrong = 0
    for bin_index in range(fixed.SIZE):
        output, _ = fixed.transform(gen_cases.tone(bin_index, 16000), False)
        wrong += int(np.argmax(np.hypot(output[:, 0], output[:, 1]))) != table[bin_index]
    print(f"order: {fixed.SIZE - wrong} of {fixed.SIZE} tones peak at their index table entry")
    if wrong or sorted(table) != list(range(fixed.SIZE)):
        failures.append(f"the index table is wrong for {wrong} bins")


# -----------------------------------------------------------------------------
# Error bound
# -----------------------------------------------------------------------------
def check_bound(failures):
    bound, moduli = fft_float.derived_bound()
    trip = fft_float.round_trip_bound(bound)
    print(f"bound: derived {bound:.3f} LSB (tests {fft_float.ERROR_BOUND}), round trip "
          f"{trip:.3f} LSB (tests {fft_float.ROUND_TRIP_BOUND}), largest modulus after each "
          f"stage {', '.join(f'{value:.1f}' for value in moduli)}")
    if bound > fft_float.ERROR_BOUND or trip > fft_float.ROUND_TRIP_BOUND:
        failures.append("a test bound is below the derived bound")
    if max(moduli) >= 32767:
        failures.append("the derived modulus reaches the 16-bit range")

    rng = np.random.default_rng(SEED + 1)
    worst = {False: 0.0, True: 0.0}
    trip_worst = 0.0
    sticky = 0
    for index in range(RANDOM_TRANSFORMS):
        samples = gen_cases.full_scale(rng) if index % 3 == 0 else gen_cases.uniform(rng)
        for inverse in (False, True):
            output, flags = fixed.transform(samples, inverse)
            sticky |= flags
            worst[inverse] = max(worst[inverse], float(fft_float.error(output, samples,
                                                                       inverse).max()))
            if inverse:
                continue
            back, flags = fixed.transform(fixed.natural_order(output), True)
            sticky |= flags
            ordered = fixed.natural_order(back)
            expected = samples / (1 << (2 * fixed.TOTAL_SHIFT - 7))
            trip_worst = max(trip_worst, float(np.max(np.hypot(*(ordered - expected).T))))
    print(f"random: {RANDOM_TRANSFORMS} inputs, largest error forward {worst[False]:.3f}, "
          f"inverse {worst[True]:.3f}, round trip {trip_worst:.3f} LSB, STICKY {sticky}")
    if max(worst.values()) > fft_float.ERROR_BOUND or trip_worst > fft_float.ROUND_TRIP_BOUND:
        failures.append("the model exceeds its error bound")
    if sticky:
        failures.append(f"the model sets STICKY {sticky} on random input")


def check_cases(failures):
    files = gen_cases.outputs()
    stale = case_check.check_committed(failures, files, gen_cases.OUTPUT)
    print(f"cases: {len(files) - len(stale)} of {len(files)} committed files match the generator")
    for name in gen_cases.SEEDS:
        for direction, samples, bin_index, output, sticky in gen_cases.run(name):
            errors = fft_float.error(output, samples, direction == "inverse")
            if errors.max() > fft_float.ERROR_BOUND or sticky:
                failures.append(f"case {name}, {direction}: error {errors.max():.3f}, "
                                f"STICKY {sticky}")
            if bin_index >= 0:
                magnitude = np.hypot(output[:, 0], output[:, 1])
                if int(np.argmax(magnitude)) != fixed.index_table()[bin_index]:
                    failures.append(f"case {name}: the tone misses bin {bin_index}")


def check_package(failures):
    """The kernel bench's copy of the layout and bounds."""
    try:
        text = KERNEL_PACKAGE.read_text()
    except OSError as error:
        failures.append(f"cannot read the kernel package: {error}")
        return
    expected = {"DATA_BASE": fixed.DATA_BASE, "FORWARD_TABLE": fixed.FORWARD_TABLE,
                "INVERSE_TABLE": fixed.INVERSE_TABLE, "INDEX_TABLE": fixed.INDEX_TABLE,
                "TIME_BASE": fixed.TIME_BASE, "AREA_END": fixed.AREA_END}
    wrong = []
    for name, value in expected.items():
        found = re.search(rf"\b{name}\s*=\s*32'h([0-9A-Fa-f_]+);", text)
        if not found or int(found.group(1).replace("_", ""), 16) != value:
            wrong.append(name)
    for name in ("ERROR_BOUND", "ROUND_TRIP_BOUND"):
        found = re.search(rf"\b{name}\s*=\s*([0-9.]+);", text)
        if not found or float(found.group(1)) != getattr(fft_float, name):
            wrong.append(name)
    print(f"kernel package: {len(expected) + 2 - len(wrong)} of {len(expected) + 2} "
          f"constants match the model")
    if wrong:
        failures.append(f"kernel package constants differ from the model: {', '.join(wrong)}")


def main():
    start = time.monotonic()
    failures = []
    check_operations(failures)
    check_worked_examples(failures)
    check_tables(failures)
    check_order(failures)
    check_bound(failures)
    check_cases(failures)
    check_package(failures)
    return case_check.verdict(failures, "FFT model", start)


if __name__ == "__main__":
    sys.exit(main())
