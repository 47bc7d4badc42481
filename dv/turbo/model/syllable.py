# =============================================================================
# syllable.py : syllable encoder of the turbo kernels
# =============================================================================
"""One syllable of a kernel program: its fields, its encoded word, its
listing line for the testbench and its assembly text for review."""

CLASS = {"S": 0, "LS": 1, "V0": 2, "V1": 3}
AMODE = {"IMM": 0, "REG": 1, "CIRC": 2}

OPCODE = {
    ("S", "NOP"): 0x00, ("S", "ADDPK"): 0x10, ("S", "ADDM"): 0x14, ("S", "ADDI"): 0x18,
    ("S", "MOVI"): 0x20, ("S", "MOVHI"): 0x21, ("S", "J"): 0x24, ("S", "LOOPI"): 0x30,
    ("S", "CSRR"): 0x32, ("S", "PGET"): 0x3F,
    ("LS", "LH"): 0x02, ("LS", "LW"): 0x04, ("LS", "LD"): 0x05, ("LS", "VLD"): 0x06,
    ("LS", "SB"): 0x08, ("LS", "SW"): 0x0A, ("LS", "SD"): 0x0B, ("LS", "VST"): 0x0C,
    ("LS", "VLDQ"): 0x10, ("LS", "VSTQ"): 0x11, ("LS", "QSETB"): 0x12, ("LS", "QSETP"): 0x13,
    ("LS", "QSETH"): 0x14,
    ("V0", "VADDS"): 0x02, ("V0", "VNEG"): 0x07, ("V0", "VCMPLT"): 0x11, ("V0", "VEXTR"): 0x19,
    ("V0", "VEXT"): 0x30,
    ("V1", "VDILV"): 0x21, ("V1", "VEXTR"): 0x26, ("V1", "VACSF"): 0x38, ("V1", "VACSB"): 0x39,
}
QPP_NAMES = ("VLDQ", "VSTQ", "QSETB", "QSETP", "QSETH")


def field(value, width, signed=False):
    low, high = (-(1 << (width - 1)), (1 << (width - 1)) - 1) if signed else (0, (1 << width) - 1)
    assert low <= value <= high, f"{value} does not fit {width} bits"
    return value & ((1 << width) - 1)


class Syllable:
    def __init__(self, slot, name, **fields):
        self.slot = slot
        self.name = name
        self.fields = fields

    def __repr__(self):
        return self.assembly()

    # --- format and fields ------------------------------------------------------
    def operands(self):
        """Format name and raw fields, as the testbench encoder takes them."""
        f = self.fields
        name = self.name
        if self.slot == "LS" and name in QPP_NAMES:
            return "Q", [("t", f.get("t", 0)), ("rs1", f.get("rs1", 0)), ("rs2", f.get("rs2", 0)),
                         ("q", f["q"]), ("pred", f.get("pred", 0))]
        if self.slot == "LS":
            mode = f["mode"]
            if mode == "CIRC" and "ri" in f:
                bits = field(f["ri"], 5) << 2
            elif mode == "CIRC":
                bits = field(f["imm"], 5, True) << 2 | 0b10
            elif mode == "REG":
                bits = field(f["ri"], 5) << 2
            else:
                bits = field(f["imm"], 7, True)
            return "M", [("rt", f["rt"]), ("rb", f["rb"]), ("amode", AMODE[mode]),
                         ("bits", bits), ("pred", f.get("pred", 0))]
        if self.slot in ("V0", "V1"):
            return "V", [("vd", f.get("vd", 0)), ("va", f.get("va", 0)), ("vb", f.get("vb", 0)),
                         ("f4", f.get("f4", 0)), ("pred", f.get("pred", 0))]
        if name in ("ADDPK", "ADDM", "NOP"):
            return "R", [("rd", f.get("rd", 0)), ("rs1", f.get("rs1", 0)), ("rs2", f.get("rs2", 0))]
        if name == "ADDI":
            return "I", [("rd", f["rd"]), ("rs1", f["rs1"]), ("imm", f["imm"])]
        if name in ("MOVI", "MOVHI"):
            return "U", [("rd", f["rd"]), ("imm", f["imm"])]
        if name == "LOOPI":
            return "LI", [("loop", f["loop"]), ("elem", 0), ("count", f["count"]),
                          ("end", f["end"])]
        if name == "CSRR":
            return "C", [("rd", f["rd"]), ("csr", f["csr"])]
        if name == "PGET":
            return "PGET", [("rd", f["rd"]), ("pa", f["pa"])]
        if name == "J":
            return "J", [("offset", f["offset"])]
        raise ValueError(name)

    # --- word -------------------------------------------------------------------
    def encode(self, stop):
        form, values = self.operands()
        v = dict(values)
        word = (int(stop) << 31) | (CLASS[self.slot] << 28) | (OPCODE[(self.slot, self.name)] << 22)
        if form == "Q":
            word |= (field(v["t"], 5) << 17 | field(v["rs1"], 5) << 12 | field(v["rs2"], 5) << 7
                     | field(v["q"], 1) << 6 | field(v["pred"], 3))
        elif form == "M":
            word |= (field(v["rt"], 5) << 17 | field(v["rb"], 5) << 12 | v["amode"] << 10
                     | field(v["bits"], 7) << 3 | field(v["pred"], 3))
        elif form == "V":
            word |= (field(v["vd"], 5) << 17 | field(v["va"], 5) << 12 | field(v["vb"], 5) << 7
                     | field(v["f4"], 4) << 3 | field(v["pred"], 3))
        elif form == "R":
            word |= field(v["rd"], 5) << 17 | field(v["rs1"], 5) << 12 | field(v["rs2"], 5) << 7
        elif form == "I":
            word |= field(v["rd"], 5) << 17 | field(v["rs1"], 5) << 12 | field(v["imm"], 12, True)
        elif form == "U":
            signed = self.name == "MOVI"
            word |= field(v["rd"], 5) << 17 | field(v["imm"], 17, signed)
        elif form == "LI":
            word |= field(v["loop"], 1) << 21 | field(v["count"], 10) << 10 | field(v["end"], 10)
        elif form == "C":
            word |= field(v["rd"], 5) << 17 | field(v["csr"], 12)
        elif form == "PGET":
            word |= field(v["rd"], 5) << 17 | field(v["pa"], 3) << 12
        elif form == "J":
            word |= field(v["offset"], 22, True)
        return word

    def line(self, stop):
        """Listing line: class, name, format fields and the encoded word."""
        form, values = self.operands()
        text = " ".join(f"{key}={value}" for key, value in values)
        return f"{self.slot} {self.name} {form} {text} word={self.encode(stop):08x}"

    # --- assembly text ------------------------------------------------------------
    def assembly(self):
        f = self.fields
        name = self.name
        if self.slot == "LS" and name in QPP_NAMES:
            if name == "QSETB":
                return f"QSETB q{f['q']}, r{f['rs1']}, r{f['rs2']}"
            return f"{name} v{f['t']}, q{f['q']}"
        if self.slot == "LS":
            data = f"v{f['rt']}" if name in ("VLD", "VST") else f"r{f['rt']}"
            mode = f["mode"]
            if mode == "REG":
                step = f"+r{f['ri']}"
            elif mode == "CIRC" and "ri" in f:
                step = f"circ +r{f['ri']}"
            elif mode == "CIRC":
                step = f"circ {f['imm']:+d}"
            else:
                step = f"{f['imm']:+d}"
            return f"{name} {data}, [r{f['rb']}] {step}"
        if name == "VEXT":
            return f"VEXT v{f['vd']}[{f['pred']}], v{f['va']}, v{f['vb']}, r{16 + f['f4']}"
        if name == "VEXTR":
            return f"VEXTR r{f['vd']}, v{f['va']}[{f['f4']}] ({self.slot})"
        if name in ("VACSF", "VACSB"):
            return f"{name} v{f['vd']}, v{f['va']}, r{f['vb']}"
        if self.slot in ("V0", "V1"):
            return f"{name} v{f['vd']}, v{f['va']}, v{f['vb']}, {f.get('f4', 0)}"
        if name in ("ADDPK", "ADDM"):
            return f"{name} r{f['rd']}, r{f['rs1']}, r{f['rs2']}"
        if name == "ADDI":
            return f"ADDI r{f['rd']}, r{f['rs1']}, {f['imm']}"
        if name in ("MOVI", "MOVHI"):
            return f"{name} r{f['rd']}, {f['imm']:#x}"
        if name == "LOOPI":
            return f"LOOPI {f['loop']}, count {f['count']}, end +{f['end']}"
        if name == "CSRR":
            csr = "CYCLE" if f["csr"] == 0x001 else f"{f['csr']:#x}"
            return f"CSRR r{f['rd']}, {csr}"
        if name == "PGET":
            return f"PGET r{f['rd']}, p{f['pa']}"
        if name == "J":
            return f"J {f['offset']}"
        return name
