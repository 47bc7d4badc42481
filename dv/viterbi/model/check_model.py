#!/usr/bin/env python3
# =============================================================================
# check_model.py : self-checks of the Viterbi model and cases
# =============================================================================
"""Checks the fixed-point Viterbi model against the worked step of VVACS, the
CRC and code definitions, the committed kernel cases and the decoding of the
clean blocks."""

import sys
import time
from pathlib import Path

import numpy as np

import gen_cases
import viterbi_fixed as fixed

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
import case_check  # noqa: E402

STATE_MASKS = (0x36, 0x27, 0x2B)
SPREAD_BOUND = 4608


# -----------------------------------------------------------------------------
# Code and CRC
# -----------------------------------------------------------------------------
def check_code(failures):
    if fixed.MASKS != STATE_MASKS:
        failures.append(f"state masks {[hex(m) for m in fixed.MASKS]} are not 0x36, 0x27, 0x2B")
    rng = np.random.default_rng(7)
    asymmetric = 0
    for _ in range(200):
        bm = fixed.branch_metrics(rng.integers(-128, 128, size=3))
        low = bm[:32]
        high = bm[32:]
        asymmetric += not (np.array_equal(low[:, 1], -low[:, 0])
                           and np.array_equal(high[:, 0], -low[:, 0])
                           and np.array_equal(high[:, 1], low[:, 0]))
    if asymmetric:
        failures.append(f"branch metrics break the symmetry of the code in {asymmetric} draws")

    # Shift-register encoder against the convolution of the block
    bits = rng.integers(0, 2, size=40)
    state = sum(int(bits[-1 - b]) << b for b in range(fixed.MEMORY))
    coded = []
    for bit in bits:
        coded.append(fixed.CODE_BITS[state, bit])
        state = ((state << 1) | int(bit)) & (fixed.STATES - 1)
    same = np.array_equal(np.array(coded), fixed.encode(bits))
    if not same:
        failures.append("the trellis code bits differ from the tail-biting encoder")

    # CRC of the ASCII digits 1 to 9, most significant bit of each byte first
    message = [(byte >> (7 - b)) & 1 for byte in b"123456789" for b in range(8)]
    value = int("".join(map(str, fixed.crc16(message))), 2)
    if value != 0x31C3:
        failures.append(f"CRC of '123456789' is {value:04x}, not 31c3")
    print(f"code: masks {', '.join(hex(m) for m in fixed.MASKS)}, trellis matches the "
          f"encoder: {same}, CRC check value {value:04x}")


# -----------------------------------------------------------------------------
# Worked step of VVACS
# -----------------------------------------------------------------------------
def check_worked_step(failures):
    word = 0x0007EC32
    soft = fixed.word_soft(word)
    bm = fixed.branch_metrics(soft)
    got = []
    for lower_metric, upper_metric, expected in ((1000, 990, ((1023, 0), (1013, 1))),
                                                 (32760, 32740, ((-32753, 0), None))):
        lower = np.zeros(8, dtype=np.int64)
        upper = np.zeros(8, dtype=np.int64)
        lower[2] = lower_metric
        upper[2] = upper_metric
        metrics, decisions = fixed.vvacs(lower, upper, word, 1)
        for t, entry in zip((4, 5), expected):
            if entry is None:
                continue
            seen = (int(metrics[t]), (decisions >> t) & 1)
            got.append(seen)
            if seen != entry:
                failures.append(f"worked step, old metrics {lower_metric} and {upper_metric}, "
                                f"t = {t}: metric and decision {seen}, expected {entry}")
    if list(soft) != [50, -20, 7] or bm[10, 0] != 23:
        failures.append(f"worked step: soft bits {list(soft)} and bm(10, 0) = {bm[10, 0]}")
    print(f"worked step: bm(10, 0) = {bm[10, 0]}, (metric, decision) of states 20, 21 and "
          f"the wrapped 20: {got}")


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------
def check_cases(failures):
    files = gen_cases.outputs()
    stale = case_check.check_committed(failures, files, gen_cases.OUTPUT)
    print(f"cases: {len(files) - len(stale)} of {len(files)} committed files match the generator")

    widest = 0
    for name in gen_cases.SEEDS:
        for index, block in enumerate(gen_cases.blocks(name)):
            trace = []
            decoded, _, _ = fixed.decode(block["words"], block["passes"], trace=trace)
            for metrics, truth in trace:
                widest = max(widest, int(truth.max() - truth.min()))
                if not np.array_equal(metrics, fixed.wrap16(truth)):
                    failures.append(f"{name} block {index}: a metric is not the true metric "
                                    "modulo 2^16")
                    break
            if not block["clean"]:
                continue
            ok = fixed.crc_passes(decoded) and np.array_equal(decoded, block["bits"])
            signed, _, _ = fixed.decode(block["words"], block["passes"],
                                        chooser=fixed.best_state_signed)
            print(f"clean block {index}: K {len(decoded)}, {block['passes']} passes, CRC and "
                  f"bits correct: {ok}; with a signed compare of the raw metrics, "
                  f"{int(np.sum(signed != block['bits']))} wrong bits")
            if not ok:
                failures.append(f"clean block {index} does not decode to its sent bits")
    print(f"spread: widest true metric spread {widest}, bound {SPREAD_BOUND}")
    if widest > SPREAD_BOUND:
        failures.append(f"metric spread {widest} exceeds {SPREAD_BOUND}")


def check_signed_fails(failures):
    """At least one clean block must fail with a signed compare of the raw
    metrics, or the clean set could not catch that error."""
    caught = 0
    for block in gen_cases.blocks("clean"):
        decoded, _, _ = fixed.decode(block["words"], block["passes"],
                                     chooser=fixed.best_state_signed)
        caught += not fixed.crc_passes(decoded)
    print(f"signed compare: {caught} clean blocks fail their CRC")
    if caught == 0:
        failures.append("no clean block fails with a signed compare of the raw metrics")


def main():
    start = time.monotonic()
    failures = []
    check_code(failures)
    check_worked_step(failures)
    check_cases(failures)
    check_signed_fails(failures)
    return case_check.verdict(failures, "Viterbi model", start)


if __name__ == "__main__":
    sys.exit(main())
