# =============================================================================
# kernel_sim.py : bundle executor for the turbo kernel
# =============================================================================
"""Runs a bundle list with the ISA semantics of the operations the turbo
kernels use, the QPP engines included, and estimates its cycles from the
informative latencies and the DTCM bank rules."""

import numpy as np

import qpp
import turbo_fixed as fixed

DTCM_BYTES = 128 * 1024
LATENCY = {"S": 1, "V0": 2, "V1": 2, "LOAD": 4}
BANK_BYTES = 8
BANKS = 8
ALL_BANKS = frozenset(range(BANKS))
ACCESS_BYTES = {"LH": 2, "LW": 4, "LD": 8, "VLD": 16, "SB": 1, "SW": 4, "SD": 8, "VST": 16}
QPP_ACCESSES = ("VLDQ", "VSTQ")
QPP_SETUPS = ("QSETB", "QSETP", "QSETH")
ENGINE_BITS = 13


class QppFault(Exception):
    pass


class Engine:
    def __init__(self):
        self.base = 0
        self.size = 0
        self.step = 0
        self.lanes = np.zeros(8, dtype=np.int64)
        self.increments = np.zeros(8, dtype=np.int64)

    def addresses(self):
        if self.base & 1:
            raise QppFault(f"misaligned BASE {self.base:#x}")
        residues = set()
        for lane in self.lanes:
            if lane >= self.size or int(lane) % 8 in residues:
                raise QppFault(f"invalid lanes {list(self.lanes)} for K {self.size}")
            residues.add(int(lane) % 8)
        return [(self.base + 8 * int(lane)) & 0xFFFFFFFF for lane in self.lanes]

    def advance(self):
        self.lanes, self.increments = qpp.engine_step(self.size, self.step, self.lanes,
                                                      self.increments)


def sext16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


def operand(value):
    """{Lp, Lsa} halves of a turbo scalar operand."""
    return sext16(value), sext16(value >> 16)


class Machine:
    def __init__(self, image):
        self.memory = bytearray(DTCM_BYTES)
        for address, value in image.items():
            self.memory[address:address + 4] = int(value & 0xFFFFFFFF).to_bytes(4, "little")
        self.r = [0] * 32
        self.v = [np.zeros(8, dtype=np.int64) for _ in range(32)]
        self.ready_r = [0] * 32
        self.ready_v = [0] * 32
        self.ready_p = [0] * 8
        self.loops = [None, None]
        self.p = [0xFF] + [0] * 7
        self.engines = [Engine(), Engine()]
        self.cycle = 0
        self.bank_conflicts = 0
        self.scatter_holds = 0
        self.stall_cycles = 0
        self.held = False
        self.stamps = []

    # --- memory ---------------------------------------------------------------
    def read(self, address, size):
        assert 0 <= address and address + size <= DTCM_BYTES, f"read at {address:#x}"
        return int.from_bytes(self.memory[address:address + size], "little")

    def write(self, address, size, value):
        assert 0 <= address and address + size <= DTCM_BYTES, f"write at {address:#x}"
        self.memory[address:address + size] = (value & ((1 << (8 * size)) - 1)).to_bytes(
            size, "little")

    def vector_at(self, address):
        return np.array([sext16(self.read(address + 2 * lane, 2)) for lane in range(8)],
                        dtype=np.int64)

    # --- execution ------------------------------------------------------------
    def run(self, bundles, addresses, max_bundles=200000):
        index_of = {address: index for index, address in enumerate(addresses)}
        pc = 0
        executed = 0
        while True:
            bundle = bundles[pc]
            executed += 1
            assert executed < max_bundles, "bundle limit"
            if len(bundle) == 1 and bundle[0].name == "J" and bundle[0].fields["offset"] == 0:
                return executed
            issue = self.issue_cycle(bundle)
            self.cycle = issue
            fall = addresses[pc] + 4 * len(bundle)
            setup = self.execute(bundle, addresses[pc], fall, index_of)
            self.cycle = issue + 1
            if setup is not None:
                pc = setup
                continue
            pc = self.loop_back(fall, index_of)

    def loop_back(self, fall, index_of):
        for loop in (1, 0):
            state = self.loops[loop]
            if state is None or not state["active"] or fall != state["end"]:
                continue
            if state["count"] > 1:
                state["count"] -= 1
                return index_of[state["start"]]
            state["count"] = 0
            state["active"] = False
        return index_of[fall]

    def issue_cycle(self, bundle):
        earliest = self.cycle
        for syllable in bundle:
            for kind, register in self.sources(syllable):
                ready = {"r": self.ready_r, "v": self.ready_v, "p": self.ready_p}[kind][register]
                earliest = max(earliest, ready)
        self.stall_cycles += earliest - self.cycle
        banks = [self.banks(s) for s in bundle if s.slot == "LS"]
        banks = [b for b in banks if b]
        if len(banks) == 2 and banks[0] & banks[1]:
            self.bank_conflicts += 1
            self.stall_cycles += 1
            earliest += 1
        # The halfword writes of a scatter hold every bank for a second
        # cycle, so an access in the next bundle waits a cycle
        if self.held and banks and earliest == self.cycle:
            self.scatter_holds += 1
            self.stall_cycles += 1
            earliest += 1
        self.held = any(s.name == "VSTQ" for s in bundle)
        return earliest

    def banks(self, syllable):
        if syllable.name in QPP_ACCESSES:
            return ALL_BANKS
        if syllable.name not in ACCESS_BYTES:
            return frozenset()
        f = syllable.fields
        address = self.r[f["rb"]]
        size = ACCESS_BYTES[syllable.name]
        first = address // BANK_BYTES
        last = (address + size - 1) // BANK_BYTES
        return {bank % BANKS for bank in range(first, last + 1)}

    def sources(self, syllable):
        f = syllable.fields
        name = syllable.name
        if name in ("ADDPK", "ADDM"):
            return [("r", f["rs1"]), ("r", f["rs2"])]
        if name == "ADDI":
            return [("r", f["rs1"])]
        if name == "MOVHI":
            return [("r", f["rd"])]
        if name == "QSETB":
            return [("r", f["rs1"]), ("r", f["rs2"])]
        if name in ("QSETP", "QSETH", "VSTQ"):
            return [("v", f["t"])]
        if name == "VLDQ":
            return []
        if name == "PGET":
            return [("p", f["pa"])]
        if syllable.slot == "LS":
            out = [("r", f["rb"])]
            if f["mode"] == "CIRC":
                out.append(("r", f["rb"] + 1))
                if "ri" in f:
                    out.append(("r", f["ri"]))
            if f["mode"] == "REG":
                out.append(("r", f["ri"]))
            if name == "SD":
                out += [("r", f["rt"]), ("r", f["rt"] + 1)]
            if name in ("SW", "SB"):
                out.append(("r", f["rt"]))
            if name == "VST":
                out.append(("v", f["rt"]))
            return out
        if name in ("VACSF", "VACSB"):
            return [("v", f["va"]), ("r", f["vb"])]
        if name == "VEXT":
            return [("v", f["vd"]), ("v", f["va"]), ("v", f["vb"]), ("r", 16 + f["f4"])]
        if name == "VEXTR":
            return [("v", f["va"])]
        if name in ("VDILV", "VADDS", "VCMPLT"):
            return [("v", f["va"]), ("v", f["vb"])]
        if name == "VNEG":
            return [("v", f["va"])]
        return []

    def execute(self, bundle, address, fall, index_of):
        writes_r = []
        writes_v = []
        writes_p = []
        stores = []
        next_pc = None
        for syllable in bundle:
            f = syllable.fields
            name = syllable.name
            if name == "CSRR":
                writes_r.append((f["rd"], self.cycle, LATENCY["S"]))
                self.stamps.append(self.cycle)
            elif name == "MOVI":
                writes_r.append((f["rd"], f["imm"] & 0xFFFFFFFF, LATENCY["S"]))
            elif name == "MOVHI":
                value = (f["imm"] & 0xFFFF) << 16 | (self.r[f["rd"]] & 0xFFFF)
                writes_r.append((f["rd"], value, LATENCY["S"]))
            elif name == "ADDI":
                writes_r.append((f["rd"], (self.r[f["rs1"]] + f["imm"]) & 0xFFFFFFFF,
                                 LATENCY["S"]))
            elif name == "ADDPK":
                rs1 = self.r[f["rs1"]]
                low = int(fixed.sat16(sext16(rs1) + sext16(self.r[f["rs2"]])))
                writes_r.append((f["rd"], (rs1 & 0xFFFF0000) | (low & 0xFFFF), LATENCY["S"]))
            elif name == "ADDM":
                writes_r.append((f["rd"], qpp.addm(self.r[f["rs1"]], self.r[f["rs2"]]),
                                 LATENCY["S"]))
            elif name == "PGET":
                writes_r.append((f["rd"], self.p[f["pa"]], LATENCY["S"]))
            elif name == "LOOPI":
                start = fall
                self.loops[f["loop"]] = {"start": start, "end": address + 4 * f["end"],
                                         "count": f["count"], "active": f["count"] != 0}
                assert f["count"] != 0
                next_pc = index_of[start]
            elif name == "J":
                next_pc = index_of[address + 4 * f["offset"]]
            elif name in QPP_SETUPS:
                self.engine_setup(syllable)
            elif name in QPP_ACCESSES:
                self.engine_access(syllable, writes_v, stores)
            elif syllable.slot == "LS":
                self.memory_syllable(syllable, writes_r, writes_v, stores)
            elif name in ("VACSF", "VACSB"):
                lsa, lp = operand(self.r[f["vb"]])
                step = fixed.vacsf if name == "VACSF" else fixed.vacsb
                writes_v.append((f["vd"], step(self.v[f["va"]][None], np.array([lsa]),
                                               np.array([lp]))[0], LATENCY["V1"]))
            elif name == "VEXT":
                _, lp = operand(self.r[16 + f["f4"]])
                value = fixed.vext(self.v[f["va"]][None], self.v[f["vb"]][None],
                                   np.array([lp]))[0]
                merged = self.v[f["vd"]].copy()
                merged[f["pred"]] = value
                writes_v.append((f["vd"], merged, LATENCY["V0"]))
            elif name == "VEXTR":
                lane = int(self.v[f["va"]][f["f4"] & 7])
                writes_r.append((f["vd"], lane & 0xFFFFFFFF, LATENCY[syllable.slot]))
            elif name == "VDILV":
                half = f["f4"] & 1
                a, b = self.v[f["va"]], self.v[f["vb"]]
                value = np.concatenate([a[half::2], b[half::2]])
                writes_v.append((f["vd"], value, LATENCY["V1"]))
            elif name == "VADDS":
                value = fixed.sat16(self.v[f["va"]] + self.v[f["vb"]])
                writes_v.append((f["vd"], value, LATENCY[syllable.slot]))
            elif name == "VNEG":
                writes_v.append((f["vd"], fixed.sat16(-self.v[f["va"]]), LATENCY[syllable.slot]))
            elif name == "VCMPLT":
                bits = self.v[f["va"]] < self.v[f["vb"]]
                mask = int(sum(int(bit) << lane for lane, bit in enumerate(bits)))
                writes_p.append((f["vd"] & 7, mask, LATENCY[syllable.slot]))
            else:
                raise ValueError(name)
        for address_, size, value in stores:
            self.write(address_, size, value)
        registers = [register for register, _, _ in writes_r]
        assert len(registers) == len(set(registers)), f"two writes of one register: {bundle}"
        vectors = [register for register, _, _ in writes_v]
        assert len(vectors) == len(set(vectors)), f"two writes of one vector: {bundle}"
        for register, value, latency in writes_r:
            self.r[register] = value & 0xFFFFFFFF
            self.ready_r[register] = self.cycle + latency
        for register, value, latency in writes_v:
            self.v[register] = value
            self.ready_v[register] = self.cycle + latency
        for register, value, latency in writes_p:
            if register != 0:
                self.p[register] = value
            self.ready_p[register] = self.cycle + latency
        return next_pc

    def engine_setup(self, syllable):
        f = syllable.fields
        engine = self.engines[f["q"]]
        if syllable.name == "QSETB":
            engine.base = self.r[f["rs1"]]
            engine.size = self.r[f["rs2"]] & 0x1FFF
            engine.step = (self.r[f["rs2"]] >> 16) & 0x1FFF
        elif syllable.name == "QSETP":
            engine.lanes = self.v[f["t"]] & 0x1FFF
        else:
            engine.increments = self.v[f["t"]] & 0x1FFF

    def engine_access(self, syllable, writes_v, stores):
        f = syllable.fields
        assert f.get("pred", 0) == 0
        engine = self.engines[f["q"]]
        addresses = engine.addresses()
        if syllable.name == "VLDQ":
            value = np.array([sext16(self.read(a, 2)) for a in addresses], dtype=np.int64)
            writes_v.append((f["t"], value, LATENCY["LOAD"]))
        else:
            for lane, a in enumerate(addresses):
                stores.append((a, 2, int(self.v[f["t"]][lane])))
        engine.advance()

    def memory_syllable(self, syllable, writes_r, writes_v, stores):
        f = syllable.fields
        name = syllable.name
        size = ACCESS_BYTES[name]
        base = self.r[f["rb"]]
        assert base % min(size, 8 if name != "VLD" and name != "VST" else 2) == 0, \
            f"misaligned {name} at {base:#x}"
        load = LATENCY["LOAD"]
        if name == "LH":
            writes_r.append((f["rt"], sext16(self.read(base, 2)) & 0xFFFFFFFF, load))
        elif name == "LW":
            writes_r.append((f["rt"], self.read(base, 4), load))
        elif name == "LD":
            writes_r.append((f["rt"], self.read(base, 4), load))
            writes_r.append((f["rt"] + 1, self.read(base + 4, 4), load))
        elif name == "VLD":
            writes_v.append((f["rt"], self.vector_at(base), load))
        elif name in ("SW", "SB"):
            stores.append((base, size, self.r[f["rt"]]))
        elif name == "SD":
            stores.append((base, 4, self.r[f["rt"]]))
            stores.append((base + 4, 4, self.r[f["rt"] + 1]))
        elif name == "VST":
            for lane, value in enumerate(self.v[f["rt"]]):
                stores.append((base + 2 * lane, 2, int(value)))
        mode = f["mode"]
        if mode == "IMM":
            new = base + f["imm"] * size
        elif mode == "REG":
            new = base + self.r[f["ri"]]
        elif "ri" in f:
            new = qpp.circular_step(None, self.r[f["rb"] + 1], base, self.r[f["ri"]])
        else:
            new = qpp.circular_step(None, self.r[f["rb"] + 1], base, f["imm"] * size)
        writes_r.append((f["rb"], new & 0xFFFFFFFF, LATENCY["S"]))


def bundle_addresses(bundles):
    addresses = []
    address = 0
    for bundle in bundles:
        addresses.append(address)
        address += 4 * len(bundle)
    return addresses
