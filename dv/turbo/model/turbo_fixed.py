# =============================================================================
# turbo_fixed.py : fixed-point max-log-MAP decoder of the turbo kernel
# =============================================================================
"""Fixed-point max-log-MAP turbo decoder, bit-exact with ADDPK, VACSF, VACSB
and VEXT. Every function takes a leading batch axis of frames."""

import numpy as np

import qpp

# -----------------------------------------------------------------------------
# Constituent code
# -----------------------------------------------------------------------------
STATES = 8
WINDOW = 32
HALF_ITERATIONS = 8
TAIL_STEPS = 3

# Metric of the states that the recursion cannot be in at a terminated end
METRIC_FLOOR = -16384

INT16_MIN = -(1 << 15)
INT16_MAX = (1 << 15) - 1

# Trellis table of the constituent code: (next for u=0, p for u=0, next for
# u=1, p for u=1), by state S = 4 s1 + 2 s2 + s3
TRELLIS_TABLE = (
    (0, 0, 4, 1),
    (4, 0, 0, 1),
    (5, 1, 1, 0),
    (1, 1, 5, 0),
    (2, 1, 6, 0),
    (6, 1, 2, 0),
    (7, 0, 3, 1),
    (3, 0, 7, 1),
)


def transition(state, bit):
    """Next state and parity from the feedback and feedforward polynomials."""
    s1 = (state >> 2) & 1
    s2 = (state >> 1) & 1
    s3 = state & 1
    feedback = bit ^ s2 ^ s3
    parity = feedback ^ s1 ^ s3
    return 4 * feedback + 2 * s1 + s2, parity


NEXT = np.array([[transition(s, u)[0] for u in (0, 1)] for s in range(STATES)])
PARITY = np.array([[transition(s, u)[1] for u in (0, 1)] for s in range(STATES)])

# Branch class 2u + p indexes the metrics {0, Lp, Lsa, Lsa + Lp}
BRANCH_CLASS = np.array([[2 * u + PARITY[s, u] for u in (0, 1)] for s in range(STATES)])

# Predecessors (S, u) of each state n
PREV_STATE = np.zeros((STATES, 2), dtype=np.int64)
PREV_CLASS = np.zeros((STATES, 2), dtype=np.int64)
for _target in range(STATES):
    _pairs = [(s, u) for s in range(STATES) for u in (0, 1) if NEXT[s, u] == _target]
    assert len(_pairs) == 2
    for _slot, (_state, _bit) in enumerate(_pairs):
        PREV_STATE[_target, _slot] = _state
        PREV_CLASS[_target, _slot] = BRANCH_CLASS[_state, _bit]


def check_trellis():
    for state, row in enumerate(TRELLIS_TABLE):
        assert (NEXT[state, 0], PARITY[state, 0], NEXT[state, 1], PARITY[state, 1]) == row, \
            f"trellis row {state} differs from the ISA table"


# -----------------------------------------------------------------------------
# Operations of the ISA
# -----------------------------------------------------------------------------
def sat16(value):
    return np.clip(value, INT16_MIN, INT16_MAX)


def addpk(systematic, apriori):
    """ADDPK lower half: Lsa = sat16(Ls + La)."""
    return sat16(np.asarray(systematic, dtype=np.int64) + np.asarray(apriori, dtype=np.int64))


def branch_metrics(lsa, lp):
    lsa = np.asarray(lsa, dtype=np.int64)
    lp = np.asarray(lp, dtype=np.int64)
    return np.stack([np.zeros_like(lsa), lp, lsa, lsa + lp], axis=-1)


def vacsf(alpha, lsa, lp):
    """VACSF: alpha_k+1(n) = sat16(m(n) - m(0))."""
    metrics = branch_metrics(lsa, lp)
    candidates = (np.take(alpha, PREV_STATE, axis=-1)
                  + np.take(metrics, PREV_CLASS, axis=-1))
    best = candidates.max(axis=-1)
    return sat16(best - best[..., :1])


def vacsb(beta, lsa, lp):
    """VACSB: beta_k(S) = sat16(m(S) - m(0))."""
    metrics = branch_metrics(lsa, lp)
    candidates = (np.take(beta, NEXT, axis=-1)
                  + np.take(metrics, BRANCH_CLASS, axis=-1))
    best = candidates.max(axis=-1)
    return sat16(best - best[..., :1])


def vext(alpha, beta, lp):
    """VEXT: sat16(M(1) - M(0)) with parity-only branch metrics."""
    lp = np.asarray(lp, dtype=np.int64)[..., None, None]
    candidates = alpha[..., :, None] + PARITY * lp + np.take(beta, NEXT, axis=-1)
    best = candidates.max(axis=-2)
    return sat16(best[..., 1] - best[..., 0])


def start_metrics(batch):
    """Metrics of a trellis end known to be in state 0."""
    metrics = np.full((batch, STATES), METRIC_FLOOR, dtype=np.int64)
    metrics[:, 0] = 0
    return metrics


# -----------------------------------------------------------------------------
# Half-iteration as the kernel runs it
# -----------------------------------------------------------------------------
# The forward recursion runs over the whole frame from state 0. The backward
# recursion of window w starts from boundary[w], the metric vector of step
# (w + 1) W. The last entry holds the terminated-trellis metrics from the tail
# and never changes. The others start at zero (equiprobable) and take the
# backward metric at the window start of the previous run of the same
# constituent decoder.
def tail_metrics(tail_systematic, tail_parity):
    """Backward metrics at step K from the three tail steps (no a-priori)."""
    batch = tail_systematic.shape[0]
    beta = start_metrics(batch)
    for step in reversed(range(TAIL_STEPS)):
        beta = vacsb(beta, tail_systematic[:, step], tail_parity[:, step])
    return beta


def initial_boundary(tail_beta, size, window=WINDOW):
    windows = size // window
    boundary = np.zeros((tail_beta.shape[0], windows, STATES), dtype=np.int64)
    boundary[:, -1] = tail_beta
    return boundary


def half_iteration(systematic, parity, apriori, boundary, window=WINDOW):
    """Returns (extrinsic, Lsa, next boundary) of one constituent decoder."""
    batch, size = systematic.shape
    windows = size // window
    assert windows * window == size
    lsa = addpk(systematic, apriori)
    lp = np.asarray(parity, dtype=np.int64)

    alpha = np.empty((batch, size, STATES), dtype=np.int64)
    alpha[:, 0] = start_metrics(batch)
    for step in range(size - 1):
        alpha[:, step + 1] = vacsf(alpha[:, step], lsa[:, step], lp[:, step])

    extrinsic = np.empty((batch, size), dtype=np.int64)
    next_boundary = boundary.copy()
    for index in range(windows):
        beta = boundary[:, index]
        for step in reversed(range(index * window, (index + 1) * window)):
            extrinsic[:, step] = vext(alpha[:, step], beta, lp[:, step])
            beta = vacsb(beta, lsa[:, step], lp[:, step])
        if index > 0:
            next_boundary[:, index - 1] = beta
    return extrinsic, lsa, next_boundary


# -----------------------------------------------------------------------------
# Turbo decoder
# -----------------------------------------------------------------------------
class Frames:
    """Quantized channel LLRs of a batch of frames, positive for bit 1."""

    def __init__(self, systematic, parity1, parity2, tail_systematic, tail_parity):
        self.systematic = systematic
        self.parity1 = parity1
        self.parity2 = parity2
        # Tail values of encoder 1 in row 0 and of encoder 2 in row 1
        self.tail_systematic = tail_systematic
        self.tail_parity = tail_parity


def decoder_inputs(frames, decoder):
    """Systematic and parity LLRs in the order of one constituent decoder."""
    size = frames.systematic.shape[1]
    if decoder == 0:
        return frames.systematic, frames.parity1
    return frames.systematic[:, qpp.interleaver(size)], frames.parity2


def decode(frames, half_iterations=HALF_ITERATIONS, trace=None):
    """Decoded bits of each frame. trace, when a list, receives the inputs and
    outputs of every half-iteration."""
    batch, size = frames.systematic.shape
    forward = qpp.interleaver(size)
    inverse = qpp.deinterleaver(size)
    boundaries = [
        initial_boundary(tail_metrics(frames.tail_systematic[:, decoder],
                                      frames.tail_parity[:, decoder]), size)
        for decoder in (0, 1)
    ]
    extrinsic = np.zeros((batch, size), dtype=np.int64)
    total = None
    for half in range(half_iterations):
        decoder = half % 2
        systematic, parity = decoder_inputs(frames, decoder)
        # Gather of the other decoder's extrinsic, as the kernel's LH does it
        source = extrinsic
        apriori = extrinsic[:, inverse if decoder == 0 else forward]
        extrinsic, lsa, next_boundary = half_iteration(systematic, parity, apriori,
                                                       boundaries[decoder])
        if trace is not None:
            trace.append({
                "half": half,
                "decoder": decoder,
                "systematic": systematic,
                "parity": parity,
                "apriori_source": source,
                "boundary": boundaries[decoder],
                "extrinsic": extrinsic,
                "next_boundary": next_boundary,
            })
        boundaries[decoder] = next_boundary
        total = lsa + extrinsic
    bits = np.empty((batch, size), dtype=np.int64)
    if half_iterations % 2 == 0:
        bits[:, forward] = total > 0
    else:
        bits[:] = total > 0
    return bits

