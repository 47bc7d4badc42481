# =============================================================================
# decode_kernel.py : whole turbo decode kernel, layout and program builder
# =============================================================================
"""The turbo decode kernel of eight half-iterations: its DTCM layout, its
pass schedule, the program as bundles of syllables and the DTCM image."""

import random

import qpp
import turbo_decode
import turbo_fixed as fixed
from syllable import Syllable

# -----------------------------------------------------------------------------
# DTCM layout (byte addresses, build M)
# -----------------------------------------------------------------------------
MAX_SIZE = 6144
TIME_BASE = 0x0100      # CYCLE before and after each half-iteration
PARAM_BASE = (0x0140, 0x0180)      # register values of a half-iteration
START_BASE = 0x01C0     # metrics of a trellis end in state 0
TAIL_BASE = 0x01D0      # {Lp, Ls} of the three tail steps, encoder 1 then 2
BITS_BASE = 0x0200      # decoded bits, bit k in byte k / 8, bit k mod 8
RING_BASE = 0x0500      # alpha and {Lp, Lsa} records of two windows
BOUNDARY_BASE = (0x0B20, 0x23A0)   # backward start metrics, decoder 1 and 2
TABLE_BASE = (0x3C50, 0x54D0)      # engine start values, decoder 1 and 2
LOAD_BASE = 0x6D40      # host load chunks under +load
INPUT_BASE = (0x7000, 0xD100)      # {Lp, Ls} in the step order of each decoder
SLOT_BASE = 0x13200     # element slots, 8 bytes each
DTCM_BYTES = 128 * 1024

# Element slot: extrinsic of decoder 2 (a-priori of decoder 1), extrinsic of
# decoder 1, systematic LLR, and a zero halfword
SLOT_EXTRINSIC2 = 0
SLOT_EXTRINSIC1 = 2
SLOT_SYSTEMATIC = 4

PASS_STEPS = 8
RECORD_BYTES = 192
BOUNDARY_STRIDE = 32
ROW_BYTES = 32          # H row, then P row

# -----------------------------------------------------------------------------
# Registers
# -----------------------------------------------------------------------------
R_ALPHA_STORE = 0    # CIRC over the ring, descriptor in r1
R_ALPHA_LOAD = 2     # CIRC, descriptor in r3
R_PAIR_LOAD = 4      # CIRC, descriptor in r5
R_PAIR_STORE = 6
R_BOUNDARY = 7
R_TABLE = 8
R_INPUT = 9
R_FORWARD = (10, 11, 12, 13, 14, 15, 22, 23)   # {Lp, Ls} then {Lp, Lsa}
R_APRIORI = (16, 17)
R_SCRATCH = 18       # r18 to r20 between the half-iterations
R_TABLE_LANES = 21   # P rows, beside the H rows of R_TABLE
R_BACKWARD = 24      # r24 to r31

V_ALPHA = 0
V_BETA = 8
V_LOADED = 16
V_EXTRINSIC = 24
V_BOUNDARY = 25
V_GATHER = 26
V_LANES = 27         # P row of the next window
V_STEPS = 28         # H row of the next window

CSR_CYCLE = 0x001
PERIOD = 17          # bundles of a pass body

# -----------------------------------------------------------------------------
# Syllables
# -----------------------------------------------------------------------------

def li(register, value):
    """Bundles that load a 32-bit constant."""
    value &= 0xFFFFFFFF
    low = value & 0x1FFFF
    signed = low - (1 << 17) if low & 0x10000 else low
    bundles = [[Syllable("S", "MOVI", rd=register, imm=signed)]]
    if (signed & 0xFFFFFFFF) != value:
        bundles.append([Syllable("S", "MOVHI", rd=register, imm=value >> 16)])
    return bundles


def circ(name, rt, rb, imm):
    return Syllable("LS", name, rt=rt, rb=rb, mode="CIRC", imm=imm)


def imm(name, rt, rb, step):
    return Syllable("LS", name, rt=rt, rb=rb, mode="IMM", imm=step)


# -----------------------------------------------------------------------------
# Pass schedule
# -----------------------------------------------------------------------------
# Times are in bundles from the start of a pass. Both recursions advance a
# step every two bundles (VACSF at 2i, VACSB at 2i + 1). A time below 0
# issues in the pass before and a time of 17 or more in the pass after.
GATHER_TIME = -7
SCATTER_TIME = 17
EXTRACT_TIMES = (-3, -1, 0, 2, 4, 6, 8, 10)

# Bundles of a pass whose load-store slots are closed to the solver: the
# scatter and the gather take the whole DTCM, and the scatter's halfword
# writes hold every bank for a second cycle.
CLOSED_SLOTS = (0, 1, 10)

STREAM_POINTER = {"LDP": R_INPUT, "SDP": R_PAIR_STORE, "LDB": R_PAIR_LOAD,
                  "VSTA": R_ALPHA_STORE, "VLDA": R_ALPHA_LOAD}


def access_windows():
    """Earliest and latest time of every load and store of a pass."""
    windows = {}
    for k in range(4):
        # {Lp, Ls} pair k: lands before ADDPK 2k, after VACSF 2k + 1 of the
        # pass before has read it, and, for the last pair, after the first
        # pass of a window has read its registers for the backward steps
        windows[("LDP", k)] = (max(4 * k - 15, 3 if k == 3 else -16), 4 * k - 5)
        windows[("SDP", k)] = (4 * k + 2, 16)
        windows[("LDB", k)] = (4 * k - 14, 4 * k - 3)
    for i in range(8):
        windows[("VSTA", i)] = (2 * i, 15 if i == 7 else min(2 * i + 15, 16))
        windows[("VLDA", i)] = (max(2 * i - 16, -16), 2 * i - 3)
    return windows


def solve_times(count=64):
    """Up to count load-store timetables that meet the slot, pointer,
    register and memory-order rules, loads placed as late as allowed."""
    windows = access_windows()
    capacity = {slot: 0 if slot in CLOSED_SLOTS else 2 for slot in range(PERIOD)}
    order = sorted(windows, key=lambda op: (windows[op][1] - windows[op][0], op))
    solutions = []

    def fits(assign, op, time):
        name, index = op
        for (other, other_index), other_time in assign.items():
            if other == name and ((other_index < index) != (other_time < time)):
                return False
        slot = time % PERIOD
        sharing = [other for other, other_time in assign.items() if other_time % PERIOD == slot]
        if len(sharing) >= capacity[slot]:
            return False
        if any(STREAM_POINTER[other[0]] == STREAM_POINTER[name] for other in sharing):
            return False
        get = assign.get
        rules = []
        # A pair store of the pass before reads its registers before the load
        rules.append((("SDP", index), ("LDP", index), lambda s, l: s <= l + PERIOD))
        # The backward reads of a window's top pass follow the forward stores
        # of the pass before, except the two steps taken from registers
        if name in ("LDB", "SDP"):
            k = index if name == "LDB" else 3 - index
            if k >= 1:
                rules.append((("SDP", 3 - k), ("LDB", k), lambda s, l: l + PERIOD > s))
        if name in ("VLDA", "VSTA"):
            j = index if name == "VLDA" else 7 - index
            if j >= 2:
                rules.append((("VSTA", 7 - j), ("VLDA", j), lambda s, l: l + PERIOD > s))
        for first, second, rule in rules:
            a = time if first == op else get(first)
            b = time if second == op else get(second)
            if op in (first, second) and a is not None and b is not None and not rule(a, b):
                return False
        return True

    def search(position, assign):
        if len(solutions) >= count:
            return
        if position == len(order):
            solutions.append(dict(assign))
            return
        op = order[position]
        low, high = windows[op]
        times = range(high, low - 1, -1) if op[0] in ("LDP", "LDB", "VLDA") else \
            range(low, high + 1)
        for time in times:
            if fits(assign, op, time):
                assign[op] = time
                search(position + 1, assign)
                del assign[op]

    search(0, {})
    return solutions


# -----------------------------------------------------------------------------
# Record layout
# -----------------------------------------------------------------------------
# A pass record holds the eight alphas (16 bytes each, 16-byte aligned) and
# the four {Lp, Lsa} pairs (8 bytes each) of one forward pass, 192 bytes, so
# every pass record starts at the same bank. The offsets are searched so that
# the two accesses of a bundle never share a bank.
def banks_of(address, size):
    first = address >> 3
    last = (address + size - 1) >> 3
    return {bank % 8 for bank in range(first, last + 1)}


class Layout:
    def __init__(self, alpha, pair):
        self.alpha = tuple(alpha)
        self.pair = tuple(pair)


def layout_candidates(rng, count):
    granules = list(range(RECORD_BYTES // 8))
    for _ in range(count):
        pairs16 = rng.sample(range(RECORD_BYTES // 16), 8)
        alpha = sorted(16 * g for g in pairs16)
        rng.shuffle(alpha)
        used = {a // 8 for a in alpha} | {a // 8 + 1 for a in alpha}
        free = [g for g in granules if g not in used]
        pair = [8 * g for g in rng.sample(free, 4)]
        yield Layout(alpha, pair)


# -----------------------------------------------------------------------------
# Kernel
# -----------------------------------------------------------------------------
class DecodeKernel:
    def __init__(self, size, times=None, layout=None):
        self.size = size
        self.window = turbo_decode.window_steps(size)
        self.passes = self.window // PASS_STEPS
        self.windows = size // self.window
        self.f1, self.f2 = turbo_decode.coefficients(size)
        self.ring_bytes = 2 * self.passes * RECORD_BYTES
        self.times = times
        self.layout = layout
        assert size <= MAX_SIZE and size % 8 == 0

    # --- fixed part of the schedule ---------------------------------------------
    def fixed_ops(self):
        """(time, slot, name, index) of the syllables whose times are fixed."""
        ops = []
        for i in range(8):
            ops.append((2 * i, "V1", "VACSF", i))
            ops.append((2 * i + 1, "V1", "VACSB", i))
            ops.append((2 * i + 1, "V0", "VEXT", i))
            ops.append((2 * i - 1, "S", "ADDPK", i))
            ops.append((EXTRACT_TIMES[i], "V0", "VEXTR", i))
        ops.append((GATHER_TIME, "LS", "VLDQ", 0))
        ops.append((SCATTER_TIME, "LS", "VSTQ", 0))
        return ops

    def all_ops(self):
        ops = self.fixed_ops()
        for (name, index), time in self.times.items():
            ops.append((time, "LS", name, index))
        return sorted(ops)

    # --- addresses of the streams, for increments and banks ---------------------
    def record(self, window, pass_index):
        """Ring offset of the pass record of a forward pass."""
        return ((window % 2) * self.passes + pass_index) * RECORD_BYTES

    def stream_address(self, name, index, window, pass_index, decoder=0):
        """Address of an access of the pass (window, pass_index). The forward
        works on window 'window', the backward on window 'window' - 1, whose
        pass index runs down."""
        top = self.passes - 1 - pass_index
        if name == "VSTA":
            return RING_BASE + self.record(window, pass_index) + self.layout.alpha[index]
        if name == "SDP":
            return RING_BASE + self.record(window, pass_index) + self.layout.pair[index]
        if name == "VLDA":
            return RING_BASE + self.record(window - 1, top) + self.layout.alpha[7 - index]
        if name == "LDB":
            return RING_BASE + self.record(window - 1, top) + self.layout.pair[3 - index]
        if name == "LDP":
            step = window * self.window + PASS_STEPS * pass_index + 2 * index
            return INPUT_BASE[decoder] + 4 * step
        raise ValueError(name)

    def bank_conflicts(self):
        """Bundles of the body whose two accesses can share a bank, over two
        windows of passes and both decoders' input arrays."""
        by_slot = {}
        for (name, index), time in self.times.items():
            by_slot.setdefault(time % PERIOD, []).append((name, index, time))
        conflicts = []
        for slot, members in by_slot.items():
            if len(members) < 2:
                continue
            for decoder in (0, 1):
                for issue in range(2 * self.passes + 2, 4 * self.passes + 2):
                    banks = []
                    for name, index, time in members:
                        window, pass_index = divmod(issue - time // PERIOD, self.passes)
                        size = 16 if name in ("VSTA", "VLDA") else 8
                        address = self.stream_address(name, index, window, pass_index, decoder)
                        banks.append(banks_of(address, size))
                    if banks[0] & banks[1]:
                        conflicts.append((slot, members[0][:2], members[1][:2]))
        return sorted(set(conflicts))

    def increments_fit(self):
        try:
            self.stream_increments()
        except AssertionError:
            return False
        return True

    # --- increments --------------------------------------------------------------
    def stream_order(self, name):
        return sorted((time, index) for (op, index), time in self.times.items() if op == name)

    def stream_increments(self):
        """Post-increment of every access in bytes, from the access that
        follows it on the same pointer in the steady state."""
        increments = {}
        for name in STREAM_POINTER:
            order = self.stream_order(name)
            for position, (time, index) in enumerate(order):
                if position + 1 < len(order):
                    following = order[position + 1][1]
                    step = (self.stream_address(name, following, 2, 0)
                            - self.stream_address(name, index, 2, 0))
                else:
                    following = order[0][1]
                    here = self.stream_address(name, index, 2, 0)
                    if self.passes > 1:
                        there = self.stream_address(name, following, 2, 1)
                    else:
                        there = self.stream_address(name, following, 3, 0)
                    step = there - here
                if name in ("VSTA", "VLDA", "LDB"):
                    step = (step + self.ring_bytes // 2) % self.ring_bytes - self.ring_bytes // 2
                size = 16 if name in ("VSTA", "VLDA") else 8
                assert step % size == 0
                if name in ("VSTA", "VLDA", "LDB"):
                    assert -16 <= step // size <= 15, f"{name} step {step}"
                else:
                    assert -64 <= step // size <= 63, f"{name} step {step}"
                increments[(name, index)] = step // size
        return increments

    # --- syllables of a pass --------------------------------------------------------
    def syllable(self, name, index, peeled):
        """Syllable of an operation. peeled marks the first pass of a window,
        whose backward recursion starts from the boundary metrics and takes
        its first two steps from the forward registers, because the forward
        pass that stored them is still storing."""
        steps = self.stream_increments() if name in STREAM_POINTER else None
        if name == "VACSF":
            return Syllable("V1", "VACSF", vd=V_ALPHA + index, va=V_ALPHA + (index - 1) % 8,
                            vb=R_FORWARD[index])
        if name in ("VACSB", "VEXT"):
            previous = V_BETA + (index - 1) % 8
            scalar = R_BACKWARD + 2 * (index // 2) + (1 if index % 2 == 0 else 0)
            alpha = V_LOADED + index
            if peeled and index == 0:
                previous = V_BOUNDARY
            if peeled and index < 2:
                scalar = R_FORWARD[7 - index]
                alpha = V_ALPHA + 6 - index
            if name == "VACSB":
                return Syllable("V1", "VACSB", vd=V_BETA + index, va=previous, vb=scalar)
            return Syllable("V0", "VEXT", vd=V_EXTRINSIC, va=alpha, vb=previous,
                            f4=scalar - 16, pred=7 - index)
        if name == "ADDPK":
            return Syllable("S", "ADDPK", rd=R_FORWARD[index], rs1=R_FORWARD[index],
                            rs2=R_APRIORI[index % 2])
        if name == "VEXTR":
            return Syllable("V0", "VEXTR", vd=R_APRIORI[index % 2], va=V_GATHER, f4=index)
        if name == "VLDQ":
            return Syllable("LS", "VLDQ", t=V_GATHER, q=0)
        if name == "VSTQ":
            return Syllable("LS", "VSTQ", t=V_EXTRINSIC, q=1)
        if name == "LDP":
            return imm("LD", R_FORWARD[2 * index], R_INPUT, steps[(name, index)])
        if name == "SDP":
            return imm("SD", R_FORWARD[2 * index], R_PAIR_STORE, steps[(name, index)])
        if name == "VSTA":
            return circ("VST", V_ALPHA + (index - 1) % 8, R_ALPHA_STORE, steps[(name, index)])
        if name == "VLDA":
            return circ("VLD", V_LOADED + index, R_ALPHA_LOAD, steps[(name, index)])
        if name == "LDB":
            return circ("LD", R_BACKWARD + 2 * index, R_PAIR_LOAD, steps[(name, index)])
        raise ValueError(name)

    def body(self, peeled, stages=(-1, 0, 1)):
        """Bundles of one pass body: PERIOD bundles, and for the first pass
        of a window the window-change work and three more bundles."""
        bundles = [[] for _ in range(PERIOD)]
        for time, slot, name, index in self.all_ops():
            stage, position = divmod(time, PERIOD)
            if stage not in stages:
                continue
            own = peeled and stage == 0
            if own and name == "VSTA" and index == 7:
                continue
            bundles[position].append(self.syllable(name, index, own))
        if not peeled:
            return bundles

        # Window change. The scatter of the pass before has issued in bundle
        # 0, so engine Q1 is set for this window's backward pass, from rows
        # loaded one window ahead. QSETP makes no DTCM request, so it may sit
        # in the bundle after the scatter.
        pair_reset = self.pair_reset()
        bundles[pair_reset[0]].append(pair_reset[1])
        bundles[1].append(Syllable("LS", "QSETP", t=V_LANES, q=1))
        bundles[GATHER_TIME % PERIOD].append(Syllable("LS", "QSETH", t=V_STEPS, q=1))
        store_slot = self.times[("VSTA", 7)] % PERIOD
        bundles[store_slot].append(imm("VST", V_BETA + 7, R_BOUNDARY, 3 * BOUNDARY_STRIDE // 16))
        extra = [
            [circ("VST", V_ALPHA + 6, R_ALPHA_STORE, self.stream_increments()[("VSTA", 7)]),
             imm("VLD", V_STEPS, R_TABLE, ROW_BYTES // 16)],
            [imm("VLD", V_LANES, R_TABLE_LANES, ROW_BYTES // 16),
             imm("VLD", V_BOUNDARY, R_BOUNDARY, -2 * BOUNDARY_STRIDE // 16)],
        ]
        return bundles + extra

    def pair_reset(self):
        """Scalar syllable that points the pair stores at the record of this
        window's first pass, from the alpha store pointer, which the CIRC
        mode has already wrapped. It issues in bundle 0, after the last pair
        store of the pass before and before the alpha store of this pass."""
        first_alpha = self.stream_order("VSTA")[0]
        first_pair = self.stream_order("SDP")[0]
        last_pair = self.stream_order("SDP")[-1]
        assert first_alpha[0] >= 1 and first_pair[0] >= 1 and last_pair[0] < PERIOD
        offset = self.layout.pair[first_pair[1]] - self.layout.alpha[first_alpha[1]]
        return 0, Syllable("S", "ADDI", rd=R_PAIR_STORE, rs1=R_ALPHA_STORE, imm=offset)

    # --- parameter block -------------------------------------------------------------
    def parameters(self, decoder):
        """(register, value) of the parameter block of a half-iteration, in
        word order. The stage -1 loads of the first pass read the records of
        window -1 (the backward recursion of phase 0), in the second ring half."""
        gather_base, scatter_base = self.engine_bases(decoder)
        descriptor = self.ring_bytes << 16 | (RING_BASE & 0xFFFF)
        first_alpha = self.stream_order("VSTA")[0][1]
        first_load = self.stream_order("VLDA")[0][1]
        first_pair = self.stream_order("LDB")[0][1]
        first_input = self.stream_order("LDP")[0][1]

        def in_ring(address):
            return RING_BASE + (address - RING_BASE) % self.ring_bytes

        return [
            (R_ALPHA_STORE, RING_BASE + self.record(0, 0) + self.layout.alpha[first_alpha]),
            (R_ALPHA_STORE + 1, descriptor),
            (R_ALPHA_LOAD, in_ring(self.stream_address("VLDA", first_load, 0, 0))),
            (R_ALPHA_LOAD + 1, descriptor),
            (R_PAIR_LOAD, in_ring(self.stream_address("LDB", first_pair, 0, 0))),
            (R_PAIR_LOAD + 1, descriptor),
            (R_PAIR_STORE, 0),
            (R_BOUNDARY, BOUNDARY_BASE[decoder] + 2 * BOUNDARY_STRIDE),
            (R_TABLE, TABLE_BASE[decoder]),
            (R_INPUT, self.stream_address("LDP", first_input, 0, 0, decoder)),
            (R_SCRATCH, gather_base),
            (R_SCRATCH + 1, self.step_value(decoder) << 16 | self.size),
            (R_SCRATCH + 2, scatter_base),
            (R_TABLE_LANES, TABLE_BASE[decoder] + 16),
            (R_FORWARD[6], START_BASE),
            (R_FORWARD[7], 0),
        ]

    # --- engine start values ----------------------------------------------------------
    def engine_rows(self, decoder):
        """H and P rows: row 0 starts the gather engine Q0, row 1 + t the
        scatter engine Q1 for the backward pass of phase t, whose window is
        t - 1 (the last window for phase 0), and one spare row."""
        size = self.size
        top = self.window - PASS_STEPS
        rows = []
        if decoder == 0:
            lanes, steps, _ = qpp.stride_start(size, 0)
        else:
            lanes, steps, _ = qpp.qpp_start(size, self.f1, self.f2, 0)
        rows.append((steps, lanes))
        for phase in range(self.windows + 2):
            window = (phase - 1) % self.windows
            first = window * self.window + top
            if decoder == 0:
                lanes, steps, _ = qpp.stride_start(size, first, descending=True)
            else:
                lanes, steps, _ = qpp.qpp_start(size, self.f1, self.f2, first, descending=True)
            rows.append((steps, lanes))
        return rows

    def step_value(self, decoder):
        return 0 if decoder == 0 else (128 * self.f2) % self.size

    def engine_bases(self, decoder):
        """(gather BASE, scatter BASE) of a half-iteration."""
        if decoder == 0:
            return SLOT_BASE + SLOT_EXTRINSIC2, SLOT_BASE + SLOT_EXTRINSIC1
        return SLOT_BASE + SLOT_EXTRINSIC1, SLOT_BASE + SLOT_EXTRINSIC2

    # --- program --------------------------------------------------------------------
    def half_iteration(self, half):
        """Bundles of one half-iteration, with its CYCLE stamps."""
        decoder = half % 2
        time_address = TIME_BASE + 8 * half
        stamp, address = R_BACKWARD + 2, R_BACKWARD + 3
        low, high = R_BACKWARD, R_BACKWARD + 1
        bundles = [
            [Syllable("S", "CSRR", rd=stamp, csr=CSR_CYCLE)],
            [Syllable("S", "MOVI", rd=address, imm=time_address)],
            [Syllable("S", "MOVI", rd=low, imm=PARAM_BASE[decoder]),
             imm("SW", stamp, address, 0)],
            [Syllable("S", "MOVI", rd=high, imm=PARAM_BASE[decoder] + 8)],
        ]

        # Registers from the parameter block, two pairs a bundle
        pairs = [pair for pair, _ in self.parameters(decoder)[::2]]
        for position in range(0, len(pairs), 2):
            bundles.append([imm("LD", pairs[position], low, 2),
                            imm("LD", pairs[position + 1], high, 2)])

        # Engines: Q0 from row 0 and Q1 from row 1, while row 2 waits in the
        # row registers for the first window change
        rows = ROW_BYTES // 16
        bundles += [
            [Syllable("LS", "QSETB", rs1=R_SCRATCH, rs2=R_SCRATCH + 1, q=0),
             Syllable("LS", "QSETB", rs1=R_SCRATCH + 2, rs2=R_SCRATCH + 1, q=1)],
            [imm("VLD", V_LOADED + 1, R_TABLE, rows), imm("VLD", V_LOADED + 2, R_TABLE_LANES, rows)],
            [imm("VLD", V_STEPS, R_TABLE, rows), imm("VLD", V_LANES, R_TABLE_LANES, rows)],
            [imm("VLD", V_ALPHA + 7, R_FORWARD[6], 0),
             imm("VLD", V_BOUNDARY, R_BOUNDARY, -2 * BOUNDARY_STRIDE // 16)],
            [Syllable("LS", "QSETH", t=V_LOADED + 1, q=0), Syllable("LS", "QSETH", t=V_STEPS, q=1)],
            [Syllable("LS", "QSETP", t=V_LOADED + 2, q=0), Syllable("LS", "QSETP", t=V_LANES, q=1)],
        ]

        # Stage -1 of the first pass, then the loops
        prologue = [bundle for bundle in self.body(False, stages=(-1,)) if bundle]
        bundles += prologue
        peeled = self.body(True)
        inner = self.body(False) if self.passes > 1 else []
        loop_start = len(bundles) + 1
        bundles.append([None])
        bundles += peeled
        if inner:
            bundles[-1].append(None)
            bundles += inner
        loop_end = len(bundles)
        epilogue = [bundle for bundle in self.body(False, stages=(1,)) if bundle]
        epilogue.append([imm("VST", V_BETA + 7, R_BOUNDARY, 0)])
        bundles += epilogue
        bundles.append([Syllable("S", "CSRR", rd=stamp, csr=CSR_CYCLE)])
        bundles.append([Syllable("S", "MOVI", rd=address, imm=time_address + 4)])
        bundles.append([imm("SW", stamp, address, 0)])
        return bundles, loop_start, loop_end, loop_start + len(peeled)

    def tail_metrics(self):
        """Backward metrics at step K of both decoders from their tail steps."""
        bundles = li(R_SCRATCH, START_BASE)
        bundles += li(R_SCRATCH + 1, TAIL_BASE)
        bundles.append([imm("VLD", V_BETA, R_SCRATCH, 0)])
        for decoder in (0, 1):
            tail_slot = BOUNDARY_BASE[decoder] + (self.windows + 2) * BOUNDARY_STRIDE
            bundles += li(R_SCRATCH + 2, tail_slot)
            for step in range(3):
                bundles.append([imm("LW", R_BACKWARD + step, R_SCRATCH + 1, 1)])
            source = V_BETA
            for step in reversed(range(3)):
                bundles.append([Syllable("V1", "VACSB", vd=V_BETA + 1 + step, va=source,
                                         vb=R_BACKWARD + step)])
                source = V_BETA + 1 + step
            bundles.append([imm("VST", source, R_SCRATCH + 2, 0)])
        return bundles

    def decisions(self):
        """Decoded bits from the slots, eight elements a group."""
        bundles = []
        for lane in range(4):
            bundles += li(lane, SLOT_BASE + 16 * lane)
        bundles += li(4, BITS_BASE)
        body = [
            [imm("VLD", 0, 0, 4), imm("VLD", 1, 1, 4)],
            [imm("VLD", 2, 2, 4), imm("VLD", 3, 3, 4)],
            [Syllable("V1", "VDILV", vd=4, va=0, vb=1, f4=0)],
            [Syllable("V1", "VDILV", vd=5, va=0, vb=1, f4=1)],
            [Syllable("V1", "VDILV", vd=6, va=2, vb=3, f4=0)],
            [Syllable("V1", "VDILV", vd=7, va=2, vb=3, f4=1)],
            [Syllable("V1", "VDILV", vd=8, va=4, vb=6, f4=0)],
            [Syllable("V1", "VDILV", vd=9, va=4, vb=6, f4=1)],
            [Syllable("V1", "VDILV", vd=10, va=5, vb=7, f4=0)],
            [Syllable("V0", "VNEG", vd=11, va=8, vb=0)],
            [Syllable("V0", "VADDS", vd=12, va=9, vb=10)],
            [Syllable("V0", "VCMPLT", vd=1, va=11, vb=12)],
            [Syllable("S", "PGET", rd=5, pa=1)],
            [imm("SB", 5, 4, 1)],
        ]
        return bundles, body

    def program(self):
        """All bundles, with loop setups resolved, ending at the self-jump."""
        bundles = self.tail_metrics()
        loops = []
        for half in range(turbo_decode.HALF_ITERATIONS):
            offset = len(bundles)
            half_bundles, start, end, inner_start = self.half_iteration(half)
            bundles += half_bundles
            loops.append((offset + start - 1, 0, self.windows + 1, offset + end))
            if self.passes > 1:
                loops.append((offset + inner_start - 1, 1, self.passes - 1, offset + end))
        setup, body = self.decisions()
        bundles += setup
        bundles.append([None])
        loops.append((len(bundles) - 1, 0, self.size // 8, len(bundles) + len(body)))
        bundles += body
        bundles.append([Syllable("S", "J", offset=0)])
        self.labels = {"end": len(bundles) - 1}

        # Loop setups go in the bundle before each body, whose placeholder
        # holds the scalar slot
        for setup_index, loop, count, end_index in loops:
            bundle = bundles[setup_index]
            position = bundle.index(None)
            bundle[position] = Syllable("S", "LOOPI", loop=loop, count=count, end=0)
        addresses = bundle_addresses(bundles)
        for setup_index, loop, count, end_index in loops:
            syllable = [s for s in bundles[setup_index] if s.name == "LOOPI"][0]
            syllable.fields["end"] = (addresses[end_index] - addresses[setup_index]) // 4
        for bundle in bundles:
            assert bundle and None not in bundle, "empty bundle"
            scalar = [s for s in bundle if s.slot == "S"]
            assert len(scalar) <= 1, f"two scalar syllables: {bundle}"
        return bundles

    def words(self, bundles):
        out = []
        for bundle in bundles:
            for position, syllable in enumerate(bundle):
                out.append(syllable.encode(position == len(bundle) - 1))
        return out

    def listing(self, bundles):
        lines = []
        for bundle in bundles:
            for position, syllable in enumerate(bundle):
                lines.append(syllable.line(position == len(bundle) - 1))
        return lines

    # --- DTCM image -------------------------------------------------------------------
    def image(self, block):
        """Word image {address: value} of a block's inputs and the areas the
        kernel writes."""
        image = {}

        def put16(address, value):
            word = address & ~3
            shift = 8 * (address & 2)
            old = image.get(word, 0)
            image[word] = (old & ~(0xFFFF << shift)) | ((int(value) & 0xFFFF) << shift)

        def put_vector(address, lanes):
            for lane, value in enumerate(lanes):
                put16(address + 2 * lane, value)

        def clear(first, end):
            for address in range(first, end, 4):
                image[address] = 0

        size = self.size
        clear(TIME_BASE, TIME_BASE + 64)
        for decoder in (0, 1):
            for word, (_, value) in enumerate(self.parameters(decoder)):
                image[PARAM_BASE[decoder] + 4 * word] = value & 0xFFFFFFFF
        put_vector(START_BASE, fixed.start_metrics(1)[0])
        for decoder in (0, 1):
            for step in range(3):
                address = TAIL_BASE + 12 * decoder + 4 * step
                put16(address, block.tail_systematic[decoder, step])
                put16(address + 2, block.tail_parity[decoder, step])
        clear(BITS_BASE, BITS_BASE + size // 8 + 4)
        clear(RING_BASE, RING_BASE + self.ring_bytes)
        padded = size + self.window + PASS_STEPS
        inputs = ((block.systematic, block.parity1),
                  (block.interleaved_systematic(), block.parity2))
        for decoder, (systematic, parity) in enumerate(inputs):
            clear(BOUNDARY_BASE[decoder],
                  BOUNDARY_BASE[decoder] + (self.windows + 4) * BOUNDARY_STRIDE)
            for row, (steps, lanes) in enumerate(self.engine_rows(decoder)):
                put_vector(TABLE_BASE[decoder] + ROW_BYTES * row, steps)
                put_vector(TABLE_BASE[decoder] + ROW_BYTES * row + 16, lanes)
            for step in range(padded):
                inside = step < size
                put16(INPUT_BASE[decoder] + 4 * step, systematic[step] if inside else 0)
                put16(INPUT_BASE[decoder] + 4 * step + 2, parity[step] if inside else 0)
        for element in range(size):
            base = SLOT_BASE + 8 * element
            image[base] = 0
            put16(base + SLOT_SYSTEMATIC, block.systematic[element])
            put16(base + 6, 0)
        return image

    def expected(self, result):
        """Words the kernel leaves from the fixed-point model's decode."""
        words = {}
        for element in range(self.size):
            base = SLOT_BASE + 8 * element
            low = int(result["extrinsic2"][element]) & 0xFFFF
            high = int(result["extrinsic1"][element]) & 0xFFFF
            words[base] = high << 16 | low
        for decoder in (0, 1):
            boundary = result["boundaries"][decoder]
            for window in range(self.windows):
                address = BOUNDARY_BASE[decoder] + (window + 3) * BOUNDARY_STRIDE
                lanes = [int(value) & 0xFFFF for value in boundary[window]]
                for pair in range(4):
                    words[address + 4 * pair] = lanes[2 * pair + 1] << 16 | lanes[2 * pair]
        bits = result["bits"]
        for word in range(0, self.size // 8, 4):
            value = 0
            for byte in range(4):
                group = bits[8 * (word + byte):8 * (word + byte) + 8]
                value |= int(sum(int(bit) << lane for lane, bit in enumerate(group))) << (8 * byte)
            words[BITS_BASE + word] = value
        return words

    def regions(self):
        """(name, first, end) of every area of the layout."""
        windows = self.windows
        padded = 4 * (self.size + self.window + PASS_STEPS)
        areas = [("time", TIME_BASE, TIME_BASE + 64),
                 ("start", START_BASE, START_BASE + 16),
                 ("tail", TAIL_BASE, TAIL_BASE + 24),
                 ("bits", BITS_BASE, BITS_BASE + self.size // 8),
                 ("ring", RING_BASE, RING_BASE + self.ring_bytes),
                 ("slots", SLOT_BASE, SLOT_BASE + 8 * self.size)]
        for decoder in (0, 1):
            areas += [
                (f"parameters {decoder + 1}", PARAM_BASE[decoder], PARAM_BASE[decoder] + 64),
                (f"boundary {decoder + 1}", BOUNDARY_BASE[decoder],
                 BOUNDARY_BASE[decoder] + (windows + 4) * BOUNDARY_STRIDE),
                (f"table {decoder + 1}", TABLE_BASE[decoder],
                 TABLE_BASE[decoder] + (windows + 3) * ROW_BYTES),
                (f"input {decoder + 1}", INPUT_BASE[decoder], INPUT_BASE[decoder] + padded),
            ]
        return areas


def bundle_addresses(bundles):
    addresses = []
    address = 0
    for bundle in bundles:
        addresses.append(address)
        address += 4 * len(bundle)
    return addresses


# -----------------------------------------------------------------------------
# Schedule search
# -----------------------------------------------------------------------------
LAYOUT_SEED = 5


def plan(sizes=(40, 1008, 1024, 6144), tries=4000):
    """First timetable and record layout with no bank conflict and fitting
    increments at every size."""
    rng = random.Random(LAYOUT_SEED)
    for times in solve_times():
        for layout in layout_candidates(rng, tries):
            kernels = [DecodeKernel(size, times, layout) for size in sizes]
            if all(k.increments_fit() and not k.bank_conflicts() for k in kernels):
                return times, layout
    raise RuntimeError("no conflict-free schedule")
