# =============================================================================
# decode_kernel.py : whole turbo decode kernel, layout and program builder
# =============================================================================
"""The turbo decode kernel of eight half-iterations: its DTCM layout, its
pass schedule, the program as bundles of syllables and the DTCM image."""

import random

import kernel_sim
import qpp
import turbo_decode
import turbo_fixed as fixed
from syllable import Syllable

# -----------------------------------------------------------------------------
# DTCM layout (byte addresses, build M)
# -----------------------------------------------------------------------------
MAX_SIZE = 6144
TIME_BASE = 0x0100      # CYCLE before and after each half-iteration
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
V_ROW_STEPS = 29     # H row of the gather engine at setup
V_ROW_LANES = 30     # P row of the gather engine at setup
V_START = 31         # metrics of state 0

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


def located(syllable, address, size):
    """Syllable with the bytes it accesses recorded for the bank check."""
    syllable.address = (address, size)
    return syllable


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

# Every pass of a one-pass window is the first of its window, whose backward
# steps 0 and 1 take their operands from the forward registers, so the
# kernel leaves out the loads of their records
REGISTER_STEPS = (("LDB", 0), ("VLDA", 0), ("VLDA", 1))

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
        self.full_times = times
        if times is not None and self.passes == 1:
            self.times = {op: time for op, time in times.items() if op not in REGISTER_STEPS}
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

    def body(self, peeled, decoder):
        """Bundles of one loop pass: PERIOD bundles, and for the first pass of
        a window the bundles that follow it."""
        ops = self.tagged_body(peeled, True, decoder)
        length = max([time + 1 for time, s in ops if s.extra] + [PERIOD])
        bundles = [[] for _ in range(length)]
        for time, syllable in ops:
            bundles[time if syllable.extra else time % PERIOD].append(syllable)
        return bundles

    def steps_vary(self, decoder):
        """True when every window change must set H of the scatter engine,
        because E moves H along a walk or the rows differ."""
        rows = [tuple(int(x) for x in steps) for steps, _ in self.engine_rows(decoder)[1:]]
        return self.step_value(decoder) != 0 or len(set(rows)) > 1

    def window_change(self, decoder):
        """(time, syllable, kind, name, extra) of the window-change work of
        the first pass of a window. The scatter of the pass before has
        issued in bundle 0, so Q1 is set for this window's backward pass from
        rows loaded one phase ahead. QSETP makes no DTCM request, so it may
        sit in the bundle after the scatter. The boundary store takes the
        slot of the last alpha store, which moves."""
        store = self.times[("VSTA", 7)]
        single = self.passes == 1
        boundary = (3 if not single else 4) * BOUNDARY_STRIDE // 16
        reset_time, reset = self.pair_reset()
        ops = [(reset_time, reset, "F", "ADDI", False),
               (1, Syllable("LS", "QSETP", t=V_LANES, q=1), "B", "QSETP", False),
               (store, imm("VST", V_BETA + 7, R_BOUNDARY, boundary), "B", "VSTB", False)]
        alpha = circ("VST", V_ALPHA + 6, R_ALPHA_STORE, self.stream_increments()[("VSTA", 7)])
        lanes = imm("VLD", V_LANES, R_TABLE_LANES, ROW_BYTES // 16)
        steps = imm("VLD", V_STEPS, R_TABLE, ROW_BYTES // 16)
        vary = self.steps_vary(decoder)
        if vary:
            ops.append((GATHER_TIME % PERIOD, Syllable("LS", "QSETH", t=V_STEPS, q=1), "B",
                        "QSETH", False))
        if single:
            # The slots of the loads left out of a one-pass window take the
            # boundary and P row loads, so that they land before the next
            # pass reads them, and the last alpha store
            free = sorted(self.all_times(REGISTER_STEPS))
            assert max(time for (name, _), time in self.times.items() if name == "VSTA") < free[2]
            ops += [(free[0], imm("VLD", V_BOUNDARY, R_BOUNDARY, -3 * BOUNDARY_STRIDE // 16),
                     "N", "VLDB", False),
                    (free[1], lanes, "N", "ROWP", False),
                    (free[2], alpha, "F", "VSTA", False)]
            if vary:
                ops.append((PERIOD, steps, "N", "ROWH", True))
        else:
            ops += [(PERIOD, alpha, "F", "VSTA", True),
                    (PERIOD, lanes, "N", "ROWP", True),
                    (PERIOD + 1, imm("VLD", V_BOUNDARY, R_BOUNDARY, -2 * BOUNDARY_STRIDE // 16),
                     "N", "VLDB", True)]
            if vary:
                ops.append((PERIOD + 1, steps, "N", "ROWH", True))
        return ops

    def all_times(self, names):
        """Bundles of the pass whose load-store slots the named operations of
        the full timetable take."""
        return [self.full_times[op] % PERIOD for op in names]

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
        """{register: value} of the pointers that the setup of a half-iteration
        sets with MOVI. The ring descriptors are set once. The backward
        pointers address the first loads of phase 1, which issue in the last
        pass of phase 0."""
        descriptor = self.ring_bytes << 16 | (RING_BASE & 0xFFFF)
        first_alpha = self.stream_order("VSTA")[0][1]
        first_load = self.stream_order("VLDA")[0][1]
        first_pair = self.stream_order("LDB")[0][1]
        first_input = self.stream_order("LDP")[0][1]

        def in_ring(address):
            return RING_BASE + (address - RING_BASE) % self.ring_bytes

        return {
            R_ALPHA_STORE: RING_BASE + self.record(0, 0) + self.layout.alpha[first_alpha],
            R_ALPHA_STORE + 1: descriptor,
            R_ALPHA_LOAD: in_ring(self.stream_address("VLDA", first_load, 1, 0)),
            R_ALPHA_LOAD + 1: descriptor,
            R_PAIR_LOAD: in_ring(self.stream_address("LDB", first_pair, 1, 0)),
            R_PAIR_LOAD + 1: descriptor,
            R_INPUT: self.stream_address("LDP", first_input, 0, 0, decoder),
        }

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

    # --- passes outside the phase loop ------------------------------------------------
    def tagged_body(self, peeled, displace, decoder):
        """Syllables of one pass as (time, syllable), timed from the start of
        the pass they serve as in all_ops(). Each syllable is tagged with its
        kind, forward (F), backward (B) or a load for the next phase (N), and
        whether it sits in a bundle after the pass (extra). Without displace
        the last alpha store keeps its slot and no boundary store is made."""
        kinds = {"VACSF": "F", "ADDPK": "F", "VEXTR": "F", "VLDQ": "F", "LDP": "F",
                 "SDP": "F", "VSTA": "F", "VACSB": "B", "VEXT": "B", "VSTQ": "B",
                 "VLDA": "B", "LDB": "B"}
        ops = []

        def put(time, syllable, kind, name, index=None, extra=False):
            syllable.kind = kind
            syllable.op = (name, index)
            syllable.extra = extra
            ops.append((time, syllable))

        for time, slot, name, index in self.all_ops():
            own = peeled and 0 <= time < PERIOD
            if own and displace and name == "VSTA" and index == 7:
                continue
            put(time, self.syllable(name, index, own), kinds[name], name, index)
        if not peeled:
            return ops
        for time, syllable, kind, name, extra in self.window_change(decoder):
            if not displace and name in ("VSTB", "VSTA"):
                continue
            put(time, syllable, kind, name, 7 if name == "VSTA" else None, extra)
        return ops

    def served_ops(self, phase, pass_index, decoder):
        """Syllables that serve one pass of phase 0 or phase n, with their
        times. Phase 0 has no backward window, and phase n no forward window
        and no next phase, so that work is left out. Phase 0 starts the
        forward recursion from the metrics of state 0 in their own register,
        and phase n steps its boundary store to the entry of the final store."""
        last = self.windows
        peeled = pass_index == 0
        ops = []
        for time, syllable in self.tagged_body(peeled, phase != 0, decoder):
            if syllable.kind in ("B", "N") and phase == 0:
                continue
            if syllable.kind in ("F", "N") and phase == last:
                continue
            if phase == last and peeled and time < 0:
                continue
            if phase == 0 and peeled and syllable.op == ("VACSF", 0):
                syllable.fields["va"] = V_START
            if phase == 0 and peeled and syllable.op == ("VSTA", 0):
                syllable.fields["rt"] = V_START
            if phase == last and peeled and syllable.op == ("VSTB", None):
                syllable.fields["imm"] = BOUNDARY_STRIDE // 16
            self.locate(syllable, phase * self.passes + pass_index, decoder)
            ops.append((time, syllable))
        return ops

    def locate(self, syllable, served, decoder):
        """Records the bytes that an access of the streams touches, for the
        bank check of the compaction, from the pass it serves in its
        half-iteration."""
        name, index = syllable.op
        if name == "VSTB":
            syllable.address = (BOUNDARY_BASE[decoder] + served // self.passes * BOUNDARY_STRIDE, 16)
        if name not in STREAM_POINTER:
            return
        window, pass_index = divmod(served, self.passes)
        address = self.stream_address(name, index, window, pass_index, decoder)
        if name != "LDP":
            address = RING_BASE + (address - RING_BASE) % self.ring_bytes
        syllable.address = (address, 16 if name in ("VSTA", "VLDA") else 8)

    def edge_ops(self, stage, served, decoder):
        """Syllables of a loop pass that issue in the pass before it (stage -1)
        or in the pass after it (stage 1)."""
        ops = [(time, syllable) for time, syllable in self.tagged_body(False, True, decoder)
               if (time < 0 if stage < 0 else time >= PERIOD)]
        for _, syllable in ops:
            self.locate(syllable, served, decoder)
        return ops

    def element(self, decoder, step):
        """Element of the block at a step of a decoder's order."""
        if decoder == 0:
            return step
        return (self.f1 * step + self.f2 * step * step) % self.size

    def scattered_lanes(self, decoder):
        """{step of the first gather: lane of v24} for the a-priori values of
        the first pass of a half-iteration of decoder that the last scatter of
        the half-iteration before writes. That scatter issues after the
        gather, so VEXTR takes these values from v24 instead."""
        other = 1 - decoder
        last = self.size - self.window
        scattered = {self.element(other, last + lane): lane for lane in range(PASS_STEPS)}
        lanes = {}
        for step in range(PASS_STEPS):
            element = self.element(decoder, step)
            if element in scattered:
                lanes[step] = scattered[element]
        return lanes

    # --- setup of a half-iteration -------------------------------------------------------
    def setup(self, half):
        """Setup syllables of a half-iteration in two groups. The first points
        the forward recursion at its decoder and sets the gather engine from
        row 0. The second sets the boundary, row and ring pointers and the
        scatter engine's base for phase 1."""
        decoder = half % 2
        values = self.parameters(decoder)
        gather_base, scatter_base = self.engine_bases(decoder)
        table = TABLE_BASE[decoder]
        forward, backward = [], []

        def constant(group, register, value):
            for bundle in li(register, value):
                group += bundle

        constant(forward, R_PAIR_STORE, table)
        forward += [located(imm("VLD", V_ROW_STEPS, R_PAIR_STORE, 1), table, 16),
                    located(imm("VLD", V_ROW_LANES, R_PAIR_STORE, 0), table + 16, 16)]
        constant(forward, R_SCRATCH, gather_base)
        constant(forward, R_SCRATCH + 1, self.step_value(decoder) << 16 | self.size)
        forward += [Syllable("LS", "QSETB", rs1=R_SCRATCH, rs2=R_SCRATCH + 1, q=0),
                    Syllable("LS", "QSETH", t=V_ROW_STEPS, q=0),
                    Syllable("LS", "QSETP", t=V_ROW_LANES, q=0)]
        constant(forward, R_INPUT, values[R_INPUT])
        constant(forward, R_ALPHA_STORE, values[R_ALPHA_STORE])
        if half == 0:
            # The first loop pass scatters stale values through Q1 before
            # phase 1 sets it, so Q1 starts with valid lanes
            forward += [Syllable("LS", "QSETH", t=V_ROW_STEPS, q=1),
                        Syllable("LS", "QSETP", t=V_ROW_LANES, q=1)]

        # The loop's first boundary access is the store of entry 1, or with
        # one-pass windows the load of entry 4
        entry = 4 if self.passes == 1 else 1
        constant(backward, R_BOUNDARY, BOUNDARY_BASE[decoder] + 3 * BOUNDARY_STRIDE)
        backward.append(located(imm("VLD", V_BOUNDARY, R_BOUNDARY,
                                    (entry - 3) * BOUNDARY_STRIDE // 16),
                                BOUNDARY_BASE[decoder] + 3 * BOUNDARY_STRIDE, 16))
        constant(backward, R_TABLE, table + 2 * ROW_BYTES)
        constant(backward, R_TABLE_LANES, table + 2 * ROW_BYTES + 16)
        backward += [located(imm("VLD", V_STEPS, R_TABLE, ROW_BYTES // 16),
                             table + 2 * ROW_BYTES, 16),
                     located(imm("VLD", V_LANES, R_TABLE_LANES, ROW_BYTES // 16),
                             table + 2 * ROW_BYTES + 16, 16)]
        constant(backward, R_SCRATCH + 2, scatter_base)
        backward.append(Syllable("LS", "QSETB", rs1=R_SCRATCH + 2, rs2=R_SCRATCH + 1, q=1))
        if not self.steps_vary(decoder):
            backward.append(Syllable("LS", "QSETH", t=V_STEPS, q=1))
        constant(backward, R_ALPHA_LOAD, values[R_ALPHA_LOAD])
        constant(backward, R_PAIR_LOAD, values[R_PAIR_LOAD])
        return forward, backward

    # --- straight-line regions -----------------------------------------------------------
    def region(self, half, prefix=()):
        """Bundles from phase n of half-iteration half - 1, or from the given
        prefix at the start of the decode, to the end of phase 0 of half, with
        the setup of half and the CYCLE stamp between the two moved into free
        slots."""
        passes = self.passes
        decoder = half % 2
        timed = []
        first = PERIOD
        if half > 0:
            other = 1 - decoder
            timed += [(time - PERIOD, s)
                      for time, s in self.edge_ops(1, self.windows * passes - 1, other)]
            for pass_index in range(passes):
                start = PERIOD * pass_index
                timed += [(start + time, s)
                          for time, s in self.served_ops(self.windows, pass_index, other)]
            first = PERIOD * passes
        for pass_index in range(passes):
            start = first + PERIOD * pass_index
            ops = self.served_ops(0, pass_index, decoder)

            # The first gather issues before the last scatter of the
            # half-iteration before, so the values of that scatter come from v24
            if half > 0 and pass_index == 0:
                lanes = self.scattered_lanes(decoder)
                for _, syllable in ops:
                    if syllable.name == "VEXTR" and syllable.op[1] in lanes:
                        syllable.fields["va"] = V_EXTRINSIC
                        syllable.fields["f4"] = lanes[syllable.op[1]]
            timed += [(start + time, s) for time, s in ops]
        end = first + PERIOD * passes
        timed += [(end + time, s) for time, s in self.edge_ops(-1, passes, decoder)]
        bundles = [[] for _ in range(end)]
        for time, syllable in timed:
            assert 0 <= time < end, f"{syllable} at {time}"
            bundles[time].append(syllable)

        # Setup and stamp syllables, each with the bundle it must precede and
        # the bundle above which it may not move. The setup of the first
        # half-iteration stays below its CYCLE read
        stamp, address = R_BACKWARD + 4, R_BACKWARD + 5
        forward, backward = self.setup(half)
        forward_start = min(time for time, s in self.served_ops(0, 0, decoder) if time < 0)
        backward_start = min(time for time, s in self.edge_ops(-1, passes, decoder)
                             if s.kind == "B")
        gather = bundles[first + forward_start]
        backward_anchor = bundles[end + backward_start]
        moves = []
        if half == 0:
            cycle = [Syllable("S", "CSRR", rd=stamp, csr=CSR_CYCLE)]
            bundles = [list(bundle) for bundle in prefix] + [cycle] + bundles
            moves += [(cycle, s, None) for s in self.constants()]
            moves.append((cycle, Syllable("S", "MOVI", rd=address, imm=TIME_BASE), None))
            floor = cycle
            moves.append((backward_anchor,
                          located(imm("SW", stamp, address, 0), TIME_BASE, 4), floor))
        else:
            # The stamp between the two half-iterations follows the last
            # scatter of the half-iteration before and is stored in both words
            floor = None
            scatter = bundles[PERIOD * passes + 3]
            final = located(imm("VST", V_BETA + 7, R_BOUNDARY, 0),
                            BOUNDARY_BASE[other] + (self.windows + 1) * BOUNDARY_STRIDE, 16)
            time_address = TIME_BASE + 8 * half - 4
            moves += [self.boundary_pointer(bundles, other),
                      (scatter, Syllable("S", "CSRR", rd=stamp, csr=CSR_CYCLE), None),
                      (scatter, Syllable("S", "MOVI", rd=address, imm=time_address), None),
                      (backward_anchor, final, None)]
        moves += [(gather, s, floor) for s in forward]
        moves += [(backward_anchor, s, floor) for s in backward]
        if half > 0:
            moves += [(backward_anchor, located(imm("SW", stamp, address, 1), time_address, 4),
                       None),
                      (backward_anchor, located(imm("SW", stamp, address, 0), time_address + 4,
                                                4), None)]
        return compact(bundles, moves)

    def constants(self):
        """Registers that hold the same value in every half-iteration: the
        ring descriptors and the metrics of state 0."""
        values = self.parameters(0)
        syllables = []
        for bundle in li(R_ALPHA_STORE + 1, values[R_ALPHA_STORE + 1]):
            syllables += bundle
        syllables += [Syllable("S", "ADDI", rd=R_ALPHA_LOAD + 1, rs1=R_ALPHA_STORE + 1, imm=0),
                      Syllable("S", "ADDI", rd=R_PAIR_LOAD + 1, rs1=R_ALPHA_STORE + 1, imm=0),
                      Syllable("S", "MOVI", rd=R_TABLE_LANES, imm=START_BASE)]
        return syllables + [located(imm("VLD", V_START, R_TABLE_LANES, 0), START_BASE, 16)]

    def final_region(self):
        """Phase n of the last half-iteration, its last scatter and boundary
        store, and the CYCLE stamp after it."""
        decoder = (turbo_decode.HALF_ITERATIONS - 1) % 2
        passes = self.passes
        timed = [(time - PERIOD, s)
                 for time, s in self.edge_ops(1, self.windows * passes - 1, decoder)]
        for pass_index in range(passes):
            start = PERIOD * pass_index
            timed += [(start + time, s)
                      for time, s in self.served_ops(self.windows, pass_index, decoder)]
        end = PERIOD * passes + 1
        bundles = [[] for _ in range(end)]
        for time, syllable in timed:
            bundles[time].append(syllable)
        stamp, address = R_BACKWARD + 4, R_BACKWARD + 5
        time_address = TIME_BASE + 8 * (turbo_decode.HALF_ITERATIONS - 1) + 4
        bundles += [[Syllable("S", "MOVI", rd=address, imm=time_address)],
                    [imm("VST", V_BETA + 7, R_BOUNDARY, 0)],
                    [Syllable("S", "CSRR", rd=stamp, csr=CSR_CYCLE)],
                    [imm("SW", stamp, address, 0)]]
        return compact(bundles, [self.boundary_pointer(bundles, decoder)])

    def boundary_pointer(self, bundles, decoder):
        """Move of the MOVI that points phase n's boundary store at entry n,
        since phase n loads no boundary metrics for a next phase."""
        store = next(bundle for bundle in bundles
                     if any(s.name == "VST" and getattr(s, "op", None) == ("VSTB", None)
                            for s in bundle))
        value = BOUNDARY_BASE[decoder] + self.windows * BOUNDARY_STRIDE
        return store, Syllable("S", "MOVI", rd=R_BOUNDARY, imm=value), None

    # --- program -----------------------------------------------------------------------
    def phase_loop(self, decoder):
        """Outer LOOPI bundle and the loop body of phases 1 to n - 1, with the
        loop setups and the bundle that ends both loops."""
        peeled = self.body(True, decoder)
        inner = self.body(False, decoder) if self.passes > 1 else []
        outer = Syllable("S", "LOOPI", loop=0, count=self.windows - 1, end=0)
        loops = [(outer, peeled[-1] if not inner else inner[-1])]
        if inner:
            setup = Syllable("S", "LOOPI", loop=1, count=self.passes - 1, end=0)
            peeled[-1].append(setup)
            loops.append((setup, inner[-1]))
        return [[outer]] + peeled + inner, loops

    def program(self):
        """All bundles, with loop setups resolved, ending at the self-jump."""
        bundles = []
        loops = []
        for half in range(turbo_decode.HALF_ITERATIONS):
            bundles += self.region(half, self.tail_metrics() if half == 0 else ())
            body, body_loops = self.phase_loop(half % 2)
            bundles += body
            loops += body_loops
        bundles += self.final_region()
        setup, body = self.decisions()
        bundles += setup
        decisions = Syllable("S", "LOOPI", loop=0, count=self.size // 8, end=0)
        bundles.append([decisions])
        loops.append((decisions, body[-1]))
        bundles += body
        bundles.append([Syllable("S", "J", offset=0)])
        self.labels = {"end": len(bundles) - 1}

        # Each loop ends after its last body bundle
        addresses = bundle_addresses(bundles)
        place = {id(bundle): index for index, bundle in enumerate(bundles)}
        where = {id(s): index for index, bundle in enumerate(bundles) for s in bundle}
        for setup_syllable, last_bundle in loops:
            end_index = place[id(last_bundle)] + 1
            setup_index = where[id(setup_syllable)]
            setup_syllable.fields["end"] = (addresses[end_index] - addresses[setup_index]) // 4
        for bundle in bundles:
            assert bundle, "empty bundle"
            scalar = [s for s in bundle if s.slot == "S"]
            assert len(scalar) <= 1, f"two scalar syllables: {bundle}"
        return bundles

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
# Compaction of straight-line code
# -----------------------------------------------------------------------------
# Setup syllables are moved up from the bundle they must precede into the
# earliest bundle that their operands, the slot rules and the ordering of
# the engines allow. Loads of the setup read only the tables, the boundary
# arrays and the metrics of state 0, which no moved-over store writes.
LATENCY = {"S": 1, "V0": 2, "V1": 2, "LOAD": 4}
LOADS = ("LH", "LW", "LD", "VLD", "VLDQ")
ACCESSES = ("LH", "LW", "LD", "VLD", "SB", "SW", "SD", "VST")
SLOT_LIMIT = {"S": 1, "LS": 2, "V0": 1, "V1": 1}


def usage(syllable):
    """(registers read, {register written: latency}) of a syllable. Engines
    count as registers q0 and q1, and a scatter as a write of 'scatter',
    which the CYCLE read of a stamp may not move above."""
    reads = set(kernel_sim.Machine.sources(None, syllable))
    writes = {}
    f = syllable.fields
    name = syllable.name
    if syllable.slot == "LS" and name in ("VLDQ", "VSTQ", "QSETB", "QSETP", "QSETH"):
        reads.add(("q", f["q"]))
        writes[("q", f["q"])] = 1
        if name == "VLDQ":
            writes[("v", f["t"])] = LATENCY["LOAD"]
        if name == "VSTQ":
            writes[("scatter", 0)] = 0
    elif syllable.slot == "LS":
        if name in ("LH", "LW", "LD"):
            writes[("r", f["rt"])] = LATENCY["LOAD"]
        if name == "LD":
            writes[("r", f["rt"] + 1)] = LATENCY["LOAD"]
        if name == "VLD":
            writes[("v", f["rt"])] = LATENCY["LOAD"]
        writes[("r", f["rb"])] = 1
    elif name in ("ADDPK", "ADDM", "ADDI", "MOVI", "MOVHI", "CSRR", "PGET"):
        writes[("r", f["rd"])] = 1
        if name == "CSRR":
            reads.add(("scatter", 0))
    elif name == "VEXTR":
        writes[("r", f["vd"])] = LATENCY[syllable.slot]
    elif syllable.slot in ("V0", "V1"):
        writes[("v", f["vd"])] = LATENCY[syllable.slot]
    return reads, writes


def fits(bundle, before, syllable):
    """True when syllable may join bundle under the bundle rules, without a
    DTCM access in the bundle after a scatter and without sharing a bank
    with another access of the bundle."""
    if sum(s.slot == syllable.slot for s in bundle) >= SLOT_LIMIT[syllable.slot]:
        return False
    qpp_access = any(s.name in ("VLDQ", "VSTQ") for s in bundle)
    if syllable.name in ACCESSES and qpp_access:
        return False
    if syllable.name in ACCESSES and before is not None and \
            any(s.name == "VSTQ" for s in before):
        return False
    if syllable.name.startswith("QSET") and any(
            s.slot == "LS" and s.name in ("VLDQ", "VSTQ", "QSETB", "QSETP", "QSETH")
            and s.fields["q"] == syllable.fields["q"] for s in bundle):
        return False
    if syllable.name in ACCESSES:
        banks = banks_of(*syllable.address)
        for other in bundle:
            if other.name not in ACCESSES:
                continue
            if not hasattr(other, "address") or banks & banks_of(*other.address):
                return False
    _, writes = usage(syllable)
    for other in bundle:
        if set(usage(other)[1]) & set(writes):
            return False
    return True


def compact(bundles, moves):
    """Places each (anchor, syllable, floor) of moves, in order, in the
    earliest bundle before the anchor bundle that its dependencies allow and
    that is not above the floor bundle, or in a new bundle just before the
    anchor. Returns the bundles without the empty ones."""
    bundles = list(bundles)
    for anchor, syllable, floor in moves:
        index = next(position for position, bundle in enumerate(bundles) if bundle is anchor)
        earliest = 0
        if floor is not None:
            earliest = next(position for position, bundle in enumerate(bundles)
                            if bundle is floor) + 1
        reads, writes = usage(syllable)
        for position in range(index):
            for other in bundles[position]:
                other_reads, other_writes = usage(other)
                for register, latency in other_writes.items():
                    if register in reads:
                        earliest = max(earliest, position + latency)
                    if register in writes:
                        earliest = max(earliest, position + max(1, latency - writes[register] + 1))
                if set(writes) & other_reads:
                    earliest = max(earliest, position)
        for position in range(earliest, index):
            before = bundles[position - 1] if position > 0 else None
            if fits(bundles[position], before, syllable):
                bundles[position].append(syllable)
                break
        else:
            bundles.insert(index, [syllable])
    return [bundle for bundle in bundles if bundle]

# -----------------------------------------------------------------------------
# Schedule search
# -----------------------------------------------------------------------------
# The record layout is the one of the conflict-free layouts drawn by
# layout_search() whose consecutive bundles share the fewest banks. A bank
# that two bundles in a row use is a bank that a waiting host beat, which
# the arbiter serves next, takes from the second of them.
SIZES = (40, 1008, 1024, 6144)
LAYOUT_SEED = 11
RECORD_LAYOUT = ((0, 32, 64, 160, 112, 176, 80, 48), (24, 16, 96, 144))


def fitting(times, layout, sizes=SIZES):
    kernels = [DecodeKernel(size, times, layout) for size in sizes]
    return all(k.increments_fit() and not k.bank_conflicts() for k in kernels)


def plan():
    """First timetable and the record layout, which must have no bank
    conflict and fitting increments at every size."""
    times = solve_times(1)[0]
    layout = Layout(*RECORD_LAYOUT)
    if not fitting(times, layout):
        raise RuntimeError("the record layout has a bank conflict or an unfit increment")
    return times, layout


def shared_banks(kernel):
    """Banks that consecutive bundles of two passes of the body share, the
    scatter, the bundle after it and the gather counting as all eight."""
    closed = {0, 1, GATHER_TIME % PERIOD}
    sequence = []
    for issue in (2 * kernel.passes + 2, 2 * kernel.passes + 3):
        for slot in range(PERIOD):
            banks = set(range(8)) if slot in closed else set()
            for (name, index), time in kernel.times.items():
                if time % PERIOD == slot and slot not in closed:
                    window, pass_index = divmod(issue - time // PERIOD, kernel.passes)
                    size = 16 if name in ("VSTA", "VLDA") else 8
                    banks |= banks_of(kernel.stream_address(name, index, window, pass_index),
                                      size)
            sequence.append(banks)
    return sum(len(sequence[i] & sequence[(i + 1) % len(sequence)])
               for i in range(len(sequence)))


def layout_search(tries=60000):
    """Conflict-free record layouts of the first timetable, drawn from
    LAYOUT_SEED, as (shared banks at K = 1,024, alpha offsets, pair offsets),
    fewest shared banks first."""
    times = solve_times(1)[0]
    found = set()
    for layout in layout_candidates(random.Random(LAYOUT_SEED), tries):
        if (layout.alpha, layout.pair) not in found and fitting(times, layout):
            found.add((shared_banks(DecodeKernel(1024, times, layout)), layout.alpha,
                       layout.pair))
    return sorted(found)
