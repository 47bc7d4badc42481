# =============================================================================
# kernel.py : turbo half-iteration program, layout and bundle executor
# =============================================================================
"""The half-iteration kernel as a table of bundles and its DTCM layout."""

import numpy as np

import qpp
import turbo_fixed as fixed
from syllable import Syllable

# -----------------------------------------------------------------------------
# DTCM layout (byte addresses)
# -----------------------------------------------------------------------------
PARAM_BASE = 0x0100      # twelve pointer words loaded into r0 to r11
TIME_BASE = 0x0140       # start and end cycle counts
ALPHA_START = 0x0150     # forward metrics of step 0
INPUT_BASE = 0x1000      # {Lp, Ls} words in step order
APRIORI_BASE = 0x3000    # extrinsic of the other decoder, gathered by QPP
EXTRINSIC_BASE = 0x3C00  # extrinsic output, with scratch below
BOUNDARY_BASE = 0x4810   # backward metrics at the window boundaries
RECORD_BASE = 0x10000    # alpha and {Lp, Lsa} records of window 0

PASS_STEPS = 8
BOUNDARY_STRIDE = 64
RECORD_BYTES = 192       # three times the bank stride, so banks repeat a pass

# Byte offsets in a pass record of the alpha of each step and of each
# {Lp, Lsa} pair, chosen with the bundle pairs so that the two load-store
# syllables of a bundle never share a bank
ALPHA_OFFSET = (40, 8, 56, 104, 72, 168, 120, 24)
PAIR_OFFSET = (152, 184, 88, 0)

# -----------------------------------------------------------------------------
# Registers
# -----------------------------------------------------------------------------
R_JUMP = 0       # record pointer step at a window change
R_PAIR_LOAD = 1  # backward {Lp, Lsa} loads
R_GATHER = 2     # a-priori gather, with its descriptor in r3
R_INCREMENT = 4  # QPP byte increment
R_QPP_STEP = 5   # {modulus, increment step} for ADDM
R_INPUT = 6
R_RECORD = 7     # forward alpha and {Lp, Lsa} stores
R_ALPHA_LOAD = 8
R_EXTRINSIC = 9
R_BOUNDARY_STORE = 10
R_BOUNDARY_LOAD = 11
R_APRIORI = 12   # four registers
R_BACKWARD = 16  # eight registers, {Lp, Lsa} of the backward steps
R_FORWARD = 24   # eight registers, {Lp, Ls} then {Lp, Lsa} of the forward steps

V_ALPHA = 0      # ring of eight forward metrics
V_BETA = 8       # ring of eight backward metrics
V_LOADED = 16    # alpha reloaded for the extrinsic
V_EXTRINSIC = 24
V_BOUNDARY = 25

CSR_CYCLE = 0x001

# -----------------------------------------------------------------------------
# Pass schedule
# -----------------------------------------------------------------------------
# Each entry is (bundle slot 0..18, operation, index, stage). Stage -1 runs
# for the next pass and stage +1 for the previous one.
BODY_BUNDLES = 19

# Load-store operations by time relative to the start of their own pass.
# The bundle slot is the time modulo 19 and the stage its quotient, so a time
# below 0 issues in the previous pass and one of 19 or more in the next.
# With f1 = -1 mod 32 and f2 = 0 mod 32 the gather bank of step 8j + f is
# fixed by f and steps down two banks a pass, so every LH shares its bundle
# with an 8-byte access of the other bank parity, or with the extrinsic store,
# which steps down in the same way.
LOAD_STORE_TIMES = {
    ("LH", 0): -8, ("LH", 1): -6, ("LH", 2): -4, ("LH", 3): 1,
    ("LH", 4): 3, ("LH", 5): 5, ("LH", 6): 7, ("LH", 7): 9,
    ("LDIN", 0): -6, ("LDIN", 1): -5, ("LDIN", 2): 3, ("LDIN", 3): 4,
    ("VSTA", 0): 2, ("VSTA", 1): 4, ("VSTA", 2): 6, ("VSTA", 3): 8,
    ("VSTA", 4): 10, ("VSTA", 5): 17, ("VSTA", 6): 18, ("VSTA", 7): 19,
    ("SD", 0): 5, ("SD", 1): 9, ("SD", 2): 11, ("SD", 3): 16,
    ("VLDA", 0): -5, ("VLDA", 1): -2, ("VLDA", 2): 0, ("VLDA", 3): -7,
    ("VLDA", 4): 6, ("VLDA", 5): 2, ("VLDA", 6): 8, ("VLDA", 7): 10,
    ("LDBK", 0): -4, ("LDBK", 1): -7, ("LDBK", 2): -3, ("LDBK", 3): 7,
    ("VSTE", 0): 20,
    ("SPARE", 0): 18,
}


def schedule():
    """(bundle slot 0..18, operation, index, stage) of every syllable."""
    entries = [
        *[(2 * step, "ADDPK", step, 0) for step in range(8)],
        *[(2 * step, "VACSB", step, 0) for step in range(8)],
        *[(2 * step + 1, "VACSF", step, 0) for step in range(8)],
        *[(2 * step + 2, "VEXT", step, 0) for step in range(8)],
    ]
    for (name, index), time in LOAD_STORE_TIMES.items():
        entries.append((time % BODY_BUNDLES, name, index, time // BODY_BUNDLES))
    return entries


def backward_register(step):
    """Scalar register with {Lp, Lsa} of backward step b (forward step 7 - b)."""
    pair = step // 2
    return R_BACKWARD + 2 * pair + (1 if step % 2 == 0 else 0)


class Kernel:
    def __init__(self, size=1024, window=fixed.WINDOW, decoder=1):
        self.size = size
        self.window = window
        self.windows = size // window
        self.passes = window // PASS_STEPS
        assert self.windows * window == size and self.passes * PASS_STEPS == window
        coefficients = qpp.COEFFICIENTS[size][1 if decoder == 0 else 0]
        self.f1, self.f2 = coefficients
        self.stride = self.passes - 1
        self.records_per_window = self.passes * RECORD_BYTES

    # --- record addresses -----------------------------------------------------
    def alpha_offset(self, step):
        return ALPHA_OFFSET[step]

    def pair_offset(self, pair):
        return PAIR_OFFSET[pair]

    def record(self, window, index):
        return RECORD_BASE - self.records_per_window * window + RECORD_BYTES * index

    # --- streams ----------------------------------------------------------------
    def store_order(self):
        """Forward stores of a body in bundle order: (slot, name, index, stage)."""
        return sorted(entry for entry in schedule() if entry[1] in ("VSTA", "SD"))

    def store_offset(self, name, index):
        return self.alpha_offset(index) if name == "VSTA" else self.pair_offset(index)

    def pass_change(self):
        """Position in store_order of the last store of the previous pass."""
        order = self.store_order()
        stages = [stage for _, _, _, stage in order]
        last = max(position for position, stage in enumerate(stages) if stage == 1)
        assert all(stage == 1 for stage in stages[:last + 1])
        assert all(stage == 0 for stage in stages[last + 1:])
        assert order[last][1] == "VSTA", "the window jump needs a register increment"
        return last

    def store_increments(self, peeled):
        order = self.store_order()
        change = self.pass_change()
        increments = {}
        for position, (slot, name, index, stage) in enumerate(order):
            following = order[(position + 1) % len(order)]
            step = self.store_offset(following[1], following[2]) - self.store_offset(name, index)
            if position == change:
                step += self.window_jump() if peeled else RECORD_BYTES
            increments[(name, index)] = step
        return increments

    def window_jump(self):
        return -RECORD_BYTES * (2 * self.passes - 1)

    def load_order(self, names):
        loads = [(slot, name, index, stage) for slot, name, index, stage in schedule()
                 if name in names]
        return sorted(loads)

    def load_address(self, name, index, stage):
        # Offset within the record of the pass being read (stage -1 reads the
        # pass after the current one, which lies one record lower)
        shift = RECORD_BYTES if stage < 0 else 0
        if name == "VLDA":
            return self.alpha_offset(7 - index) - shift
        return self.pair_offset(3 - index) - shift

    def load_increments(self, names):
        order = self.load_order(names)
        increments = {}
        for position, (slot, name, index, stage) in enumerate(order):
            following = order[(position + 1) % len(order)]
            step = self.load_address(following[1], following[2], following[3]) \
                - self.load_address(name, index, stage)
            if position == len(order) - 1:
                step -= RECORD_BYTES
            increments[(name, index)] = step
        return increments

    # --- syllables --------------------------------------------------------------
    def syllable(self, name, index, variant):
        peeled = variant == "peeled"
        if name == "ADDPK":
            return Syllable("S", "ADDPK", rd=R_FORWARD + index, rs1=R_FORWARD + index,
                            rs2=R_APRIORI + index % 4)
        if name == "ADDM":
            return Syllable("S", "ADDM", rd=R_INCREMENT, rs1=R_INCREMENT, rs2=R_QPP_STEP)
        if name == "VACSF":
            return Syllable("V1", "VACSF", vd=V_ALPHA + index, va=V_ALPHA + (index - 1) % 8,
                            vb=R_FORWARD + index)
        if name in ("VACSB", "VEXT"):
            previous = V_BETA + (index - 1) % 8
            scalar = backward_register(index)
            alpha = V_LOADED + index
            if peeled and index == 0:
                previous = V_BOUNDARY
            # The first two backward steps of a window read the records that
            # the forward recursion is still storing, so the peeled pass takes
            # their {Lp, Lsa} and alpha from the forward registers instead.
            if peeled and index < 2:
                scalar = R_FORWARD + 7 - index
                alpha = V_ALPHA + 6 - index
            if name == "VACSB":
                return Syllable("V1", "VACSB", vd=V_BETA + index, va=previous, vb=scalar)
            return Syllable("V0", "VEXT", vd=V_EXTRINSIC, va=alpha, vb=previous,
                            f4=scalar - 16, pred=7 - index)
        if name == "LH":
            return Syllable("LS", "LH", rt=R_APRIORI + index % 4, rb=R_GATHER, mode="CIRC",
                            ri=R_INCREMENT)
        if name == "LDIN":
            return Syllable("LS", "LD", rt=R_FORWARD + 2 * index, rb=R_INPUT, mode="IMM", imm=1)
        if name in ("VSTA", "SD"):
            step = self.store_increments(peeled)[(name, index)]
            if name == "VSTA":
                source = V_ALPHA + (index - 1) % 8
                change = self.store_order()[self.pass_change()]
                if peeled and (name, index) == change[1:3]:
                    return Syllable("LS", "VST", rt=source, rb=R_RECORD, mode="REG", ri=R_JUMP)
                return Syllable("LS", "VST", rt=source, rb=R_RECORD, mode="IMM",
                                imm=step // 16)
            assert step % 8 == 0
            return Syllable("LS", "SD", rt=R_FORWARD + 2 * index, rb=R_RECORD, mode="IMM",
                            imm=step // 8)
        if name == "VLDA":
            step = self.load_increments(("VLDA",))[(name, index)]
            return Syllable("LS", "VLD", rt=V_LOADED + index, rb=R_ALPHA_LOAD, mode="IMM",
                            imm=step // 16)
        if name == "LDBK":
            step = self.load_increments(("LDBK",))[(name, index)]
            return Syllable("LS", "LD", rt=R_BACKWARD + 2 * index, rb=R_PAIR_LOAD, mode="IMM",
                            imm=step // 8)
        if name == "VSTE":
            jump = (4 * self.window - 16) // 16 if peeled else -1
            return Syllable("LS", "VST", rt=V_EXTRINSIC, rb=R_EXTRINSIC, mode="IMM", imm=jump)
        if name == "SPARE":
            # Inner passes store their last backward metrics, 64 bytes apart so
            # the slot keeps its banks. The peeled pass loads the start metrics
            # of the next window.
            if peeled:
                return Syllable("LS", "VLD", rt=V_BOUNDARY, rb=R_BOUNDARY_LOAD, mode="IMM",
                                imm=self.stride * BOUNDARY_STRIDE // 16)
            return Syllable("LS", "VST", rt=V_BETA + 7, rb=R_BOUNDARY_STORE, mode="IMM",
                            imm=BOUNDARY_STRIDE // 16)
        raise ValueError(name)

    def body(self, variant, stages=(-1, 0, 1)):
        bundles = [[] for _ in range(BODY_BUNDLES)]
        for slot, name, index, stage in schedule():
            if stage not in stages:
                continue
            bundles[slot].append(self.syllable(name, index, variant))
            if name == "LH":
                bundles[slot].append(self.syllable("ADDM", index, variant))
        return bundles

    # --- parameters -------------------------------------------------------------
    def parameters(self):
        first, qpp_step = qpp.byte_increments(self.size, self.f1, self.f2)
        first_record = self.record(-1, self.passes - 1)
        stores = self.store_increments(True)
        values = {
            R_JUMP: stores[self.store_order()[self.pass_change()][1:3]],
            R_PAIR_LOAD: first_record + self.first_load_offset(("LDBK",)),
            R_GATHER: APRIORI_BASE,
            R_GATHER + 1: (2 * self.size) << 16 | (APRIORI_BASE & 0xFFFF),
            R_INCREMENT: first,
            R_QPP_STEP: qpp_step,
            R_INPUT: INPUT_BASE,
            R_RECORD: self.first_store_address(),
            R_ALPHA_LOAD: first_record + self.first_load_offset(("VLDA",)),
            R_EXTRINSIC: EXTRINSIC_BASE - 4 * self.window,
            R_BOUNDARY_STORE: BOUNDARY_BASE,
            R_BOUNDARY_LOAD: self.boundary_slot(0),
        }
        return [values[register] & 0xFFFFFFFF for register in range(12)]

    def first_load_offset(self, names):
        # The prologue issues the stage -1 loads, which read the first pass
        first = [entry for entry in self.load_order(names) if entry[3] < 0][0]
        return self.load_address(first[1], first[2], 0)

    def first_store_address(self):
        # The first store of the run is the pass change of the first peeled
        # pass, which stores a pass before window 0
        first = self.store_order()[0]
        return self.record(-1, self.passes - 1) + self.store_offset(first[1], first[2])

    def boundary_slot(self, window):
        """Address of the backward start metrics of a window. The last inner
        pass of phase t stores the metrics of step (t - 1) W, which start
        window t - 2 in the next run of the same decoder."""
        return BOUNDARY_BASE + BOUNDARY_STRIDE * ((self.passes - 1) * (window + 2)
                                                  + self.passes - 2)

    # --- program ------------------------------------------------------------------
    def program(self):
        """Bundles of the whole kernel, ending with the self-jump at 'end'."""
        setup = [
            [Syllable("S", "CSRR", rd=15, csr=CSR_CYCLE)],
            [Syllable("S", "MOVI", rd=12, imm=PARAM_BASE)],
            [Syllable("S", "MOVI", rd=13, imm=PARAM_BASE + 8)],
            [Syllable("S", "MOVI", rd=14, imm=TIME_BASE),
             Syllable("LS", "LD", rt=0, rb=12, mode="IMM", imm=2),
             Syllable("LS", "LD", rt=2, rb=13, mode="IMM", imm=2)],
            [Syllable("LS", "LD", rt=4, rb=12, mode="IMM", imm=2),
             Syllable("LS", "LD", rt=6, rb=13, mode="IMM", imm=2)],
            [Syllable("LS", "LD", rt=8, rb=12, mode="IMM", imm=2),
             Syllable("LS", "LD", rt=10, rb=13, mode="IMM", imm=2)],
            [Syllable("LS", "SW", rt=15, rb=14, mode="IMM", imm=4)],
            [Syllable("LS", "VLD", rt=V_ALPHA + 7, rb=14, mode="IMM", imm=0)],
        ]
        prologue = [bundle for bundle in self.body("inner", stages=(-1,)) if bundle]
        peeled = self.body("peeled")
        inner = self.body("inner")
        epilogue = [[self.syllable("VSTE", 0, "inner")]]
        finish = [
            [Syllable("S", "CSRR", rd=12, csr=CSR_CYCLE)],
            [Syllable("S", "MOVI", rd=13, imm=TIME_BASE + 4)],
            [Syllable("LS", "SW", rt=12, rb=13, mode="IMM", imm=0)],
            [Syllable("S", "J", offset=0)],
        ]
        bundles = setup + prologue + peeled + inner + epilogue + finish
        assert all(bundles), "empty bundle"

        # Loop setup in the last prologue bundle and the last peeled bundle
        words = [len(bundle) for bundle in bundles]
        start_outer = len(setup) + len(prologue)
        start_inner = start_outer + BODY_BUNDLES
        end_bundle = start_inner + BODY_BUNDLES

        def address(index):
            return 4 * sum(words[:index])

        def add_loop(bundle_index, loop, count):
            bundles[bundle_index].append(None)
            words[bundle_index] += 1
            end = (address(end_bundle) - address(bundle_index)) // 4
            bundles[bundle_index][-1] = Syllable("S", "LOOPI", loop=loop, count=count, end=end)

        add_loop(start_outer - 1, 0, self.windows + 1)
        add_loop(start_inner - 1, 1, self.passes - 1)
        # The end offsets moved with the two added syllables, so recompute them
        for bundle_index in (start_outer - 1, start_inner - 1):
            syllable = bundles[bundle_index][-1]
            syllable.fields["end"] = (address(end_bundle) - address(bundle_index)) // 4
        self.labels = {"outer": start_outer, "inner": start_inner, "end": len(bundles) - 1}
        return bundles

    def words(self, bundles):
        out = []
        for bundle in bundles:
            assert 1 <= len(bundle) <= 5
            for position, syllable in enumerate(bundle):
                out.append(syllable.encode(position == len(bundle) - 1))
        return out

    # --- DTCM image -------------------------------------------------------------
    def image(self, systematic, parity, apriori_source, boundary):
        """Word image {address: value} of one frame's inputs."""
        image = {}

        def put16(address, value):
            word = address & ~3
            shift = 8 * (address & 2)
            old = image.get(word, 0)
            image[word] = (old & ~(0xFFFF << shift)) | ((int(value) & 0xFFFF) << shift)

        def put_vector(address, lanes):
            for lane, value in enumerate(lanes):
                put16(address + 2 * lane, value)

        for index, value in enumerate(self.parameters()):
            image[PARAM_BASE + 4 * index] = value
        image[TIME_BASE] = 0
        image[TIME_BASE + 4] = 0
        put_vector(ALPHA_START, fixed.start_metrics(1)[0])
        padded = self.size + self.window + PASS_STEPS
        for step in range(padded):
            inside = step < self.size
            put16(INPUT_BASE + 4 * step, systematic[step] if inside else 0)
            put16(INPUT_BASE + 4 * step + 2, parity[step] if inside else 0)
        for step in range(self.size):
            put16(APRIORI_BASE + 2 * step, apriori_source[step])
        for address in range(EXTRINSIC_BASE - 4 * self.window, EXTRINSIC_BASE + 2 * self.size, 4):
            image[address] = 0
        for address in range(BOUNDARY_BASE, self.boundary_slot(self.windows + 1) + 16, 4):
            image[address] = 0
        for window in range(self.windows):
            put_vector(self.boundary_slot(window), boundary[window])
        for address in range(self.record(self.windows, 0), self.record(-1, 0)
                             + self.records_per_window, 4):
            image[address] = 0
        return image
