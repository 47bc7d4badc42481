# =============================================================================
# viterbi_fixed.py : fixed-point tail-biting Viterbi decoder
# =============================================================================
"""Fixed-point wrap-around Viterbi decoder of the tail-biting code of rate 1/3
and constraint length 7, bit-exact with VVACS and the decode kernel, with the
encoder and the 16-bit CRC of the test blocks."""

import numpy as np

# -----------------------------------------------------------------------------
# Code
# -----------------------------------------------------------------------------
GENERATORS = (0o133, 0o171, 0o165)
CONSTRAINT = 7
MEMORY = CONSTRAINT - 1
STATES = 1 << MEMORY
GROUPS = 4
SOFT_MIN = -128
SOFT_MAX = 127

CRC_POLY = 0x1021
CRC_BITS = 16


def state_mask(generator):
    """Bit b of the mask is bit 5 - b of the generator."""
    return sum(((generator >> (MEMORY - 1 - b)) & 1) << b for b in range(MEMORY))


MASKS = tuple(state_mask(g) for g in GENERATORS)


def parity(value):
    return bin(value).count("1") & 1


# CODE_BITS[s, u, n] is code bit n of the transition from state s with input u
CODE_BITS = np.array([[[u ^ parity(s & mask) for mask in MASKS] for u in (0, 1)]
                      for s in range(STATES)], dtype=np.int64)
SIGNS = 2 * CODE_BITS - 1


def wrap16(value):
    return ((np.asarray(value, dtype=np.int64) + 32768) & 0xFFFF) - 32768


# -----------------------------------------------------------------------------
# Soft-bit words
# -----------------------------------------------------------------------------
def soft_word(soft, spare=0):
    """Scalar operand of one step: L_n in bits 8n+7:8n, spare in bits 31:24."""
    word = int(spare) & 0xFF
    for n in reversed(range(3)):
        word = (word << 8) | (int(soft[n]) & 0xFF)
    return word


def word_soft(word):
    return np.array([((word >> (8 * n)) & 0xFF) - ((word >> (8 * n)) & 0x80) * 2
                     for n in range(3)], dtype=np.int64)


def branch_metrics(soft):
    """bm[s, u] for all 64 states and both inputs."""
    return SIGNS @ np.asarray(soft, dtype=np.int64)


# -----------------------------------------------------------------------------
# VVACS
# -----------------------------------------------------------------------------
def vvacs(lower_old, upper_old, word, group):
    """New metrics of states 16r..16r+15 and the 16-bit decision word.
    lower_old holds states 8r..8r+7 and upper_old states 8r+32..8r+39."""
    bm = branch_metrics(word_soft(word))
    metrics = np.zeros(16, dtype=np.int64)
    decisions = 0
    for t in range(16):
        i, u = t >> 1, t & 1
        j = 8 * group + i
        lower = wrap16(int(lower_old[i]) + int(bm[j, u]))
        upper = wrap16(int(upper_old[i]) + int(bm[j + 32, u]))
        chosen = wrap16(upper - lower) > 0
        metrics[t] = upper if chosen else lower
        decisions |= int(chosen) << t
    return metrics, decisions


def step(metrics, word):
    """One trellis step as four VVACS in group order."""
    new = np.zeros(STATES, dtype=np.int64)
    decisions = []
    for group in range(GROUPS):
        base = 8 * group
        part, word_out = vvacs(metrics[base:base + 8], metrics[base + 32:base + 40], word, group)
        new[16 * group:16 * group + 16] = part
        decisions.append(word_out)
    return new, decisions


def true_step(metrics, soft):
    """Unwrapped add-compare-select, for the spread bound."""
    bm = branch_metrics(soft)
    new = np.zeros(STATES, dtype=np.int64)
    for j in range(STATES // 2):
        for u in (0, 1):
            new[2 * j + u] = max(metrics[j] + bm[j, u], metrics[j + 32] + bm[j + 32, u])
    return new


# -----------------------------------------------------------------------------
# Decoder
# -----------------------------------------------------------------------------
def best_state(metrics):
    """Lowest state of the largest metric, compared modulo 2^16."""
    relative = wrap16(np.asarray(metrics) - metrics[0])
    return int(np.argmax(relative))


def best_state_signed(metrics):
    """Plain signed compare of the raw metrics, which the kernel must not use."""
    return int(np.argmax(np.asarray(metrics)))


def traceback(decisions, state):
    """decisions[k][r] is the halfword of group r at step k of the last pass."""
    size = len(decisions)
    bits = np.zeros(size, dtype=np.int64)
    for k in reversed(range(size)):
        bits[k] = state & 1
        chosen = (decisions[k][state >> 4] >> (state & 15)) & 1
        state = (state >> 1) | (chosen << (MEMORY - 1))
    return bits


def decode(words, passes, chooser=best_state, trace=None):
    """Wrap-around decode of one block of soft-bit words from all-zero metrics.
    Returns the decoded bits, the decisions of the last pass and the best state."""
    size = len(words)
    metrics = np.zeros(STATES, dtype=np.int64)
    decisions = [None] * size
    truth = np.zeros(STATES, dtype=np.int64)
    for count in range(passes * size):
        k = count % size
        metrics, decisions[k] = step(metrics, words[k])
        if trace is not None:
            truth = true_step(truth, word_soft(words[k]))
            trace.append((metrics.copy(), truth.copy()))
    state = chooser(metrics)
    return traceback(decisions, state), decisions, state


# -----------------------------------------------------------------------------
# Encoder and CRC
# -----------------------------------------------------------------------------
def encode(bits):
    """Tail-biting encoder as a convolution over the circular block, code bit n
    of step k in column n."""
    bits = np.asarray(bits, dtype=np.int64)
    size = len(bits)
    coded = np.zeros((size, 3), dtype=np.int64)
    for n, generator in enumerate(GENERATORS):
        for delay in range(CONSTRAINT):
            if (generator >> (CONSTRAINT - 1 - delay)) & 1:
                coded[:, n] ^= np.roll(bits, delay)
    return coded


def crc16(bits):
    """Parity bits of D^16 + D^12 + D^5 + 1, highest degree first."""
    register = 0
    for bit in bits:
        feedback = ((register >> (CRC_BITS - 1)) & 1) ^ int(bit)
        register = (register << 1) & 0xFFFF
        if feedback:
            register ^= CRC_POLY
    return np.array([(register >> (CRC_BITS - 1 - index)) & 1 for index in range(CRC_BITS)],
                    dtype=np.int64)


def attach_crc(payload):
    return np.concatenate([np.asarray(payload, dtype=np.int64), crc16(payload)])


def crc_passes(block):
    block = np.asarray(block, dtype=np.int64)
    return bool(np.array_equal(crc16(block[:-CRC_BITS]), block[-CRC_BITS:]))
