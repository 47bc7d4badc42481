#!/usr/bin/env python3
# =============================================================================
# check_decode.py : checks of the whole-decode model, engines and kernel
# =============================================================================
"""Checks the interleaver table, the QPP engine start values, the whole
fixed-point decode, the committed decode cases and the decode kernel on the
bundle executor."""

import re
import sys
import time
from pathlib import Path

import numpy as np

import decode_kernel
import gen_decode_cases
import qpp
import turbo_decode
import turbo_fixed as fixed
import turbo_float

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
import case_check  # noqa: E402

SEED = 1008
EXECUTOR_SIZES = (40, 1008, 1024, 6144)
TARGET_CYCLES_PER_BIT = 2.5


# -----------------------------------------------------------------------------
# Interleaver and engines
# -----------------------------------------------------------------------------
def check_interleaver(failures):
    for size, ((f1, f2), _) in sorted(qpp.COEFFICIENTS.items()):
        qpp.check(size)
        if not qpp.residues_distinct(size, f1, f2):
            failures.append(f"K={size}: eight consecutive indices share a residue mod 8")
    print(f"interleaver: every eight consecutive indices of K {sorted(qpp.COEFFICIENTS)} "
          f"fall on eight residues mod 8")


def check_engines(failures):
    """An engine set from the start values walks the QPP eight steps an
    access, up and down, over the whole block and across its end."""
    walks = 0
    for size, ((f1, f2), _) in sorted(qpp.COEFFICIENTS.items()):
        table = qpp.permutation(size, f1, f2)
        for descending in (False, True):
            for first in (0, size - 8, 8 * (size // 16)):
                lanes, steps, step = qpp.qpp_start(size, f1, f2, first, descending)
                for access in range(size // 8 + 2):
                    index = first + (-8 if descending else 8) * access + np.arange(8)
                    if not np.array_equal(lanes, table[index % size]):
                        failures.append(f"K={size}: engine off the QPP at access {access}")
                        break
                    lanes, steps = qpp.engine_step(size, step, lanes, steps)
                walks += 1
            lanes, steps, step = qpp.stride_start(size, size - 8, descending=True)
            for access in range(size // 8):
                if not np.array_equal(lanes, size - 8 - 8 * access + np.arange(8)):
                    failures.append(f"K={size}: stride engine off at access {access}")
                    break
                lanes, steps = qpp.engine_step(size, step, lanes, steps)
    print(f"engines: {walks} QPP walks and the stride walks follow the tables")


# -----------------------------------------------------------------------------
# Decoder
# -----------------------------------------------------------------------------
def check_against_frame_model(failures):
    """At K = 1,024 the element-slot decode equals the frame decoder of the
    half-iteration kernel, which gathers through the deinterleaver."""
    rng = np.random.default_rng(SEED)
    bits = rng.integers(0, 2, size=(1, 1024))
    frames = turbo_float.quantize(turbo_float.channel_llrs(turbo_float.encode(bits), 1.0, rng))
    reference = fixed.decode(frames)[0]
    block = turbo_decode.Block(frames.systematic[0], frames.parity1[0], frames.parity2[0],
                               frames.tail_systematic[0], frames.tail_parity[0])
    same = np.array_equal(turbo_decode.decode(block)["bits"], reference)
    print(f"decoder: the slot-form decode equals the frame decoder at K = 1024: {same}")
    if not same:
        failures.append("the slot-form decode differs from the frame decoder")


def check_clean_blocks(failures):
    for size in gen_decode_cases.SIZES:
        bits, _, result = gen_decode_cases.decoded(size, "clean")
        errors = int(np.sum(result["bits"] != bits))
        print(f"clean block K = {size}: {errors} bit errors after 8 half-iterations")
        if errors:
            failures.append(f"K={size}: the clean block decodes with {errors} bit errors")


def check_layout(failures):
    """The areas of the largest block fit the DTCM and meet neither each other
    nor the host load area of the tests."""
    program = gen_decode_cases.kernel(decode_kernel.MAX_SIZE)
    areas = program.regions() + [("host load", decode_kernel.LOAD_BASE,
                                  decode_kernel.LOAD_BASE + 512)]
    top = max(end for _, _, end in areas)
    print(f"layout: K = {decode_kernel.MAX_SIZE} ends at {top:#07x}, "
          f"{decode_kernel.DTCM_BYTES - top} bytes of the DTCM free")
    if top > decode_kernel.DTCM_BYTES:
        failures.append("the decode layout does not fit the DTCM of build M")
    for position, (name, first, end) in enumerate(areas):
        for other, other_first, other_end in areas[position + 1:]:
            if first < other_end and other_first < end:
                failures.append(f"the {name} area meets the {other} area")

    # The testbench repeats three addresses of the layout
    bench = (gen_decode_cases.REPO / "dv" / "tb" / "kernels" / "cas_turbo_decode_pkg.sv").read_text()
    for name, value in (("TIME_BASE", decode_kernel.TIME_BASE), ("BITS_BASE", decode_kernel.BITS_BASE),
                        ("DECODE_LOAD_BASE", decode_kernel.LOAD_BASE)):
        match = re.search(rf"{name}\s*=\s*32'h([0-9A-Fa-f_]+);", bench)
        if not match or int(match.group(1).replace("_", ""), 16) != value:
            failures.append(f"the testbench's {name} differs from the kernel layout")


# -----------------------------------------------------------------------------
# Kernel
# -----------------------------------------------------------------------------
def check_kernel(failures):
    case_check.check_committed(failures, gen_decode_cases.outputs(), gen_decode_cases.OUTPUT)
    for size in EXECUTOR_SIZES:
        wrong, machine, halves = gen_decode_cases.check_on_executor(size, "noisy")
        first = np.mean(halves[0::2]) / size
        second = np.mean(halves[1::2]) / size
        print(f"kernel K = {size}: {len(halves)} half-iterations, executor differs at "
              f"{len(wrong)} words, estimated {first:.3f} and {second:.3f} cycles a bit "
              f"(target {TARGET_CYCLES_PER_BIT}), {machine.bank_conflicts} bank conflicts")
        if wrong:
            failures.append(f"K={size}: the executor differs from the model at {len(wrong)} words")
        if len(halves) != turbo_decode.HALF_ITERATIONS:
            failures.append(f"K={size}: {len(halves)} half-iterations timed")


def main():
    start = time.monotonic()
    failures = []
    fixed.check_trellis()
    check_interleaver(failures)
    check_engines(failures)
    check_against_frame_model(failures)
    check_clean_blocks(failures)
    check_layout(failures)
    check_kernel(failures)
    return case_check.verdict(failures, "turbo decode model", start)


if __name__ == "__main__":
    sys.exit(main())
