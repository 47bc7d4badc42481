# =============================================================================
# kernel_sim.py : bundle executor for the turbo kernel
# =============================================================================
"""Runs a bundle list with the ISA semantics of the operations the turbo
kernel uses, and estimates its cycles from the informative latencies."""

import numpy as np

import qpp
import turbo_fixed as fixed

DTCM_BYTES = 128 * 1024
LATENCY = {"S": 1, "V0": 2, "V1": 2, "LOAD": 4}
BANK_BYTES = 8
BANKS = 8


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
        self.loops = [None, None]
        self.cycle = 0
        self.bank_conflicts = 0
        self.stall_cycles = 0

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
                ready = self.ready_r[register] if kind == "r" else self.ready_v[register]
                earliest = max(earliest, ready)
        self.stall_cycles += earliest - self.cycle
        banks = [self.banks(s) for s in bundle if s.slot == "LS"]
        if len(banks) == 2 and banks[0] & banks[1]:
            self.bank_conflicts += 1
            self.stall_cycles += 1
            earliest += 1
        return earliest

    def banks(self, syllable):
        f = syllable.fields
        address = self.r[f["rb"]]
        size = {"LH": 2, "LD": 8, "VLD": 16, "SW": 4, "SD": 8, "VST": 16}[syllable.name]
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
        if syllable.slot == "LS":
            out = [("r", f["rb"])]
            if f["mode"] == "CIRC":
                out += [("r", f["rb"] + 1), ("r", f["ri"])]
            if f["mode"] == "REG":
                out.append(("r", f["ri"]))
            if name == "SD":
                out += [("r", f["rt"]), ("r", f["rt"] + 1)]
            if name == "SW":
                out.append(("r", f["rt"]))
            if name == "VST":
                out.append(("v", f["rt"]))
            return out
        if name in ("VACSF", "VACSB"):
            return [("v", f["va"]), ("r", f["vb"])]
        if name == "VEXT":
            return [("v", f["vd"]), ("v", f["va"]), ("v", f["vb"]), ("r", 16 + f["f4"])]
        return []

    def execute(self, bundle, address, fall, index_of):
        writes_r = []
        writes_v = []
        stores = []
        next_pc = None
        for syllable in bundle:
            f = syllable.fields
            name = syllable.name
            if name == "CSRR":
                writes_r.append((f["rd"], self.cycle, LATENCY["S"]))
            elif name == "MOVI":
                writes_r.append((f["rd"], f["imm"] & 0xFFFFFFFF, LATENCY["S"]))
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
            elif name == "LOOPI":
                start = fall
                self.loops[f["loop"]] = {"start": start, "end": address + 4 * f["end"],
                                         "count": f["count"], "active": f["count"] != 0}
                assert f["count"] != 0
                next_pc = index_of[start]
            elif name == "J":
                next_pc = index_of[address + 4 * f["offset"]]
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
            else:
                raise ValueError(name)
        for address_, size, value in stores:
            self.write(address_, size, value)
        registers = [register for register, _, _ in writes_r]
        assert len(registers) == len(set(registers)), f"two writes of one register: {bundle}"
        for register, value, latency in writes_r:
            self.r[register] = value & 0xFFFFFFFF
            self.ready_r[register] = self.cycle + latency
        for register, value, latency in writes_v:
            self.v[register] = value
            self.ready_v[register] = self.cycle + latency
        return next_pc

    def memory_syllable(self, syllable, writes_r, writes_v, stores):
        f = syllable.fields
        name = syllable.name
        size = {"LH": 2, "LD": 8, "VLD": 16, "SW": 4, "SD": 8, "VST": 16}[name]
        base = self.r[f["rb"]]
        assert base % min(size, 8 if name != "VLD" and name != "VST" else 2) == 0, \
            f"misaligned {name} at {base:#x}"
        load = LATENCY["LOAD"]
        if name == "LH":
            writes_r.append((f["rt"], sext16(self.read(base, 2)) & 0xFFFFFFFF, load))
        elif name == "LD":
            writes_r.append((f["rt"], self.read(base, 4), load))
            writes_r.append((f["rt"] + 1, self.read(base + 4, 4), load))
        elif name == "VLD":
            writes_v.append((f["rt"], self.vector_at(base), load))
        elif name == "SW":
            stores.append((base, 4, self.r[f["rt"]]))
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
        else:
            new = qpp.circular_step(None, self.r[f["rb"] + 1], base, self.r[f["ri"]])
        writes_r.append((f["rb"], new & 0xFFFFFFFF, LATENCY["S"]))


def bundle_addresses(bundles):
    addresses = []
    address = 0
    for bundle in bundles:
        addresses.append(address)
        address += 4 * len(bundle)
    return addresses
