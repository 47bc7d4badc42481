#!/usr/bin/env python3
# =============================================================================
# turbo_float.py : floating-point turbo decoder and loss measurement
# =============================================================================
"""Floating-point max-log-MAP turbo decoder and the frame error rate loss of
the fixed-point model against it (rate 1/3, BPSK over AWGN)."""

import argparse
import math
import multiprocessing
import sys
import time

import numpy as np

import qpp
import turbo_fixed as fixed

# -----------------------------------------------------------------------------
# Link parameters
# -----------------------------------------------------------------------------
FRAME_BITS = 1024
TAIL_BITS = 4 * fixed.TAIL_STEPS
LLR_SCALE = 8          # quantized LSBs per natural LLR unit
LLR_LIMIT = 127        # channel LLRs saturate to 8 bits
TARGET_FER = 0.01
LOSS_LIMIT_DB = 0.3

# Eb/N0 in dB below the floating-point crossing of the target frame error
# rate, placed from the full run (turbo_float.py --full)
REFERENCE_EBN0_DB = 1.30

REDUCED_FLOAT_FRAMES = 1500
REDUCED_FIXED_FRAMES = 3000
REDUCED_SEED = 20261220
BATCH = 500


def code_rate(size=FRAME_BITS):
    return size / (3 * size + TAIL_BITS)


# -----------------------------------------------------------------------------
# Encoder and channel
# -----------------------------------------------------------------------------
def encode_constituent(bits):
    """Parity, tail systematic and tail parity of one constituent encoder."""
    batch, size = bits.shape
    state = np.zeros(batch, dtype=np.int64)
    parity = np.empty((batch, size), dtype=np.int64)
    for step in range(size):
        parity[:, step] = fixed.PARITY[state, bits[:, step]]
        state = fixed.NEXT[state, bits[:, step]]
    tail_systematic = np.empty((batch, fixed.TAIL_STEPS), dtype=np.int64)
    tail_parity = np.empty((batch, fixed.TAIL_STEPS), dtype=np.int64)
    for step in range(fixed.TAIL_STEPS):
        # Input equal to the feedback drives the register to zero
        bit = ((state >> 1) ^ state) & 1
        tail_systematic[:, step] = bit
        tail_parity[:, step] = fixed.PARITY[state, bit]
        state = fixed.NEXT[state, bit]
    assert np.all(state == 0)
    return parity, tail_systematic, tail_parity


def encode(bits):
    size = bits.shape[1]
    parity1, tail_sys1, tail_par1 = encode_constituent(bits)
    parity2, tail_sys2, tail_par2 = encode_constituent(bits[:, qpp.interleaver(size)])
    return {
        "systematic": bits,
        "parity1": parity1,
        "parity2": parity2,
        "tail_systematic": np.stack([tail_sys1, tail_sys2], axis=1),
        "tail_parity": np.stack([tail_par1, tail_par2], axis=1),
    }


def channel_llrs(code, ebn0_db, rng):
    """Natural LLRs log(P(1)/P(0)) of BPSK (bit 0 sent as +1) over AWGN."""
    rate = code_rate(code["systematic"].shape[1])
    variance = 1.0 / (2.0 * rate * 10.0 ** (ebn0_db / 10.0))
    llrs = {}
    for name, bits in code.items():
        received = 1.0 - 2.0 * bits + math.sqrt(variance) * rng.standard_normal(bits.shape)
        llrs[name] = -2.0 * received / variance
    return llrs


def quantize(llrs):
    values = {name: np.clip(np.rint(value * LLR_SCALE), -LLR_LIMIT, LLR_LIMIT).astype(np.int64)
              for name, value in llrs.items()}
    return fixed.Frames(values["systematic"], values["parity1"], values["parity2"],
                        values["tail_systematic"], values["tail_parity"])


# -----------------------------------------------------------------------------
# Floating-point max-log-MAP
# -----------------------------------------------------------------------------
def branch_metrics(lsa, lp):
    return np.stack([np.zeros_like(lsa), lp, lsa, lsa + lp], axis=-1)


def float_recursions(systematic, parity, apriori, tail_systematic, tail_parity):
    """Extrinsic and Lsa of one constituent decoder over the whole frame."""
    batch, size = systematic.shape
    lsa = systematic + apriori
    start = np.full((batch, fixed.STATES), -1.0e9)
    start[:, 0] = 0.0

    def forward(alpha, step_lsa, step_lp):
        metrics = branch_metrics(step_lsa, step_lp)
        best = (alpha[:, fixed.PREV_STATE] + metrics[:, fixed.PREV_CLASS]).max(axis=-1)
        return best - best[:, :1]

    def backward(beta, step_lsa, step_lp):
        metrics = branch_metrics(step_lsa, step_lp)
        best = (beta[:, fixed.NEXT] + metrics[:, fixed.BRANCH_CLASS]).max(axis=-1)
        return best - best[:, :1]

    alpha = np.empty((batch, size, fixed.STATES))
    alpha[:, 0] = start
    for step in range(size - 1):
        alpha[:, step + 1] = forward(alpha[:, step], lsa[:, step], parity[:, step])
    beta = start
    for step in reversed(range(fixed.TAIL_STEPS)):
        beta = backward(beta, tail_systematic[:, step], tail_parity[:, step])
    extrinsic = np.empty((batch, size))
    for step in reversed(range(size)):
        candidates = (alpha[:, step, :, None] + fixed.PARITY * parity[:, step, None, None]
                      + beta[:, fixed.NEXT])
        best = candidates.max(axis=-2)
        extrinsic[:, step] = best[:, 1] - best[:, 0]
        beta = backward(beta, lsa[:, step], parity[:, step])
    return extrinsic, lsa


def float_decode(llrs, half_iterations=fixed.HALF_ITERATIONS):
    batch, size = llrs["systematic"].shape
    forward = qpp.interleaver(size)
    inverse = qpp.deinterleaver(size)
    extrinsic = np.zeros((batch, size))
    total = None
    for half in range(half_iterations):
        decoder = half % 2
        if decoder == 0:
            systematic, parity = llrs["systematic"], llrs["parity1"]
            apriori = extrinsic[:, inverse]
        else:
            systematic, parity = llrs["systematic"][:, forward], llrs["parity2"]
            apriori = extrinsic[:, forward]
        extrinsic, lsa = float_recursions(systematic, parity, apriori,
                                          llrs["tail_systematic"][:, decoder],
                                          llrs["tail_parity"][:, decoder])
        total = lsa + extrinsic
    bits = np.empty((batch, size), dtype=np.int64)
    if half_iterations % 2 == 0:
        bits[:, forward] = total > 0
    else:
        bits[:] = total > 0
    return bits


# -----------------------------------------------------------------------------
# Frame error rate
# -----------------------------------------------------------------------------
def frame_errors(ebn0_db, frames, seed, decoders):
    """Frame errors of each decoder on the same noisy frames."""
    rng = np.random.default_rng(seed)
    errors = {name: 0 for name in decoders}
    done = 0
    while done < frames:
        batch = min(BATCH, frames - done)
        bits = rng.integers(0, 2, size=(batch, FRAME_BITS))
        code = encode(bits)
        llrs = channel_llrs(code, ebn0_db, rng)
        if "float" in decoders:
            errors["float"] += int(np.any(float_decode(llrs) != bits, axis=1).sum())
        if "fixed" in decoders:
            errors["fixed"] += int(np.any(fixed.decode(quantize(llrs)) != bits, axis=1).sum())
        done += batch
    return errors


def binomial_cdf(count, trials, probability):
    if probability <= 0.0:
        return 1.0
    if probability >= 1.0:
        return 0.0 if count < trials else 1.0
    total = 0.0
    for value in range(count + 1):
        total += math.exp(math.lgamma(trials + 1) - math.lgamma(value + 1)
                          - math.lgamma(trials - value + 1) + value * math.log(probability)
                          + (trials - value) * math.log1p(-probability))
    return min(total, 1.0)


def upper_bound(count, trials, confidence):
    """One-sided Clopper-Pearson upper bound of a binomial rate."""
    low, high = 0.0, 1.0
    for _ in range(60):
        middle = (low + high) / 2
        if binomial_cdf(count, trials, middle) > 1.0 - confidence:
            low = middle
        else:
            high = middle
    return high


def lower_bound(count, trials, confidence):
    """One-sided Clopper-Pearson lower bound of a binomial rate."""
    if count == 0:
        return 0.0
    low, high = 0.0, 1.0
    for _ in range(60):
        middle = (low + high) / 2
        if 1.0 - binomial_cdf(count - 1, trials, middle) < 1.0 - confidence:
            low = middle
        else:
            high = middle
    return low


def crossing(points, target=TARGET_FER):
    """Eb/N0 where log FER crosses the target, by linear interpolation."""
    for (ebn0_low, fer_low), (ebn0_high, fer_high) in zip(points, points[1:]):
        if fer_low >= target > fer_high and fer_high > 0:
            slope = (math.log(fer_high) - math.log(fer_low)) / (ebn0_high - ebn0_low)
            return ebn0_low + (math.log(target) - math.log(fer_low)) / slope
    return None


# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
def reduced_run():
    """Bounds the loss at the target FER with two one-sided 95 % tests on
    fixed seeds. The floating-point FER at the reference point must be above
    the target and the fixed-point FER at the reference point plus the loss
    limit must be below it. FER falls with Eb/N0, so together they place the
    fixed-point crossing less than the loss limit after the floating-point
    one, with at least 90 % confidence."""
    start = time.monotonic()
    confidence = 0.95
    fixed_point = REFERENCE_EBN0_DB + LOSS_LIMIT_DB
    jobs = [(REFERENCE_EBN0_DB, REDUCED_FLOAT_FRAMES, REDUCED_SEED, ["float"]),
            (fixed_point, REDUCED_FIXED_FRAMES, REDUCED_SEED + 1, ["fixed"])]
    with multiprocessing.Pool(2) as pool:
        reference, shifted = pool.starmap(frame_errors, jobs)
    float_errors = reference["float"]
    fixed_errors = shifted["fixed"]
    float_lower = lower_bound(float_errors, REDUCED_FLOAT_FRAMES, confidence)
    fixed_upper = upper_bound(fixed_errors, REDUCED_FIXED_FRAMES, confidence)
    seconds = time.monotonic() - start
    print(f"float  at {REFERENCE_EBN0_DB:.2f} dB: {float_errors} errors in "
          f"{REDUCED_FLOAT_FRAMES} frames, FER lower bound {float_lower:.4f} at 95 %")
    print(f"fixed  at {fixed_point:.2f} dB: {fixed_errors} errors in {REDUCED_FIXED_FRAMES} "
          f"frames, FER upper bound {fixed_upper:.4f} at 95 %")
    print(f"reduced run took {seconds:.1f} s")
    failures = []
    if float_lower < TARGET_FER:
        failures.append(f"the floating-point FER at {REFERENCE_EBN0_DB} dB is not above "
                        f"{TARGET_FER} at 95 % confidence")
    if fixed_upper >= TARGET_FER:
        failures.append(f"the fixed-point FER at {fixed_point:.2f} dB is not below "
                        f"{TARGET_FER} at 95 % confidence")
    return failures


def full_run(points, frames, seed, processes):
    print(f"rate {code_rate():.4f}, K {FRAME_BITS}, window {fixed.WINDOW}, "
          f"{fixed.HALF_ITERATIONS} half-iterations, LLR scale {LLR_SCALE}, limit {LLR_LIMIT}")
    print(f"{'Eb/N0':>6}  {'frames':>6}  {'float':>6}  {'FER':>8}  {'fixed':>6}  {'FER':>8}")
    curves = {"float": [], "fixed": []}
    jobs = [(ebn0_db, frames, seed + offset, ["float", "fixed"])
            for offset, ebn0_db in enumerate(points)]
    with multiprocessing.Pool(processes) as pool:
        results = pool.starmap(frame_errors, jobs)
    for ebn0_db, errors in zip(points, results):
        for name in curves:
            curves[name].append((ebn0_db, errors[name] / frames))
        print(f"{ebn0_db:6.2f}  {frames:6d}  {errors['float']:6d}  "
              f"{errors['float'] / frames:8.5f}  {errors['fixed']:6d}  "
              f"{errors['fixed'] / frames:8.5f}", flush=True)
    float_cross = crossing(curves["float"])
    fixed_cross = crossing(curves["fixed"])
    if float_cross is None or fixed_cross is None:
        print("the sweep does not bracket FER 0.01 for both decoders")
        return ["no crossing of FER 0.01"]
    loss = fixed_cross - float_cross
    print(f"FER {TARGET_FER}: float {float_cross:.3f} dB, fixed {fixed_cross:.3f} dB, "
          f"loss {loss:.3f} dB")
    return [] if loss <= LOSS_LIMIT_DB else [f"loss {loss:.3f} dB exceeds {LOSS_LIMIT_DB} dB"]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--full", action="store_true", help="sweep both decoders")
    parser.add_argument("--frames", type=int, default=10000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=2, help="processes of the full sweep")
    parser.add_argument("--points", type=float, nargs="+",
                        default=[1.2, 1.3, 1.4, 1.5, 1.6, 1.7])
    args = parser.parse_args()
    failures = full_run(args.points, args.frames, args.seed, args.jobs) if args.full else reduced_run()
    for failure in failures:
        print(f"TEST FAILED: {failure}")
    if failures:
        return 1
    print("TEST PASSED: turbo loss")
    return 0


if __name__ == "__main__":
    sys.exit(main())
