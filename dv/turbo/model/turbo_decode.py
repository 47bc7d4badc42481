# =============================================================================
# turbo_decode.py : whole fixed-point turbo decode in element-slot form
# =============================================================================
"""Fixed-point turbo decode of one block as the decode kernel performs it:
both constituent decoders, eight half-iterations, the extrinsic values kept
in the element slots, and the decisions from the slots."""

import numpy as np

import qpp
import turbo_fixed as fixed

HALF_ITERATIONS = fixed.HALF_ITERATIONS
BOUNDARY_SCRATCH = 3


def window_steps(size):
    """Steps of a window: 32 where 32 divides K, else the largest multiple of
    8 below 32 that divides K."""
    for steps in (32, 24, 16, 8):
        if size % steps == 0:
            return steps
    raise ValueError(f"K = {size} is not a multiple of 8")


def coefficients(size):
    return qpp.COEFFICIENTS[size][0]


# -----------------------------------------------------------------------------
# Block
# -----------------------------------------------------------------------------
class Block:
    """Quantized channel LLRs of one block, positive for bit 1. The tail
    arrays hold encoder 1 in row 0 and encoder 2 in row 1."""

    def __init__(self, systematic, parity1, parity2, tail_systematic, tail_parity):
        self.systematic = np.asarray(systematic, dtype=np.int64)
        self.parity1 = np.asarray(parity1, dtype=np.int64)
        self.parity2 = np.asarray(parity2, dtype=np.int64)
        self.tail_systematic = np.asarray(tail_systematic, dtype=np.int64)
        self.tail_parity = np.asarray(tail_parity, dtype=np.int64)
        self.size = self.systematic.shape[0]

    def interleaved_systematic(self):
        return self.systematic[qpp.interleaver(self.size)]


# -----------------------------------------------------------------------------
# Decode
# -----------------------------------------------------------------------------
def decisions(systematic, extrinsic1, extrinsic2):
    """Decoded bits in natural order after a second half-iteration:
    sat16(Ls + extrinsic 1) + extrinsic 2 > 0, the sum taken exactly."""
    return (fixed.sat16(systematic + extrinsic1) + extrinsic2 > 0).astype(np.int64)


def decode(block, half_iterations=HALF_ITERATIONS):
    """Returns a dict with the extrinsic values of every half-iteration (in
    the step order of its decoder), the slot contents at the end (extrinsic 1
    at offset 6 and extrinsic 2 at offset 4, natural order), the boundary
    metrics of both decoders and the decoded bits."""
    size = block.size
    steps = window_steps(size)
    forward = qpp.interleaver(size)
    boundaries = []
    for decoder in (0, 1):
        tail = fixed.tail_metrics(block.tail_systematic[None, decoder],
                                  block.tail_parity[None, decoder])
        boundaries.append(fixed.initial_boundary(tail, size, steps))
    extrinsic1 = np.zeros(size, dtype=np.int64)
    extrinsic2 = np.zeros(size, dtype=np.int64)
    halves = []
    for half in range(half_iterations):
        decoder = half % 2
        if decoder == 0:
            systematic, parity, apriori = block.systematic, block.parity1, extrinsic2
        else:
            systematic = block.interleaved_systematic()
            parity, apriori = block.parity2, extrinsic1[forward]
        extrinsic, _, boundary = fixed.half_iteration(
            systematic[None], parity[None], apriori[None], boundaries[decoder], window=steps)
        boundaries[decoder] = boundary
        if decoder == 0:
            extrinsic1 = extrinsic[0].copy()
        else:
            extrinsic2 = np.empty(size, dtype=np.int64)
            extrinsic2[forward] = extrinsic[0]
        halves.append(extrinsic[0].copy())
    return {
        "window": steps,
        "halves": halves,
        "extrinsic1": extrinsic1,
        "extrinsic2": extrinsic2,
        "boundaries": [boundary[0] for boundary in boundaries],
        "tails": [boundary[0, -1].copy() for boundary in boundaries],
        "bits": decisions(block.systematic, extrinsic1, extrinsic2),
    }


# -----------------------------------------------------------------------------
# Blocks of the tests
# -----------------------------------------------------------------------------
def encode(bits):
    """Codeword of a block: systematic, two parities and both tails."""
    import turbo_float
    code = turbo_float.encode(np.asarray(bits, dtype=np.int64)[None])
    return {name: value[0] for name, value in code.items()}


def clean_block(bits, amplitude):
    """Noiseless LLRs of +amplitude for a 1 and -amplitude for a 0."""
    code = encode(bits)

    def llr(values):
        return np.where(values == 1, amplitude, -amplitude).astype(np.int64)

    return Block(llr(code["systematic"]), llr(code["parity1"]), llr(code["parity2"]),
                 llr(code["tail_systematic"]), llr(code["tail_parity"]))


def noisy_block(bits, ebn0_db, rng):
    import turbo_float
    code = turbo_float.encode(np.asarray(bits, dtype=np.int64)[None])
    frames = turbo_float.quantize(turbo_float.channel_llrs(code, ebn0_db, rng))
    return Block(frames.systematic[0], frames.parity1[0], frames.parity2[0],
                 frames.tail_systematic[0], frames.tail_parity[0])
