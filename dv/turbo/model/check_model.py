#!/usr/bin/env python3
# =============================================================================
# check_model.py : self-checks of the turbo models, cases and kernel
# =============================================================================
"""Checks the fixed-point turbo model against a literal reading of the ISA
operations, the QPP tables, the committed kernel cases and the loss bound."""

import argparse
import sys
import time
from pathlib import Path

import numpy as np

import gen_cases
import kernel
import kernel_sim
import qpp
import turbo_fixed as fixed
import turbo_float

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
import case_check  # noqa: E402

SEED = 5


# -----------------------------------------------------------------------------
# Literal operations
# -----------------------------------------------------------------------------
# One state at a time with Python integers, straight from the trellis
# equations, as an independent reading of VACSF, VACSB and VEXT.
def clamp(value):
    return max(-32768, min(32767, value))


def literal_step(state, bit):
    s1, s2, s3 = (state >> 2) & 1, (state >> 1) & 1, state & 1
    feedback = bit ^ s2 ^ s3
    return 4 * feedback + 2 * s1 + s2, feedback ^ s1 ^ s3


def literal_vacsf(alpha, lsa, lp):
    best = [None] * 8
    for state in range(8):
        for bit in (0, 1):
            target, parity = literal_step(state, bit)
            metric = alpha[state] + bit * lsa + parity * lp
            if best[target] is None or metric > best[target]:
                best[target] = metric
    return [clamp(value - best[0]) for value in best]


def literal_vacsb(beta, lsa, lp):
    best = []
    for state in range(8):
        metrics = []
        for bit in (0, 1):
            target, parity = literal_step(state, bit)
            metrics.append(beta[target] + bit * lsa + parity * lp)
        best.append(max(metrics))
    return [clamp(value - best[0]) for value in best]


def literal_vext(alpha, beta, lp):
    best = {0: None, 1: None}
    for state in range(8):
        for bit in (0, 1):
            target, parity = literal_step(state, bit)
            metric = alpha[state] + parity * lp + beta[target]
            if best[bit] is None or metric > best[bit]:
                best[bit] = metric
    return clamp(best[1] - best[0])


def random_operands(rng, count):
    extremes = np.array([-32768, -32767, -1, 0, 1, 32766, 32767])
    values = rng.integers(-32768, 32768, size=(count, 19))
    pick = rng.random((count, 19)) < 0.3
    values[pick] = rng.choice(extremes, size=int(pick.sum()))
    small = rng.random(count) < 0.5
    values[small] //= 256
    return values


def check_operations(failures):
    rng = np.random.default_rng(SEED)
    operands = random_operands(rng, 3000)
    alpha, beta = operands[:, 0:8], operands[:, 8:16]
    lsa, lp, apriori = operands[:, 16], operands[:, 17], operands[:, 18]
    forward = fixed.vacsf(alpha, lsa, lp)
    backward = fixed.vacsb(beta, lsa, lp)
    extrinsic = fixed.vext(alpha, beta, lp)
    packed = fixed.addpk(lsa, apriori)
    wrong = 0
    for index in range(len(operands)):
        a, b = list(map(int, alpha[index])), list(map(int, beta[index]))
        s, p = int(lsa[index]), int(lp[index])
        wrong += list(forward[index]) != literal_vacsf(a, s, p)
        wrong += list(backward[index]) != literal_vacsb(b, s, p)
        wrong += int(extrinsic[index]) != literal_vext(a, b, p)
        wrong += int(packed[index]) != clamp(s + int(apriori[index]))
    print(f"operations: {len(operands)} random operand sets, {wrong} differences")
    if wrong:
        failures.append("the vector model differs from the literal operations")


# -----------------------------------------------------------------------------
# Interleaver, trellis and windows
# -----------------------------------------------------------------------------
def check_interleaver(failures):
    fixed.check_trellis()
    for size in qpp.COEFFICIENTS:
        qpp.check(size)
        for table, (f1, f2) in ((qpp.interleaver(size), qpp.COEFFICIENTS[size][0]),
                                (qpp.deinterleaver(size), qpp.COEFFICIENTS[size][1])):
            addresses = qpp.gather_addresses(size, f1, f2, kernel.APRIORI_BASE)
            if not np.array_equal(addresses, kernel.APRIORI_BASE + 2 * table):
                failures.append(f"K={size}: ADDM and CIRC do not walk the QPP ({f1}, {f2})")
    print(f"interleaver: QPP tables of K {sorted(qpp.COEFFICIENTS)} are permutations and "
          f"inverse, and the ADDM walk matches")


def check_windows(failures):
    """With exact start metrics the windowed backward recursion must equal the
    whole-frame one."""
    rng = np.random.default_rng(SEED)
    size, window = 1024, fixed.WINDOW
    systematic = rng.integers(-300, 300, size=(4, size))
    parity = rng.integers(-300, 300, size=(4, size))
    apriori = rng.integers(-2000, 2000, size=(4, size))
    tail = fixed.start_metrics(4)
    whole, lsa, _ = fixed.half_iteration(systematic, parity, apriori,
                                         fixed.initial_boundary(tail, size, size), window=size)
    boundary = np.zeros((4, size // window, fixed.STATES), dtype=np.int64)
    beta = tail
    for step in reversed(range(size)):
        if (step + 1) % window == 0:
            boundary[:, (step + 1) // window - 1] = beta
        beta = fixed.vacsb(beta, lsa[:, step], parity[:, step])
    windowed, _, _ = fixed.half_iteration(systematic, parity, apriori, boundary, window=window)
    same = np.array_equal(whole, windowed)
    print(f"windows: exact start metrics give the whole-frame extrinsic: {same}")
    if not same:
        failures.append("windowed recursion with exact start metrics differs")


# -----------------------------------------------------------------------------
# Kernel cases
# -----------------------------------------------------------------------------
def check_cases(failures):
    case_check.check_committed(failures, gen_cases.outputs(), gen_cases.OUTPUT)
    for name, case in (("nominal", gen_cases.nominal_case()),
                       ("saturated", gen_cases.saturated_case())):
        _, bundles, image, words = gen_cases.build(case)
        wrong, machine = gen_cases.check_on_executor(bundles, image, words)
        print(f"kernel {name}: {len(words) - len(wrong)} of {len(words)} words match on the "
              f"bundle executor, {machine.cycle} estimated cycles, "
              f"{machine.bank_conflicts} bank conflicts")
        if wrong:
            failures.append(f"kernel {name}: executor differs at {len(wrong)} words")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--no-loss", action="store_true", help="skip the reduced FER run")
    args = parser.parse_args()
    start = time.monotonic()
    failures = []
    check_operations(failures)
    check_interleaver(failures)
    check_windows(failures)
    check_cases(failures)
    if args.no_loss:
        print("loss: reduced FER run skipped by --no-loss")
    else:
        failures += turbo_float.reduced_run()
    return case_check.verdict(failures, "turbo model", start)


if __name__ == "__main__":
    sys.exit(main())
