=================================
Cascais-DSP Instruction Set
=================================

1 Programming model
===================

Cascais-DSP issues one bundle a cycle. A bundle holds one to five 32-bit
syllables, each steered to one of five slots: the scalar slot (S), two
load-store slots (LS0 and LS1), and the two vector slots V0 and V1. All
syllables of a bundle read their source registers before any syllable of the
bundle writes, and a bundle either commits whole or not at all.

1.1 Architectural state
-----------------------

The architectural state is listed below.

=====================  ==========================================================
State                  Description
=====================  ==========================================================
``r0`` to ``r31``      Scalar registers, 32 bits. ``r0`` is an ordinary register.
``v0`` to ``v31``      Vector registers, 128 bits as eight signed 16-bit lanes.
                       Lane *i* is bits ``16i+15:16i``.
``p0`` to ``p7``       Lane-predicate registers, 8 bits, bit *i* for lane *i*.
                       ``p0`` reads as ``0xFF``; writes to it are discarded.
PC                     Address of the current bundle, a multiple of 4.
STICKY                 Sticky saturation flags (section 8).
CYCLE                  Free-running cycle count, read only.
Loop state             Two hardware loops (section 7), memory-mapped.
Privilege, domain      User or supervisor mode, and a domain 0 to 7.
Trap state             EPC, CAUSE, TVAL, STATUS, TVEC, SCRATCH (section 9).
QPP engines Q0, Q1     Each holds BASE (32 bits), K and E (13 bits each), and
                       the lane indices ``P[0]`` to ``P[7]`` and lane increments
                       ``H[0]`` to ``H[7]`` (13 bits each), section 5.5.
=====================  ==========================================================

Block reset and core reset clear the scalar, vector and predicate registers,
STICKY and CYCLE and every field of both QPP engines, deactivate both loops,
and enter supervisor mode in domain 0 with interrupts disabled
(STATUS.IE = 0).

1.2 Memory
----------

The core loads and stores only to the data TCM (DTCM) and the control
registers. Addresses follow the address map of the Cascais-DSP Interface
Specification, section 3. All multi-byte data is little-endian. Bundles are
fetched from the instruction TCM (ITCM) and, while ``ICACHE_CTRL.ENABLE`` is
1, from system memory outside the block's 1 MiB window through the
instruction cache (Interface Specification, section 10). A fetch elsewhere,
or outside the window while ENABLE is 0, raises FETCH_FAULT.

The cache is not seen by a program while system memory is unchanged: an
invalidation then has no architectural effect. After code in system memory
changes, the old code may run until its line is invalidated. A core write to
``ICACHE_CTRL``, ``ICACHE_INV`` or ``ICACHE_INV_ADDR`` is synchronizing, so the
next bundle is fetched under the new state.

2 Syllable and bundle format
============================

2.1 Syllable
------------

Every syllable has the common fields below.

=========  =======  =================================================================
Bits       Field    Meaning
=========  =======  =================================================================
31         S        Stop bit. 1 marks the last syllable of the bundle.
30:28      CLASS    Slot class: 0 scalar, 1 load-store, 2 V0, 3 V1, 4 to 7 reserved.
27:22      OP       Operation within the class.
21:0       --       Operand fields, by format.
=========  =======  =================================================================

2.2 Bundle rules
----------------

A bundle starts at a word address and ends at the first syllable whose stop bit
is set. The following rules apply. A bundle that breaks any of them raises an
illegal-instruction trap (cause ILLEGAL) and commits nothing.

1. A bundle has one to five syllables. If none of the first five syllables
   has its stop bit set, the bundle is illegal and its length is taken as five.
2. A bundle holds at most one scalar, two load-store, one V0 and one V1
   syllable, in any order. The first load-store syllable goes to LS0 and the
   second to LS1.
3. Every syllable uses a defined class and opcode, and its must-be-zero fields
   are zero. In the V format, a field that an operation does not use is
   ignored unless its table marks it zero.
4. No two syllables of a bundle write the same register. Pair writes count
   for both registers, a post-increment counts as a write of the base
   register, and VVACS counts as a write of its vector pair and of its scalar
   destination. QGETB counts as a write of ``rd`` and ``rd + 1``, and VLDQ,
   QGETP and QGETH as a write of ``vt``. The same applies to predicate
   registers (``p0`` included).
5. A syllable stays within its read-port limit (section 2.4).
6. In build N, VACSF, VACSB and VEXT are illegal.
7. A bundle holds at most one VLDQ or VSTQ. A bundle that holds one has no
   other load or store (LB to VST) in its other load-store slot. A QPP setup
   or readback may sit there.
8. No two QPP syllables of a bundle name the same engine.

Two syllables of one bundle may read the same register. A syllable that both
loads into and post-increments the same register is illegal. A QPP syllable
(section 5.5) may sit in either load-store slot.

2.3 Operand formats
-------------------

The operand fields of each format are listed below. Register fields are 5 bits
wide unless stated. Immediates are two's complement where marked signed.

=======  ===============================================================================
Format   Fields
=======  ===============================================================================
R        ``rd`` 21:17, ``rs1`` 16:12, ``rs2`` 11:7, zero 6:0
I        ``rd`` 21:17, ``rs1`` 16:12, ``imm12`` 11:0 (signed)
U        ``rd`` 21:17, ``imm17`` 16:0 (signed)
B        ``rs1`` 21:17, ``rs2`` 16:12, ``off12`` 11:0 (signed, in words)
J        ``off22`` 21:0 (signed, in words)
LI       ``loop`` 21, ``elem`` 20, ``count10`` 19:10, ``end10`` 9:0 (unsigned, words)
LR       ``loop`` 21, ``elem`` 20, zero 19:17, ``rs1`` 16:12, zero 11:10, ``end10`` 9:0
P        zero 21:20, ``pd`` 19:17, zero 16:15, ``pa`` 14:12, zero 11:10, ``pb`` 9:7, zero 6:0
C        ``rd`` 21:17 (CSRR) or zero, ``rs1`` 16:12 (CSRW) or zero, ``csr`` 11:0
M        ``rt`` 21:17, ``rb`` 16:12, ``amode`` 11:10, mode fields 9:3, ``pred`` 2:0
V        ``vd`` 21:17, ``va`` 16:12, ``vb`` 11:7, ``f4`` 6:3, ``pred`` 2:0
Q        ``vt``, ``vs`` or ``rd`` 21:17, ``rs1`` 16:12, ``rs2`` 11:7, ``q`` 6, zero 5:3,
         ``pred`` 2:0
=======  ===============================================================================

The M format's mode fields depend on ``amode``:

=======  =========  ====================================================================
amode    Name       Fields in 9:3
=======  =========  ====================================================================
0        IMM        ``imm7`` 9:3 (signed, scaled by the access size)
1        REG        ``ri`` 9:5, zero 4:3
2        CIRC       ``ri`` 9:5 or ``imm5`` 9:5 (signed, scaled), ``cimm`` 4, zero 3
3        BREV       ``ri`` 9:5, zero 4:3
=======  =========  ====================================================================

2.4 Register ports
------------------

Each slot has the register ports below. A syllable that needs more scalar
reads than its slot has is illegal; section 5 names the affected forms.

=====  ===============  ===============  ===============  ==============
Slot   Scalar reads     Scalar writes    Vector reads     Vector writes
=====  ===============  ===============  ===============  ==============
S      2                1                0                0
LS0    3                2 + 1            1                1
LS1    3                2 + 1            1                1
V0     1                1                4                2
V1     1                1                3                1
=====  ===============  ===============  ===============  ==============

A load-store slot writes a load result (two registers for a pair) and a
post-incremented base. S, V0 and V1 each write one predicate register at most.
VVACS is the only syllable that writes vector and scalar registers together:
it reads two vector registers and one scalar register and writes a vector pair
and one scalar register. VFFT4 uses every vector port of V0: it reads the two
pairs ``va``, ``va + 1`` and ``vb``, ``vb + 1`` and writes the pair ``vd``,
``vd + 1``.

The QPP syllables use the ports of their load-store slot as listed below.
None of them writes a base register.

=====================  ==============================================
Syllable               Ports
=====================  ==============================================
QSETB                  Two scalar reads (``rs1``, ``rs2``)
QSETP, QSETH, VSTQ     One vector read (bits 21:17)
QGETB                  Scalar pair write (``rd``, ``rd + 1``)
VLDQ, QGETP, QGETH     One vector write (``vt``)
=====================  ==============================================

3 Predication and tail masks
============================

Every vector syllable (all V0 and V1 syllables but VEXT and VVACS, VLD, VST,
VLDQ and VSTQ) carries a ``pred`` field naming ``p0`` to ``p7``. Its effective
lane mask is the predicate register ANDed with the tail mask of the bundle
(section 7.3). Unless an instruction says otherwise, a lane whose mask bit is
0 keeps its old destination value, sets no sticky flag and, for VLD, VST, VLDQ
and VSTQ, is not accessed in memory. Scalar syllables have no predication, and
the ``pred`` field of a scalar load or store must be zero. The QPP setups and
readbacks have neither predication nor a tail mask. Their ``pred`` field must
be zero, and they read or write all eight lanes.

4 Scalar slot
=============

4.1 Arithmetic and logic
------------------------

The ALU operations are listed below. ``sat32`` and ``sat16`` clamp to the
signed range of 32 and 16 bits and set STICKY.SCALAR when they clamp. Shift
amounts use bits 4:0 of the operand.

======  ======  ======  =====================================================================
OP      Name    Format  Operation
======  ======  ======  =====================================================================
0x00    NOP     R       No operation (all operand fields zero)
0x01    ADD     R       ``rd = rs1 + rs2``
0x02    SUB     R       ``rd = rs1 - rs2``
0x03    AND     R       ``rd = rs1 & rs2``
0x04    OR      R       ``rd = rs1 | rs2``
0x05    XOR     R       ``rd = rs1 ^ rs2``
0x06    SLL     R       ``rd = rs1 << rs2[4:0]``
0x07    SRL     R       ``rd = rs1 >> rs2[4:0]`` (logical)
0x08    SRA     R       ``rd = rs1 >>> rs2[4:0]`` (arithmetic)
0x09    SLT     R       ``rd = (signed rs1 < signed rs2) ? 1 : 0``
0x0A    SLTU    R       ``rd = (rs1 < rs2) ? 1 : 0`` (unsigned)
0x0B    MIN     R       Signed minimum
0x0C    MAX     R       Signed maximum
0x0D    ADDS    R       ``rd = sat32(rs1 + rs2)``
0x0E    SUBS    R       ``rd = sat32(rs1 - rs2)``
0x0F    ADDH2S  R       ``rd[15:0] = sat16(rs1[15:0] + rs2[15:0])``,
                        ``rd[31:16] = sat16(rs1[31:16] + rs2[31:16])``
0x10    ADDPK   R       ``rd[15:0] = sat16(rs1[15:0] + rs2[15:0])``, ``rd[31:16] = rs1[31:16]``
0x11    MUL     R       ``rd = (rs1 * rs2)[31:0]``
0x12    MULH    R       ``rd = (signed rs1 * signed rs2)[63:32]``
0x13    MULHU   R       ``rd = (rs1 * rs2)[63:32]`` (unsigned)
0x14    ADDM    R       ``t = rs1 + rs2[15:0]`` (zero-extended);
                        ``rd = (t >= rs2[31:16]) ? t - rs2[31:16] : t`` (unsigned compare)
0x18    ADDI    I       ``rd = rs1 + imm12``
0x19    ANDI    I       ``rd = rs1 & imm12``
0x1A    ORI     I       ``rd = rs1 | imm12``
0x1B    XORI    I       ``rd = rs1 ^ imm12``
0x1C    SLLI    I       ``rd = rs1 << imm12[4:0]``, ``imm12[11:5]`` zero
0x1D    SRLI    I       Logical right shift by ``imm12[4:0]``, ``imm12[11:5]`` zero
0x1E    SRAI    I       Arithmetic right shift by ``imm12[4:0]``, ``imm12[11:5]`` zero
0x1F    SLTI    I       ``rd = (signed rs1 < imm12) ? 1 : 0``
0x20    MOVI    U       ``rd = imm17`` (sign-extended)
0x21    MOVHI   U       ``rd = {imm17[15:0], rd[15:0]}`` (reads ``rd``), ``imm17[16]`` zero
======  ======  ======  =====================================================================

ADDPK forms the turbo branch-metric operand: with ``rs1`` holding parity in the
upper half and systematic in the lower half, and ``rs2`` holding the a-priori
value in its lower half, ``rd`` holds parity and systematic-plus-a-priori.
ADDM advances a QPP interleaver increment: ``rs2`` holds the modulus in its
upper half and the step in its lower half.

4.2 Control transfer
--------------------

Branch and jump targets are relative to the address of the bundle that holds
the syllable. The fall-through address is the bundle address plus four times
its syllable count. Conditional branches come in two opcodes each, which
differ only in the static hint that fetch uses to predict them taken.

==============  ==============  ======  =============================================================
OP (not-taken   Name            Format  Operation
/ taken hint)
==============  ==============  ======  =============================================================
0x24            J               J       ``PC = PC + 4 * off22``
0x25            CALL            J       ``r31 = fall-through``, ``PC = PC + 4 * off22``
0x26            JR              R       ``PC = rs1 & ~3`` (``rd``, ``rs2`` zero)
0x27            CALLR           R       ``r31 = fall-through``, ``PC = rs1 & ~3`` (``rd``, ``rs2`` zero)
0x28 / 0x38     BEQ             B       Branch if ``rs1 == rs2``
0x29 / 0x39     BNE             B       Branch if ``rs1 != rs2``
0x2A / 0x3A     BLT             B       Branch if signed ``rs1 < rs2``
0x2B / 0x3B     BGE             B       Branch if signed ``rs1 >= rs2``
0x2C / 0x3C     BLTU            B       Branch if unsigned ``rs1 < rs2``
0x2D / 0x3D     BGEU            B       Branch if unsigned ``rs1 >= rs2``
0x2E            RETT            R       Return from trap (section 9.3), supervisor only, fields zero
0x2F            TRAP            I       Software trap with ``TVAL = imm12`` (section 9.2),
                                        ``rd`` and ``rs1`` zero
0x22            WFI             R       Wait for interrupt (section 9.6), supervisor only, fields zero
==============  ==============  ======  =============================================================

A taken branch or jump in a bundle that ends a loop body overrides the
loop-back, and the loop count is left unchanged.

4.3 Loop setup, CSRs and predicates
-----------------------------------

The remaining scalar operations are listed below.

======  ======  ======  ==============================================================================
OP      Name    Format  Operation
======  ======  ======  ==============================================================================
0x30    LOOPI   LI      Set up loop ``loop`` with ``count10`` (section 7.1)
0x31    LOOPR   LR      Set up loop ``loop`` with the count in ``rs1`` (section 7.1)
0x32    CSRR    C       ``rd = CSR[csr]``
0x33    CSRW    C       ``CSR[csr] = rs1``
0x34    PAND    P       ``pd = pa & pb``
0x35    POR     P       ``pd = pa | pb``
0x36    PXOR    P       ``pd = pa ^ pb``
0x37    PANDN   P       ``pd = pa & ~pb``
0x3E    PMOV    P*      ``pd = rs1[7:0]``, with ``rs1`` in bits 16:12 and ``pa``, ``pb`` fields zero
0x3F    PGET    P*      ``rd = {24'b0, pa}``, with ``rd`` in bits 21:17 and ``pd``, ``pb`` fields zero
======  ======  ======  ==============================================================================

The CSRs of the scalar slot are listed below. Any other CSR number is illegal.

======  =======  ======  ==========================================================
CSR     Name     Access  Description
======  =======  ======  ==========================================================
0x000   STICKY   RW      Sticky saturation flags (section 8), any privilege
0x001   CYCLE    RO      Cycles since reset while the core is not halted, modulo 2^32
======  =======  ======  ==========================================================

A CSRW to CYCLE is illegal. CSRW STICKY replaces the flags with ``rs1[4:0]``.
Flags set by other syllables of the same bundle are ORed in after the write.

5 Load-store slots
==================

5.1 Operations
--------------

The load-store operations use the M format, except the QPP operations of
section 5.5, which use the Q format. ``rt`` is the data register: the
destination of a load or the source of a store. ``rb`` is the base register,
and the access address is ``rb`` before its post-increment.

======  ======  =====  =========  ========================================================
OP      Name    Size   Alignment  Operation
======  ======  =====  =========  ========================================================
0x00    LB      1      1          ``rt = sext(mem8)``
0x01    LBU     1      1          ``rt = zext(mem8)``
0x02    LH      2      2          ``rt = sext(mem16)``
0x03    LHU     2      2          ``rt = zext(mem16)``
0x04    LW      4      4          ``rt = mem32``
0x05    LD      8      8          ``rt = mem[31:0]``, ``rt+1 = mem[63:32]``; ``rt`` even
0x06    VLD     16     2          ``vt`` lane *i* ``= mem16[addr + 2i]`` where enabled
0x08    SB      1      1          ``mem8 = rt[7:0]``
0x09    SH      2      2          ``mem16 = rt[15:0]``
0x0A    SW      4      4          ``mem32 = rt``
0x0B    SD      8      8          ``mem64 = {rt+1, rt}``; ``rt`` even
0x0C    VST     16     2          ``mem16[addr + 2i] = vt`` lane *i* where enabled
======  ======  =====  =========  ========================================================

A misaligned access raises MISALIGNED. LD and SD with an odd ``rt`` are
illegal. VLD merges: a disabled lane keeps the old value of ``vt``. A VLD or
VST whose lanes are all disabled accesses no memory, cannot fault on its
address, writes nothing to ``vt``, and still post-increments. The DTCM range
check of section 5.3 applies to the enabled bytes only.

5.2 Addressing modes
--------------------

Every load and store of section 5.1 post-increments ``rb``, and counts as a
write of ``rb`` even when the increment is zero, so the two load-store
syllables of a bundle need different base registers. VLDQ and VSTQ have no
base register. The new base is formed as listed below, where
``size`` is the access size in bytes.

=======  =============================================================================
amode    New value of ``rb``
=======  =============================================================================
IMM      ``rb + imm7 * size``. An ``imm7`` of zero gives plain register-indirect access.
REG      ``rb + ri``
CIRC     The register number ``rb`` must be even, and ``rb+1`` holds the buffer descriptor: length ``L`` in
         bits 31:16 and start offset in bits 15:0. The buffer base is
         ``B = {rb[31:16], desc[15:0]}``. With ``inc = cimm ? imm5 * size : ri`` and
         ``n = rb + inc``: ``rb = n - L`` if ``n >= B + L``, ``n + L`` if ``n < B``,
         otherwise ``n`` (unsigned 32-bit compares).
BREV     ``rb[15:0] = rev16(rev16(rb[15:0]) + rev16(ri[15:0]))``, ``rb[31:16]`` unchanged,
         where ``rev16`` reverses the order of 16 bits (reverse-carry addition).
=======  =============================================================================

Scalar reads of a syllable are the base, ``rb+1`` in CIRC mode, ``ri`` in REG,
BREV and CIRC with ``cimm`` = 0, and the store data (two registers for SD).
A syllable that needs more than three scalar reads is illegal: SD in REG,
BREV or CIRC mode, and SB, SH or SW in CIRC mode with ``cimm`` = 0.

5.3 Address checks
------------------

Each access is checked in order. The first failing check decides the fault.

1. Alignment (section 5.1): MISALIGNED.
2. Target. An access wholly inside the DTCM range of the build goes to the
   DTCM. A 32-bit aligned LW or SW inside the control-register page goes to
   the register bus. Any other access (ITCM, system addresses, unmapped
   addresses, other sizes to the control page, a DTCM access that runs past
   the DTCM's end) raises LOAD_FAULT or STORE_FAULT.
3. DTCM accesses are checked by the MPU at their first and last enabled byte
   with the current privilege and domain. A denial raises LOAD_FAULT or
   STORE_FAULT.
4. Control-register accesses: from user mode only the LOOP page is allowed,
   and any other page raises PRIVILEGED. An unmapped offset, a write to a
   read-only register or a refused write raises MMIO_FAULT. Two control
   accesses in one bundle raise MMIO_FAULT.
5. A bundle that writes an MPU control register and also makes a DTCM access
   in either load-store slot raises MPU_CONFLICT, with the address of the MPU
   register write in TVAL.

TVAL receives the access address of the faulting syllable (LS0 before LS1).

VLDQ and VSTQ are checked in the order of section 5.5.3 instead, with the
TVAL given there. Checks 4 and 5 above never apply to them, because a QPP
access never reaches the control page and rule 7 of section 2.2 keeps any
other load or store out of its bundle.

5.4 Ordering within a bundle
----------------------------

All loads of a bundle read memory before any store of the bundle writes.
Where the stores of LS0 and LS1 overlap, the bytes of LS1 are written. A
control-register write of a bundle takes effect when the bundle commits,
after every DTCM store of older bundles has been performed. A DTCM store in
the same bundle as a control-register write is not ordered before it.

5.5 QPP engines
---------------

5.5.1 Engine state
~~~~~~~~~~~~~~~~~~

The two QPP engines Q0 and Q1 generate the addresses of a gather (VLDQ) and a
scatter (VSTQ) that follow a quadratic permutation polynomial interleaver,
``pi(i) = (f1 i + f2 i^2) mod K``. The fields of one engine are listed
below.

=======  =====  ==============================================================
Field    Bits   Meaning
=======  =====  ==============================================================
BASE     32     Byte address of element 0
K        13     Block size
E        13     Step of the lane increments
P[j]     13     Element index of lane *j* at the next access (*j* = 0 to 7)
H[j]     13     Increment of ``P[j]``
=======  =====  ==============================================================

Lane *j* of an access addresses the halfword at ``BASE + 8 P[j]``, modulo
2^32. Elements are therefore 8 bytes apart, and element *e* lies in DTCM bank
``(BASE[5:3] + e) mod 8``. The other six bytes of each element slot are free
for other data.

After every committed VLDQ or VSTQ, whatever its lane mask, each lane of the
engine advances as below. ``P[j]`` is updated first, with the old ``H[j]``,
and both sums are 14-bit unsigned values.

::

    s    = P[j] + H[j]
    P[j] = (s >= K ? s - K : s) mod 2^13
    t    = H[j] + E
    H[j] = (t >= K ? t - K : t) mod 2^13

When ``P[j]``, ``H[j]`` and E are all below K they stay below K. Setups and
readbacks do not advance an engine, and a bundle that does not commit changes
neither engine.

5.5.2 Operations
~~~~~~~~~~~~~~~~

The QPP syllables use the Q format and are listed below. VLDQ and VSTQ are
the accesses, QSETB, QSETP and QSETH the setups, and QGETB, QGETP and QGETH
the readbacks. Each names its engine with ``q`` (0 for Q0, 1 for Q1).
Operand fields not named for an operation must be zero.

======  ======  ==================  ==========================================================
OP      Name    Fields              Operation on engine ``q``
======  ======  ==================  ==========================================================
0x10    VLDQ    ``vt``, ``pred``    ``vt`` lane *j* ``= mem16[BASE + 8 P[j]]`` where enabled
0x11    VSTQ    ``vt``, ``pred``    ``mem16[BASE + 8 P[j]] = vt`` lane *j* where enabled
0x12    QSETB   ``rs1``, ``rs2``    ``BASE = rs1``, ``K = rs2[12:0]``, ``E = rs2[28:16]``
0x13    QSETP   ``vs``              ``P[j] = vs`` lane *j* bits 12:0, every lane
0x14    QSETH   ``vs``              ``H[j] = vs`` lane *j* bits 12:0, every lane
0x15    QGETB   ``rd``              ``rd = BASE``, ``rd + 1 = {3'b0, E, 3'b0, K}``; ``rd`` even
0x16    QGETP   ``vt``              ``vt`` lane *j* ``= zext(P[j])``, every lane
0x17    QGETH   ``vt``              ``vt`` lane *j* ``= zext(H[j])``, every lane
======  ======  ==================  ==========================================================

QSETB ignores bits 15:13 and 31:29 of ``rs2``, and QSETP and QSETH ignore bits
15:13 of each lane, so the word that QGETB writes to ``rd + 1`` can be given
back to QSETB unchanged. A QGETB with an odd ``rd`` is illegal. A setup takes
effect for every QPP syllable of later bundles.

VLDQ and VSTQ use the effective lane mask of section 3. A disabled lane of a
VLDQ keeps its value in ``vt``, and a disabled lane of a VSTQ writes nothing.
An access with no enabled lane makes no memory request and takes none of the
checks of section 5.5.3, and it still advances the engine. Any other access
is one DTCM request with one bank for each enabled lane (Cascais-DSP
Interface Specification, section 8).

5.5.3 Address checks
~~~~~~~~~~~~~~~~~~~~

A VLDQ or VSTQ with at least one enabled lane is checked in the order below,
and the first failing check decides the fault. Disabled lanes take no part in
check 2. A faulting access changes no engine.

.. list-table::
   :header-rows: 1
   :widths: 8 46 22 24

   * - Check
     - Condition
     - Cause
     - TVAL
   * - 1
     - BASE is odd
     - MISALIGNED
     - BASE
   * - 2
     - An enabled lane has ``P[j] >= K``, or ``P[j] mod 8`` equal to that of
       a lower enabled lane
     - QPP_FAULT
     - ``BASE + 8 P[j]`` of the lowest such lane, modulo 2^32
   * - 3
     - The window from BASE to ``BASE + 8K - 7``, computed without wrap, is
       not wholly inside the DTCM of the build
     - LOAD_FAULT (VLDQ) or STORE_FAULT (VSTQ)
     - BASE
   * - 4
     - No single enabled MPU region holds both BASE and ``BASE + 8K - 7`` and
       grants the access (read for VLDQ, write for VSTQ) to the current mode
       and domain
     - LOAD_FAULT (VLDQ) or STORE_FAULT (VSTQ)
     - BASE

Every lane that passes check 2 lies inside the window, and checks 3 and 4
cover the whole window whatever the mask. A window split over two regions is
refused even when both grant the access. While the MPU is disabled every
access passes check 4 (Cascais-DSP Interface Specification, section 4.4).
Check 2 keeps the enabled lanes in different banks.

5.5.4 Start values
~~~~~~~~~~~~~~~~~~

Firmware computes the start values, and the engine never multiplies or
divides. For an LTE interleaver K is a multiple of 8, f1 is odd and f2 is
even, so any eight consecutive indices give eight different values of
``pi(i) mod 8`` and every access below passes check 2. The three sequences
that a turbo decoder uses start as listed below, with lane *j* at index
``x + j``. ``H[j]`` is the difference mod K between the element index of lane
*j* at the next access and at this one, and E is the change of that
difference mod K from one access to the next.

.. list-table::
   :header-rows: 1
   :widths: 22 26 34 18

   * - Sequence
     - ``P[j]``
     - ``H[j]``
     - E
   * - Ascending, ``x`` steps by +8
     - ``pi(x + j)``
     - ``(8 f1 + 16 f2 (x + j) + 64 f2) mod K``
     - ``128 f2 mod K``
   * - Descending, ``x`` steps by -8
     - ``pi(x + j)``
     - ``(64 f2 - 8 f1 - 16 f2 (x + j)) mod K``
     - ``128 f2 mod K``
   * - Stride 8
     - ``x + j``
     - 8
     - 0

Take K = 1,008, f1 = 55 and f2 = 84, for which E = 672 in both QPP
sequences, so QSETB takes ``rs2 = 0x02A0_03F0``. The start values are those
below, the ascending and stride-8 sequences from ``x = 0`` and the descending
one from ``x = 1,000``, the last eight indices of the block.

=============  ========================================  ========================================
Sequence       ``P[0]`` to ``P[7]``                      ``H[0]`` to ``H[7]``
=============  ========================================  ========================================
Ascending      0, 139, 446, 921, 556, 359, 330, 469      776, 104, 440, 776, 104, 440, 776, 104
Descending     904, 707, 678, 817, 116, 591, 226, 29     568, 232, 904, 568, 232, 904, 568, 232
Stride 8       0, 1, 2, 3, 4, 5, 6, 7                    8, 8, 8, 8, 8, 8, 8, 8
=============  ========================================  ========================================

With ``BASE = 0x0000_2012`` the window runs to ``0x0000_3F8B``, inside the
DTCM of both builds. The first three accesses of the ascending sequence use
the lane indices below. Every ``H[j]`` and E is a multiple of 8, so each lane
keeps its bank, and the bank row holds for all three.

======  ======  ======  ======  ======  ======  ======  ======  ======
Access  Lane 0  Lane 1  Lane 2  Lane 3  Lane 4  Lane 5  Lane 6  Lane 7
======  ======  ======  ======  ======  ======  ======  ======  ======
1       0       139     446     921     556     359     330     469
2       776     243     886     689     660     799     98      573
3       208     11      990     121     428     903     538     341
Bank    2       5       0       3       6       1       4       7
======  ======  ======  ======  ======  ======  ======  ======  ======

Lane 2 of the first access, for example, reads the halfword at
``0x0000_2012 + 8 * 446 = 0x0000_2E02``, in bank 0.

6 Vector slots
==============

6.1 Vector ALU (V0 and V1)
--------------------------

Both vector slots execute the operations below with the V format. ``f4`` is an
immediate shift amount or selector. ``sat16`` clamps to -32768..32767 and sets
STICKY.VALU when it clamps on an enabled lane.

======  ========  ================================================================================
OP      Name      Operation per enabled lane *i*
======  ========  ================================================================================
0x00    VADD      ``vd = va + vb`` (wrapping)
0x01    VSUB      ``vd = va - vb`` (wrapping)
0x02    VADDS     ``vd = sat16(va + vb)``
0x03    VSUBS     ``vd = sat16(va - vb)``
0x04    VMIN      Signed minimum
0x05    VMAX      Signed maximum
0x06    VABS      ``vd = sat16(|va|)``, ``vb`` zero
0x07    VNEG      ``vd = sat16(-va)``, ``vb`` zero
0x08    VAND      ``vd = va & vb``
0x09    VOR       ``vd = va | vb``
0x0A    VXOR      ``vd = va ^ vb``
0x0B    VSHL      ``vd = va << f4`` (wrapping), ``vb`` zero
0x0C    VSRA      ``vd = va >>> f4``, ``vb`` zero
0x0D    VSRL      ``vd = va >> f4`` (logical), ``vb`` zero
0x0E    VSHLS     ``vd = sat16(va * 2^f4)``, ``vb`` zero
0x0F    VSEL      ``vd = p[pred][i] ? va : vb``, ``f4`` zero; the predicate selects and only
                  the tail mask masks
0x10    VCMPEQ    ``pd[i] = (va == vb)``; ``pd = vd[2:0]``, ``vd[4:3]`` zero; disabled lanes give 0
0x11    VCMPLT    ``pd[i] = (va < vb)`` signed, as VCMPEQ
0x12    VCMPLE    ``pd[i] = (va <= vb)`` signed, as VCMPEQ
0x13    VBCAST    ``vd = rs[15:0]`` with the scalar register ``rs`` in the ``va`` field, ``vb`` zero
0x14    VMOVI     ``vd = sext(imm10)`` with ``imm10 = {va, vb}`` (bits 16:7)
0x15    VMOV      ``vd = va``, ``vb`` zero
0x16    VRADD     Scalar ``rd = sum of enabled lanes of va`` (32-bit, sign-extended lanes);
                  ``rd`` in the ``vd`` field, ``vb`` zero
0x17    VRMAX     Scalar ``rd = sext(max of enabled lanes)``, -32768 when none is enabled;
                  ``rd`` in the ``vd`` field, ``vb`` zero
0x18    VRMAXI    Scalar ``rd`` = lowest lane index holding the maximum, 0 when none is enabled;
                  ``rd`` in the ``vd`` field, ``vb`` zero
0x19    VEXTR     V0 only. Scalar ``rd = sext(va[f4[2:0]])`` as VEXTR of V1 (section 6.3)
======  ========  ================================================================================

The compares write every bit of ``pd``. VRADD, VRMAX and VRMAXI write ``rd``
whatever the mask.

VEXTR is defined in both vector slots, as OP 0x19 in V0 and OP 0x26 in V1,
with the same fields and result. In V0 it writes ``rd`` through the slot's
scalar write port. OP 0x19 is illegal in V1.

6.2 Multiply-accumulate (V0)
----------------------------

The MAC operations hold eight 32-bit accumulators in an even-odd vector
register pair. Accumulator lane *i* is bits ``32i+31:32i`` of the even
register for *i* < 4, and bits ``32(i-4)+31:32(i-4)`` of the odd register for
*i* >= 4. For the complex forms, lanes ``2k`` and ``2k+1`` hold the real and
imaginary parts of complex element *k*. Products are exact. ``sat32`` clamps
to the signed 32-bit range and sets STICKY.MAC when it clamps on an enabled
lane. Accumulating forms add or subtract the exact product term to the
accumulator and saturate once.

======  ========  =====================================================================================
OP      Name      Operation per enabled lane (``A`` is the accumulator pair named by ``vd``, even)
======  ========  =====================================================================================
0x20    VMUL      ``A[i] = va[i] * vb[i]``
0x21    VMAC      ``A[i] = sat32(A[i] + va[i] * vb[i])``
0x22    VMSU      ``A[i] = sat32(A[i] - va[i] * vb[i])``
0x23    VCMUL     ``A[2k] = sat32(ar*br - ai*bi)``, ``A[2k+1] = sat32(ar*bi + ai*br)``
0x24    VCMAC     ``A[2k] = sat32(A[2k] + ar*br - ai*bi)``, ``A[2k+1] = sat32(A[2k+1] + ar*bi + ai*br)``
0x25    VCMULJ    ``A[2k] = sat32(ar*br + ai*bi)``, ``A[2k+1] = sat32(ai*br - ar*bi)``
0x26    VCMACJ    ``A[2k] = sat32(A[2k] + ar*br + ai*bi)``, ``A[2k+1] = sat32(A[2k+1] + ai*br - ar*bi)``
0x27    VRND      ``vd[i] = sat16(rnd(A'[i], f4))`` where ``A'`` is the pair named by ``va`` (even),
                  ``vb`` zero
0x28    VMULR     ``vd[i] = sat16(rnd(va[i] * vb[i], f4))``
0x29    VCMULR    ``vd[2k] = sat16(rnd(ar*br - ai*bi, f4))``, ``vd[2k+1] = sat16(rnd(ar*bi + ai*br, f4))``
0x30    VEXT      Turbo extrinsic (section 6.5)
0x31    VVACS     Viterbi add-compare-select (section 6.6)
0x32    VFFT4     Radix-4 FFT butterfly (section 6.7)
======  ========  =====================================================================================

Here ``ar = va[2k]``, ``ai = va[2k+1]``, ``br = vb[2k]``, ``bi = vb[2k+1]``.
The rounding shift is ``rnd(x, s) = (x + 2^(s-1)) >>> s`` for ``s`` > 0 and
``x`` for ``s`` = 0, computed without overflow, so ties round towards plus
infinity. A MAC form with an odd ``vd``, or VRND with an odd ``va``, is
illegal. VMULR and VCMULR write one register and take any ``vd``, even or
odd. VCMULR and VCMUL use the same mask bit for a lane as the other
forms: a disabled lane keeps its old value even when its partner is enabled.

6.3 Permutes (V1)
-----------------

The permutes write only enabled lanes of ``vd``.

======  ========  ===================================================================================
OP      Name      Operation
======  ========  ===================================================================================
0x20    VILV      ``vd[2j] = va[j + 4h]``, ``vd[2j+1] = vb[j + 4h]`` for ``j`` = 0..3, ``h = f4[0]``
0x21    VDILV     ``vd[j] = va[2j + h]``, ``vd[j+4] = vb[2j + h]`` for ``j`` = 0..3, ``h = f4[0]``
0x22    VCILV     As VILV on 32-bit complex elements: ``vd`` elements ``a[h2], b[h2], a[h2+1], b[h2+1]``,
                  ``h2 = 2 f4[0]``
0x23    VCDILV    As VDILV on 32-bit elements: ``vd = {a[h], a[2+h], b[h], b[2+h]}`` as elements 0..3
0x24    VROT      ``vd[i] = va[(i + f4[2:0]) mod 8]``
0x25    VSPLAT    ``vd[i] = va[f4[2:0]]``
0x26    VEXTR     Scalar ``rd = sext(va[f4[2:0]])``, ``rd`` in the ``vd`` field; no write when lane
                  ``f4[2:0]`` is disabled (also in V0, section 6.1)
0x27    VINS      ``vd[f4[2:0]] = rs[15:0]``, scalar ``rs`` in the ``va`` field; other lanes kept
0x28    VPERM     ``vd[i] = va[vb[i][2:0]]``
0x29    VREV      ``vd[i] = va[7 - i]``
======  ========  ===================================================================================

For VILV, VDILV, VCILV, VCDILV, VROT, VSPLAT, VEXTR and VINS, ``f4`` bits
not named are zero.

6.4 Soft-bit pack and unpack (V1)
---------------------------------

Pack converts the sixteen 16-bit LLRs of ``va`` (values 0 to 7) and ``vb``
(values 8 to 15) to ``W``-bit values and places value *j* at bits
``Wj+W-1:Wj`` of ``vd``. Bits above ``16W`` are zero. ``vd`` is written whole.

With ``s = f4``, each value is ``q = sign(x) * ((|x| + h) >> s)`` with
``h = 2^(s-1)`` for ``s`` > 0 and 0 for ``s`` = 0, so rounding is to nearest
with ties away from zero. ``q`` is then saturated symmetrically to
``+-(2^(W-1) - 1)``, and saturation sets STICKY.PACK. The value ``-2^(W-1)`` is
never produced. The lane mask applies to the inputs: value *j* uses mask bit
``j mod 8``, and a disabled value is packed as 0 without a flag.

Unpack reads eight ``W``-bit values from ``va`` starting at bit ``8Wg``, where
``g = vb[0]`` is the group (the ``vb`` field is an immediate whose bits 4:1 are
zero), sign-extends each and scales it: ``vd[i] = sat16(sext(q_i) * 2^s)``
with ``s = f4``. Saturation sets STICKY.PACK. Disabled lanes keep their value.

======  ========  ======
OP      Name      W
======  ========  ======
0x30    VPACK8    8
0x31    VPACK6    6
0x32    VPACK4    4
0x33    VUNPK8    8
0x34    VUNPK6    6
0x35    VUNPK4    4
======  ========  ======

A six-bit stream is formed by VPACK6 followed by a VST predicated on lanes 0
to 5, which writes exactly the 12 bytes produced.

6.5 Turbo butterfly (V1 ACS, V0 extrinsic; build M only)
--------------------------------------------------------

The constituent code is the 8-state recursive systematic code with feedback
``1 + D^2 + D^3`` and feedforward ``1 + D + D^3``. With the encoder state
``S = 4 s1 + 2 s2 + s3``, where ``s1`` is the most recent register bit, input
``u`` gives the feedback bit ``a = u ^ s2 ^ s3``, the parity ``p = a ^ s1 ^ s3``
and the next state ``4a + 2 s1 + s2``. The trellis is tabulated below.

=====  ===========  =========  ===========  =========
S      next (u=0)   p (u=0)    next (u=1)   p (u=1)
=====  ===========  =========  ===========  =========
0      0            0          4            1
1      4            0          0            1
2      5            1          1            0
3      1            1          5            0
4      2            1          6            0
5      6            1          2            0
6      7            0          3            1
7      3            0          7            1
=====  ===========  =========  ===========  =========

The scalar operand ``rs`` (named by the ``vb`` field) holds ``Lsa`` (systematic
plus a-priori) in bits 15:0 and ``Lp`` (parity) in bits 31:16, both signed.
The branch metric of a transition with input ``u`` and parity ``p`` is
``g(u, p) = u * Lsa + p * Lp``. All sums below are exact.

VACSF (OP 0x38, V1) computes forward metrics from ``va = alpha_k``:
``m(n) = max over the two transitions (S, u) into n of alpha_k(S) + g(u, p)``,
then ``alpha_k+1(n) = sat16(m(n) - m(0))``.

VACSB (OP 0x39, V1) computes backward metrics from ``va = beta_k+1``:
``m(S) = max over u of beta_k+1(next(S, u)) + g(u, p(S, u))``, then
``beta_k(S) = sat16(m(S) - m(0))``.

VEXT (OP 0x30, V0) computes the extrinsic LLR. Its operands are ``vd`` (destination and merge source),
``va`` (alpha_k), ``vb`` (beta_k+1) and the scalar register whose number is
``{1, f4}`` (``r16`` to ``r31``), and the lane written is ``pred`` (bits 2:0),
which for VEXT is a lane index, not a predicate register. With
``Lp`` taken from bits 31:16 of that register (its bits 15:0 are not used) and
``M(u) = max over S of alpha_k(S) + p(S, u) * Lp + beta_k+1(next(S, u))``,
``vd[lane] = sat16(M(1) - M(0))``; the other lanes keep their value. The tail
mask applies: if its bit for ``lane`` is 0, nothing is written.

For VACSF and VACSB the lane mask applies per state lane. A saturation on an
enabled lane sets STICKY.TURBO. ``pred`` selects the mask as usual, and a
normalized metric of state 0 is always 0.

6.6 Viterbi add-compare-select (V0, both builds)
------------------------------------------------

VVACS computes one quarter of a trellis step of the tail-biting convolutional
code of rate 1/3 and constraint length 7 used for control information. Its
generators are ``G0 = 133``, ``G1 = 171`` and ``G2 = 165`` (octal).

**Code and state.** Let ``x[k]`` be the input bit of step *k*. The encoder
state before step *k* holds the six previous input bits, newest in the least
significant bit: bit *b* of the state ``s`` is ``x[k-1-b]``. The most
significant bit of a 7-bit generator taps the current input and its least
significant bit taps ``x[k-6]``, so code bit *n* of the transition from state
``s`` with input ``u`` is

``c_n(s, u) = u XOR parity(s AND T_n)``

where the state masks are ``T_0 = 0x36``, ``T_1 = 0x27`` and ``T_2 = 0x2B``
(bit *b* of ``T_n`` is bit ``5-b`` of ``G_n``). The transition leads to state
``((s << 1) | u) mod 64``. Old states ``j`` and ``j + 32`` (j < 32) therefore
both lead to the new states ``2j`` (u = 0) and ``2j + 1`` (u = 1).

**Metric bank.** The 64 path metrics of a step are 16-bit values in a bank of
eight vector registers: the metric of state ``8q + i`` is lane *i* of register
*q* of the bank. A kernel alternates two banks, one holding the old metrics
and one receiving the new.

**Soft bits.** The scalar source holds the three soft bits of the step as
signed 8-bit values in the byte order of the soft-bit pack: ``L_n`` is bits
``8n+7:8n`` (n = 0, 1, 2), and bits 31:24 are ignored. A positive soft bit
favours a code bit of 1, as for the turbo instructions. The branch metric of a
transition is the sum of the soft bits signed by its code bits:

``bm(s, u) = sum over n of (c_n(s, u) ? +L_n : -L_n)``

so ``bm`` lies in -384..384.

**Operation.** VVACS of group *r* (0 to 3) reads the old metrics of states
``8r`` to ``8r + 7`` from ``va`` and of states ``8r + 32`` to ``8r + 39`` from
``va + 4``, and writes the new metrics of states ``16r`` to ``16r + 15``. For
new state ``t' = 16r + t`` (t = 0 to 15), with ``i = t >> 1``, ``u = t & 1``
and ``j = 8r + i``:

* ``lower = va[i] + bm(j, u)`` and ``upper = (va+4)[i] + bm(j + 32, u)``,
  both modulo 2^16,
* ``dec[t] = 1`` when the 16-bit wrapping difference ``upper - lower`` is
  greater than zero as a signed value, and 0 otherwise (a tie keeps the lower
  old state),
* the new metric is ``upper`` when ``dec[t]`` is 1 and ``lower`` otherwise.

New metrics ``t`` = 0 to 7 go to lanes 0 to 7 of ``vd`` and ``t`` = 8 to 15 to
lanes 0 to 7 of ``vd + 1``, so with the new bank starting at register ``B``,
``vd = B + 2r``. The scalar destination receives ``{16'b0, dec[15:0]}``.
Metrics wrap and are never normalized or saturated, and VVACS sets no sticky
flag.

Because every generator taps both the current input and ``x[k-6]``,
``bm(j, 1) = bm(j + 32, 0) = -bm(j, 0)`` and ``bm(j + 32, 1) = bm(j, 0)``.
One VVACS therefore needs only the eight branch metrics ``bm(8r + i, 0)``.

**Exactness of the wrapping compare.** Within one step every branch metric
lies between ``bm_min`` and ``bm_max`` with ``bm_max - bm_min`` at most
``2 * 3 * 128 = 768``. From equal starting metrics, the spread (largest minus
smallest true metric) after *k* steps is at most ``768k`` for *k* below 6.
From step 6 on, every state is reached in six steps from the state that held
the largest metric six steps earlier, because six input bits define it, so no
metric is below that largest one plus ``6 bm_min`` and none is above it plus
``6 bm_max``. The spread therefore never exceeds ``6 * 768 = 4,608``, and the
two candidates of a compare differ by at most ``4,608 + 768 = 5,376``, below
2^15. The sign of the wrapping 16-bit difference is then the sign of the true
difference, and every stored metric is the true metric modulo 2^16.

**Encoding.** VVACS uses the V format with the fields below. It has no
predicate: the ``pred`` field holds the group.

=========  ======  ==============================================================
Bits       Field   Use
=========  ======  ==============================================================
21:17      vd      Even register of the destination pair ``vd``, ``vd + 1``
16:12      va      Lower old register; the upper one is ``va + 4``
11:7       vb      Scalar source holding the soft bits (``r0`` to ``r31``)
6:3        f4      Scalar destination ``r(16 + f4)`` (``r16`` to ``r31``)
2          --      Must be zero
1:0        r       Group of the step
=========  ======  ==============================================================

A VVACS with an odd ``vd``, with ``va`` of 28 or more (so that ``va + 4``
would pass ``v31``) or with bit 2 set is illegal. The group is never taken
from a register number, so a bank may start at any register ``B`` with
``B + 7`` at most 31 and ``B`` even for the destination pairs. Both old
registers and the scalar source are register reads for the interlocks and
bypass, and the pair and the scalar destination are three writes. VVACS
writes all 16 metrics and the scalar destination whatever the predicate
registers and the tail mask of its bundle hold. The destination pair may
overlap the old registers, because every read precedes the writes.

**Worked step.** Take ``r = 1``, lane ``i = 2``, so ``j = 10`` (binary
001010) and ``j + 32 = 42``, soft bits ``L = (50, -20, 7)`` (scalar
``0x0007EC32``), and old metrics 1,000 (state 10) and 990 (state 42). The
code bits of ``(10, 0)`` are ``parity(10 AND 0x36) = 1``,
``parity(10 AND 0x27) = 1`` and ``parity(10 AND 0x2B) = 0``, so
``bm(10, 0) = 50 - 20 - 7 = 23``. The results are listed below.

==========  ===  ====================  ====================  ===  ======
New state   t    lower                 upper                 dec  Metric
==========  ===  ====================  ====================  ===  ======
20          4    1,000 + 23 = 1,023    990 - 23 = 967        0    1,023
21          5    1,000 - 23 = 977      990 + 23 = 1,013      1    1,013
==========  ===  ====================  ====================  ===  ======

Lane 4 of ``vd`` receives 1,023, lane 5 receives 1,013, and bits 4 and 5 of
the scalar destination are 0 and 1. With old metrics 32,760 and 32,740 the
lower candidate of state 20 wraps to -32,753 (0x800F), the wrapping difference
``upper - lower`` is -66, and state 20 keeps -32,753 with a decision of 0.

6.7 Radix-4 FFT butterfly (V0, both builds)
-------------------------------------------

VFFT4 computes four radix-4 decimation-in-frequency butterflies at once, one
for each complex element of a vector register. A complex sample is a lane
pair as in section 6.2: lane ``2k`` holds the real part and lane ``2k + 1``
the imaginary part of element *k* (k = 0 to 3).

**Operands.** Butterfly *k* takes its four inputs from element *k* of four
registers, two even-odd pairs:

=========  ===================  ===================
Input      Register             Element
=========  ===================  ===================
``x0``     ``va``               *k*
``x1``     ``va + 1``           *k*
``x2``     ``vb``               *k*
``x3``     ``vb + 1``           *k*
=========  ===================  ===================

**Operation.** With all sums exact (each part of ``a0`` to ``b1`` fits 17
bits and each part of an output 18 bits),

* ``a0 = x0 + x2``, ``a1 = x0 - x2``, ``b0 = x1 + x3``, ``b1 = x1 - x3``,
* ``y0 = a0 + b0``, ``y2 = a0 - b0``, ``y1 = a1 + R(b1)``, ``y3 = a1 - R(b1)``,

where ``R`` multiplies by ``-j`` in the forward direction and by ``+j`` in the
inverse direction. For ``b1 = (br, bi)`` the forward ``R(b1)`` is ``(bi, -br)``
and the inverse ``R(b1)`` is ``(-bi, br)``. Each real and imaginary part ``z``
of an output is written as ``sat16(rnd(z, s))``, with ``rnd`` of section 6.2
(ties towards plus infinity) computed without overflow. An output part lies in
-131,072..131,070, and the rounding add needs 19 bits.

The half bit selects which two outputs the syllable writes:

=====  ====================  ====================
Half   ``vd`` element *k*    ``vd + 1`` element *k*
=====  ====================  ====================
0      ``y0``                ``y1``
1      ``y2``                ``y3``
=====  ====================  ====================

Two VFFT4 with the same sources and halves 0 and 1 therefore make four whole
butterflies.

**Mask and sticky flag.** VFFT4 is predicated. Bit *i* of the effective lane
mask (section 3) enables lane *i* of both ``vd`` and ``vd + 1``, and a
disabled lane keeps its old value in both registers. STICKY.VALU is set when
``sat16`` clamps a part that the syllable writes on an enabled lane. The two
outputs of the other half are not written and never set the flag.

**Encoding.** VFFT4 uses the V format with the fields below.

=========  =======  =============================================================
Bits       Field    Use
=========  =======  =============================================================
21:17      vd       Even register of the destination pair ``vd``, ``vd + 1``
16:12      va       Even register of the pair ``x0``, ``x1``
11:7       vb       Even register of the pair ``x2``, ``x3``
6          f4[3]    Half: 0 writes ``y0`` and ``y1``, 1 writes ``y2`` and ``y3``
5          f4[2]    Direction: 0 forward (``-j``), 1 inverse (``+j``)
4:3        f4[1:0]  Rounding shift ``s``, 0 to 3
2:0        pred     Lane predicate
=========  =======  =============================================================

A VFFT4 with an odd ``vd``, ``va`` or ``vb`` is illegal. All four sources are
register reads for the interlocks and bypass, and the destination pair is two
writes (rule 4 of section 2.2). Every read precedes the writes, so the
destination pair may overlap the sources of the same syllable.

**Programming rules.** The second VFFT4 of a butterfly reads its sources after
the first has written, so the first half must write a pair that is disjoint
from the sources of the second. For example ``VFFT4 v0, v0, v2`` with half 0
followed by half 1 on the same sources reads the new ``v0`` and ``v1`` as
``x0`` and ``x1``, which is not a butterfly. A radix-2 butterfly is VFFT4 half
0 with zero registers as ``x1`` and ``x3``: it writes ``x0 + x2`` and
``x0 - x2`` with the rounding above, and its destination must leave the zero
registers intact for the next use.

**Scaling.** A shift of 2 keeps every output part within 16 bits, except a
part of 131,070, which needs two input parts of -32,768 and rounds to 32,768,
so it saturates. It does not bound the modulus of an output, which can reach
32,767 times the square root of 2. A twiddle product off the axes then turns
that modulus into one part and saturates VCMULR. A shift of 3 bounds the
modulus of every output by ``4 * 32,768 * sqrt(2) / 8``, about 23,170, and a
shift of 2 on inputs of that modulus keeps the bound. Section 10.4 gives the shifts of the 128-point
kernels and their total scaling.

**Worked example.** Take element *k* = 0, the forward direction and half 1,
with ``x0 = (100, 200)``, ``x1 = (10, 20)``, ``x2 = (30, 40)`` and
``x3 = (1, 2)``. Then ``a0 = (130, 240)``, ``a1 = (70, 160)``,
``b0 = (11, 22)``, ``b1 = (9, 18)`` and ``R(b1) = (18, -9)``, so the outputs
are those listed below.

======  ==============  ==============  ============
Output  Exact           s = 1           Written
======  ==============  ==============  ============
y0      (141, 262)      (71, 131)       no (half 0)
y1      (88, 151)       (44, 76)        no (half 0)
y2      (119, 218)      (60, 109)       ``vd``
y3      (52, 169)       (26, 85)        ``vd + 1``
======  ==============  ==============  ============

For a saturating case take every element with ``x0 = (32767, 32767)``,
``x1 = (-32767, 32767)``, ``x2 = (-32767, -32767)`` and
``x3 = (32767, -32767)``, forward. Then ``a0 = b0 = (0, 0)``,
``a1 = (65534, 65534)``, ``R(b1) = (65534, 65534)``, ``y0 = y2 = y3 = (0, 0)``
and ``y1 = (131068, 131068)``. At ``s`` = 2 the parts of ``y1`` round to
``(131068 + 2) >>> 2 = 32767`` with no saturation. At ``s`` = 1 they saturate
to 32,767: half 0 sets STICKY.VALU on every enabled lane pair, and half 1,
which writes zeros, does not set it.

7 Hardware loops
================

7.1 Setup
---------

Two hardware loops, 0 and 1, each have START, END, COUNT and MODE registers,
memory-mapped in the LOOP page (Cascais-DSP Interface Specification, section
4) and set by LOOPI and LOOPR. Loop 1 is meant to nest inside loop 0; either
can be used alone. START is the address of the first bundle of the body and
END is the address of the first bundle after the body. The body is the
address range ``[START, END)``.

A setup bundle at address ``PC`` with ``n`` syllables sets ``START = PC + 4n``,
``END = PC + 4 * end10``, ``COUNT`` to ``count10`` (LOOPI) or ``rs1`` (LOOPR),
and MODE.ELEMENT to ``elem``. If COUNT is not zero, MODE.ACTIVE is set and the
next bundle is START. If COUNT is zero, MODE.ACTIVE is cleared, COUNT stays
zero and the next bundle is END, so the body is skipped. The setup syllable
may share its bundle with syllables of the other slots. An ``end10`` that
makes END not greater than START is illegal. A setup bundle never ends a
loop body itself.

A LOOPR runs with the timing of a LOOPI (section 10.1) when at least three
bundles lie between the bundle that writes its count register and the setup
bundle, or at least five when a load writes it and the load is not held by a
DTCM wait. Fetch then reads the count from the register file as the setup is
aligned. At a shorter distance the result is the same, and only the timing
differs.

7.2 Loop-back
-------------

After a bundle commits that has no taken branch, jump, trap or loop setup and
whose fall-through address equals the END of an active loop, the loop is
evaluated, loop 1 before loop 0. The step is 8 in element mode and 1
otherwise. If COUNT is greater than the step, COUNT decreases by the step and
the next bundle is START. Otherwise COUNT becomes 0, ACTIVE clears and
execution falls through. When loop 1 falls through at a bundle that also ends
loop 0, loop 0 is evaluated at the same bundle. When loop 1 loops back, loop
0 is not evaluated. A trip count of 1 runs the body once, and in element mode
the trip count is the element count divided by 8, rounded up.

7.3 Tail mask
-------------

A bundle at address ``A`` has the tail mask ``T = T0 & T1``, where ``Tn`` is
``(1 << COUNT) - 1`` if loop *n* is active, in element mode, has COUNT < 8 and
``START <= A < END``, and ``0xFF`` otherwise. The mask follows from the
architectural loop state alone, so an interrupt taken inside the tail
iteration returns into the same masked iteration.

8 Sticky flags
==============

STICKY holds the flags below. A flag is set when a committed syllable
saturates on an enabled lane and is cleared only by CSRW STICKY or a reset.

=====  ========  ===========================================================
Bit    Name      Set by
=====  ========  ===========================================================
0      SCALAR    ADDS, SUBS, ADDH2S, ADDPK
1      MAC       VMAC, VMSU, VCMUL to VCMACJ, VRND, VMULR, VCMULR (VMUL never)
2      VALU      VADDS, VSUBS, VABS, VNEG, VSHLS in either vector slot, VFFT4
3      PACK      VPACK8 to VUNPK4
4      TURBO     VACSF, VACSB, VEXT
=====  ========  ===========================================================

VVACS sets no flag.

9 Privilege and traps
=====================

9.1 Modes and domains
---------------------

The core runs in user or supervisor mode, in one of eight domains. The MPU
checks fetches and DTCM accesses with the current mode and domain. RETT, WFI
and control-register access outside the LOOP page need supervisor mode.

9.2 Causes
----------

The trap causes are listed below in priority order. When a bundle has several
faults, the one listed first is taken.

=====  ============  ===========================================================================
Code   Name          Condition
=====  ============  ===========================================================================
3      FETCH_FAULT   The MPU denies execute on a syllable of the bundle, or a syllable lies
                     outside the ITCM and is not fetched through the instruction cache
13     FETCH_ERROR   A syllable of the bundle comes from a cache line whose refill failed
                     with a bus error
1      ILLEGAL       A bundle rule of section 2.2 is broken
2      PRIVILEGED    RETT, WFI or a control-register access outside the LOOP page in user mode
10     NEST_FAULT    RETT while ``TRAP_CAUSE.INTERRUPT`` is 1 and the priority stack is empty
4      MISALIGNED    A misaligned data access
11     QPP_FAULT     A VLDQ or VSTQ lane outside the block or sharing a bank (section 5.5.3)
5      LOAD_FAULT    A load denied by the MPU or outside DTCM and the control page
6      STORE_FAULT   A store denied by the MPU or outside DTCM and the control page
7      MMIO_FAULT    An unmapped or refused control-register access, or two in one bundle
9      MPU_CONFLICT  An MPU control-register write and a DTCM access in one bundle
8      TRAP          A TRAP syllable (not a fault, see below)
12     DATA_ERROR    An uncorrectable DTCM half in an access of an older bundle (section 9.7)
=====  ============  ===========================================================================

FETCH_FAULT and FETCH_ERROR are ranked by address, not by the table: the
syllables of a bundle are taken in address order, and the first one that lies
in a denied line or in a failed line gives the cause. A failed line is never
read, so its words carry no stop bit and the length of a bundle that starts in
it is unknown. Such a bundle raises FETCH_ERROR at its own address, whatever
line follows. A bundle that starts in a good line and runs on into a denied or
failed line raises FETCH_FAULT or FETCH_ERROR for that line.

An interrupt sets ``TRAP_CAUSE`` to bit 31 (INTERRUPT) plus its source number
in bits 4:0 (section 9.4). Interrupts are not faults. DATA_ERROR is not a
fault of the bundle it replaces, and it is not ranked with the faults above
(section 9.7).

9.3 Trap entry and return
-------------------------

A faulting bundle commits nothing. Trap entry sets ``EPC`` to the faulting
bundle's address, ``CAUSE``, and ``TVAL`` (the data address of section 5.3 or
5.5.3 for causes 4 to 7, 9 and 11, the bundle address otherwise, FETCH_ERROR included), saves the mode in STATUS.PPRIV, STATUS.IE
in STATUS.PIE and the domain in STATUS.PDOMAIN, clears STATUS.IE, enters
supervisor mode and continues at ``TVEC``. The domain is unchanged.

A bundle holding TRAP commits its other syllables, then enters the trap with
``CAUSE = 8``, ``EPC`` set to its fall-through address and ``TVAL = imm12``.

Interrupt entry is the same as fault entry, with ``EPC`` set to the address of
the bundle that was replaced, ``CAUSE`` as in section 9.2 and ``TVAL`` equal
to ``EPC``. It also pushes the current interrupt level on the priority stack
and raises the level to the priority of the source (section 9.5).

A fault in a bundle executed while STATUS.IE is 0 is a double fault. The core
stops in the fault state: nothing of the bundle commits, the trap registers
are unchanged, the fault address (the bundle address) and the syndrome are
latched for the host, and the host interrupt is raised. Only a reset leaves
the fault state.

RETT sets ``PC = EPC``, the mode from PPRIV, STATUS.IE from PIE and the domain
from PDOMAIN. Its bundle's other syllables commit. If ``TRAP_CAUSE.INTERRUPT``
is 1, RETT also pops the priority stack into the interrupt level. A RETT after
a fault or TRAP leaves the level alone. The pop and the NEST_FAULT check use
``TRAP_CAUSE`` as it stood before the bundle, so a write to it in the RETT
bundle does not count.

9.4 Interrupt sources
---------------------

The interrupt controller has the 26 sources below. Each has an enable bit and
a 4-bit priority in the IRQ page (Cascais-DSP Interface Specification, section
4.6).

==========  ==============  ===============================================================
Source      Name            Pending while
==========  ==============  ===============================================================
0 to 15     EXT(n)          Line ``irq[n]`` is high after the synchronizer. Not latched.
16 to 19    DMA_DONE(n)     Latched when DMA channel n completes a descriptor with IRQ set
20 to 23    DMA_ERR(n)      Latched when DMA channel n stops on an error or an abort
24          DOORBELL        Latched when 1 is written to ``SYS_DOORBELL_C``
25          ECC             ``SYS_ECC_STATUS.CORRECTED`` or ``UNCORRECTABLE`` is 1. Not
                            latched.
==========  ==============  ===============================================================

A latched source stays pending until 1 is written to its bit of
``IRQ_PENDING``. An event in the same cycle as that write leaves the bit set.
An external source follows its line and cannot be cleared by a write, so a
handler must quiet the device that drives the line before it returns. The ECC
source is cleared through ``SYS_ECC_STATUS``.

A source is eligible when it is pending and enabled and its priority is
greater than the current interrupt level. A priority of 0 therefore never
interrupts. Among eligible sources the highest priority wins, and the lowest
source number breaks a tie.

9.5 Taking an interrupt and nesting
-----------------------------------

The interrupt level is 0 while no interrupt is being served. An interrupt is
taken when STATUS.IE is 1 and an eligible source exists. It is taken at the
commit point in place of the bundle in EX2, which commits nothing and whose
address becomes ``EPC``. If EX2 holds no bundle, ``EPC`` is the address of the
next bundle to execute. The same flush and redirect that a fault uses clears
every younger bundle.

Entry pushes the current level on the priority stack and sets the level to
the priority of the source. RETT with ``TRAP_CAUSE.INTERRUPT`` set pops it.
Because an interrupt is taken only above the current level, every entry
raises the level, so the stack never holds more than 15 entries and cannot
overflow. ``IRQ_LEVEL`` is read only. A RETT with INTERRUPT set and an empty
stack is the fault NEST_FAULT and changes nothing.

A handler that is to be preempted saves ``EPC``, ``CAUSE`` and ``STATUS`` and
sets STATUS.IE. It can then be interrupted only by a source of strictly higher
priority. Before its RETT it clears STATUS.IE and restores the saved
registers.

The events that meet an interrupt at the commit point are resolved as below,
first row first.

======================================  ============================================================
Event at the commit point               Outcome
======================================  ============================================================
Debug halt request or breakpoint        The core halts. The interrupt stays pending and can be taken
                                        after the resume, in place of the first bundle, whose
                                        breakpoint then matches again after the return.
Synchronizing refetch or tail-mask      The refetch is made first, and the interrupt is taken at a
refetch                                 later commit point.
Fault in the bundle in EX2              The interrupt is taken and the bundle commits nothing. The
                                        bundle runs again after the return and faults then.
TRAP or RETT in the bundle in EX2       The interrupt is taken and the bundle commits nothing.
EX2 held for a control-register         The interrupt waits until the hold ends, then replaces the
access or an MPU write                  bundle. A write that has not taken effect is not made.
EX3 held by a DTCM refusal              The interrupt waits until the stall ends. The bundle in EX3
                                        has committed and completes.
Loop-end bundle                         The bundle is replaced. The loop count is unchanged, so the
                                        return runs the same iteration with the same tail mask.
Loop-buffer capture or replay           A capture cut by the redirect is dropped. Replay resumes
                                        after the return when the buffer's tags match.
Single step                             Interrupts are not taken while a step is in progress. A
                                        pending DATA_ERROR is (section 9.7).
Fault state or halted                   Interrupts are not taken. Sources stay pending.
======================================  ============================================================

Selection is made from registered state once a cycle. A change of STATUS.IE
applies from the cycle after the commit that makes it. An IRQ page write, an
entry or a RETT changes the selection from the second cycle after it, and no
interrupt is taken in the cycle after an IRQ page write or an entry.

While the fetcher waits for an instruction cache refill and EX2 holds no
bundle, every cycle is a commit point with an empty EX2. An interrupt,
DATA_ERROR or debug halt is then taken before the awaited bundle, whose
address becomes ``EPC`` or the halt PC, with the latency below. The refill
still completes into the cache, and the awaited bundle is fetched again after
the return.

The interrupt latency is 8 cycles. It is counted from the clock edge at which
``irq[n]`` is first sampled high by the synchronizer to the cycle in which the
handler's first bundle is in EX2, with STATUS.IE set, the source eligible, and
no hold or stall in the pipeline. An internal source pending from the cycle
after its event has a latency of 7 cycles from that event.

9.6 Wait for interrupt
----------------------

WFI commits with the other syllables of its bundle. The core then executes no
further bundle until an eligible source exists (section 9.4) or a debug halt
request arrives. If STATUS.IE is 1 when it wakes, the interrupt is taken with
``EPC`` set to the address of the bundle that follows the WFI bundle, which is
its fall-through address or, at the end of a loop body that loops back, the
loop start. If STATUS.IE is 0, execution continues at that address and no
interrupt is taken. A WFI executed
while a source is already eligible does not wait. A debug halt request during
the wait halts the core with that address as its next bundle. A
single step of a WFI bundle completes the bundle and halts. A pending
DATA_ERROR ends the wait as an eligible source does (section 9.7).

9.7 Data errors
---------------

A core access that reads an uncorrectable half of the DTCM with checking on
(Cascais-DSP Interface Specification, section 9) raises DATA_ERROR, a
machine-check event. The error is found in the read-data cycle, after the
bundle of the access has committed, so the load destination already holds
the stored bits and a partial store has left the failing half unwritten.
DATA_ERROR is therefore asynchronous. It is taken at a bundle boundary as an
interrupt is, outside the rule that exceptions are precise per bundle: it
replaces the bundle then in EX2, which commits nothing and whose address
becomes ``EPC``, and every older bundle has committed. Between the bundle of
the access and the bundle replaced, at most B + 2 younger bundles commit,
where B is the wait bound of the access's port (``SYS_ARB_BOUND``), so at
most 10 with the reset settings.

Entry is fault entry with ``CAUSE = 12`` and INTERRUPT 0, ``TVAL`` the byte
address of the failing half, and no change to the interrupt level. Each
access carries the STATUS.IE under which its bundle committed, and that bit
decides the outcome:

* IE was 1. DATA_ERROR is pending and is taken at the first commit point at
  which STATUS.IE is 1, ahead of any interrupt and whatever the interrupt
  level. A bundle that cleared IE, such as a TRAP in the same bundle as the
  access, or a trap or interrupt taken in between, delays it until IE is set
  again.
* IE was 0, as in a handler whose trap registers are live, or in the bundle
  of a RETT. The error is a double fault at the next commit point, whatever
  STATUS.IE is by then. The core stops in the fault state with
  ``SYS_FAULT_ADDR`` set to the address of the bundle replaced and
  ``SYS_FAULT_SYND`` to the first cause and DATA_ERROR.

While a DATA_ERROR is pending, a later error of an access made with IE at 1
is merged into it and only the first ``TVAL`` is kept, and a later error of
an access made with IE at 0 still stops the core. The LS0 and LS1 requests
of one bundle report apart when they are granted in different cycles, so one
bundle can raise two DATA_ERRORs if the first is taken before the second
request reports. The DTCM error log sees
every one of them. A pending DATA_ERROR ends
WFI. With STATUS.IE at 1 it is then taken with ``EPC`` the address of the
next bundle, and with IE at 0 execution continues. A single step takes a
pending DATA_ERROR before the step's bundle and halts at the handler's first
bundle. A debug halt leaves it pending, and a core reset drops it.

10 Timing (informative)
=======================

10.1 Latencies
--------------

The result latencies from issue to use by a dependent bundle are given below.
The pipeline interlocks, so code is correct for any spacing.

=========================================================  =======
Result                                                     Cycles
=========================================================  =======
Scalar ALU, CSRR, PGET, predicate logic, post-increment    1
MUL, MULH, MULHU                                           2
Vector ALU, MAC, permute, pack, turbo, vector compares     2
VVACS (metrics and decisions)                              2
VFFT4                                                      2
Loads (DTCM and control registers)                         4
VLDQ, QGETB, QGETP, QGETH                                  4
=========================================================  =======

A QPP setup takes effect for the next QPP syllable in program order with no
stall, so a VLDQ or VSTQ may sit in the bundle right after the setup of its
engine.

A branch predicted correctly costs no cycle after a taken prediction in the
align stage beyond one fetch bubble. A mispredicted branch adds four cycles.

A hardware loop costs no cycle. From the setup bundle to the first bundle
after the loop, one bundle issues every cycle, whether the body is fetched from
the ITCM or replayed from the loop buffer, for any trip count, including 0 and
1, for nested loops that end on the same bundle, and for a masked tail. The
exceptions are listed below, with the cost added to the loop.

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Case
     - Cost (cycles)
   * - A LOOPR with fewer bundles after the write of its count than section 7.1
       requires, and a count of 0
     - 4
   * - The same, with the exit in one of the first two bundles after the setup
     - 4
   * - The same, with a masked tail in one of the first two bundles after the
       setup
     - 5
   * - The same, with three trips or fewer otherwise
     - up to 2
   * - A LOOPR of count 0 whose END has not been fetched, on the first run of
       that setup since a redirect
     - 1
   * - A LOOPI of count 0 whose END has not been fetched, when its setup
       bundle reaches the align stage in the cycle its last line is read,
       which can happen only in the first bundles after a redirect, a taken
       branch or a restart of the line fetcher
     - 1
   * - A LOOPI of count 0 that shares its END with the loop set up in the
       bundle before it, when END is the first word of a 32-byte line and the
       body of the enclosing loop is already fetched
     - 1
   * - A loop with a body of one bundle whose setup is aligned in the cycle
       its line is read and whose END lies in the next two lines, which can
       happen only right after a redirect, a taken branch or a restart of the
       line fetcher (not seen in the measured sweeps)
     - up to 1

A LOOPR at a shorter distance than section 7.1 requires costs nothing when it
has four trips or more. The figures were measured by ``make test`` with the
top-level loop sweep (``top_loop_sweep``), whose register counts are written
by a MOVI or a load zero to six bundles before the setup, and with the fetch
unit bench (``fetch_grid_register``, ``fetch_grid_register_late``).

Code in system memory whose lines are all in the instruction cache runs in
exactly the cycle count of the same code in the ITCM at the same offset
within 64 bytes, loops and the loop buffer included. With no other traffic on
the system master and a slave whose first beat follows the accepted request by
L cycles, a demand miss delays its line at the fetcher by at most L + B + 4
cycles over a hit, where B is the number of beats of a line (4 in build M, 8
in build N). In build N, L is the time from the address phase of the refill
to its first data beat, wait states included. Both are measured by
``make test`` (``top_icache_timing``, ``top_icache_miss`` and their ``_n_``
versions).

A demand miss whose half's refill slot holds a refill of another line, such
as the next-line prefetch after a branch, waits for that refill to finish and
then makes its own. Under the same conditions it delays its line by at most
2 (L + B) + 4 cycles over a hit. This is measured by ``make test``
(``top_icache_miss_prefetch`` and ``top_n_icache_miss_prefetch``), which
branches from line n to a line of the half that n + 1 was prefetched into.

10.2 Turbo half-iteration schedule
----------------------------------

The half-iteration runs the forward recursion of window ``w+1`` interleaved
with the backward recursion and extrinsic of window ``w``, so the two-cycle
ACS latency is hidden. One pass of the inner loop handles eight forward and
eight backward trellis steps.

The DTCM layout spreads the streams over the eight banks. Each 64-bit bank
word holds two steps of ``{Lp, Ls}`` (banks chosen by address bits 5:3). The
alpha store of a window is 16 bytes a step, so consecutive steps use bank
pairs {0,1}, {2,3}, {4,5}, {6,7}. The a-priori array is read by LH at the
interleaver addresses, one 16-bit value a step at a pseudo-random bank.

The load-store work for eight forward and eight backward steps is listed
below.

=================================================  ===========  ==========
Operation                                          Forward      Backward
=================================================  ===========  ==========
LD of two ``{Lp, Ls}`` words                        4            --
LH gather of a-priori (CIRC with register step)    8            --
SD of two ADDPK results for the backward pass       4            --
VST of alpha                                        8            --
LD of two stored ADDPK results                      --           4
VLD of alpha                                        --           8
VST of eight extrinsic values                       --           1
Total                                               24           13
=================================================  ===========  ==========

The 37 load-store operations take 19 bundles on two load-store slots. In the
same 19 bundles V1 issues 8 VACSF and 8 VACSB, V0 issues 8 VEXT, and the
scalar slot issues 8 ADDPK and 8 ADDM for the interleaver step, all within one
operation a slot a bundle. The body therefore takes 19 cycles for eight bits
of each recursion, 2.375 cycles a bit, leaving 0.125 cycles a bit for DTCM
stalls and window start-up within the 2.5 cycle target.

10.3 Viterbi decode kernel
--------------------------

The tail-biting decoder runs the trellis over the circular buffer of the
block's soft bits several times (wrap-around decoding). Every metric starts at
0 and the metrics carry over from one pass to the next. The kernel stores the
decisions of every step in a circular buffer of *K* steps, so at the end the
buffer holds those of the last pass, step *k* at offset ``8k`` (four
decision halfwords, group *r* at ``8k + 2r``).

Each soft-bit word holds the three soft bits of one step (section 6.6) and is
read with a circular LW. One step takes four bundles with no stall. The four
VVACS run in group order 0, 1, 2, 3, so each reads metrics written at least
two bundles earlier: group 0 of a step reads registers 0 and 4 of the bank
written by groups 0 and 2 of the step before. The schedule of one step, with
old bank ``A``, new bank ``B`` and bundles counted from the step's first, is
listed below.

======  ===========================  =============================  ===========================
Bundle  V0                           LS0                            LS1
======  ===========================  =============================  ===========================
0       VVACS ``B``, ``A``, r = 0    LW next step's soft bits       --
1       VVACS ``B+2``, ``A+1``, 1    SH decision of group 2 *       SH decision of group 3 *
2       VVACS ``B+4``, ``A+2``, 2    --                             --
3       VVACS ``B+6``, ``A+3``, 3    SH decision of group 0         SH decision of group 1
======  ===========================  =============================  ===========================

The entries marked * store the decisions of the step before. The two SH of one
bundle write the two halves of one aligned word, which the load-store unit
merges into one 32-bit write, because a 16-bit store alone is a partial bank
write that holds its bank for two cycles. The step uses five load-store
operations of its eight slots. The soft-bit load of step *k* + 1 issues four
bundles before its first use, which is the load latency. The scalar slot is
free for address work or for the traceback of another block. A loop body holds
two steps, one from each bank to the other.

Once the last pass ends, the best state is found with modulo-2^16 compares
only: the metric of state 0 is subtracted from all 64 metrics with wrapping
subtraction, which puts every metric in -4,608..4,608 (section 6.6), and the
signed reductions (VMAX, VRMAX, VRMAXI) then pick the largest. The best state
is the lowest-numbered state holding the largest value. A plain signed
compare of the raw metrics is wrong, because a clean block at full-scale soft
bits carries the metric of the correct path past 2^15 within a few dozen
steps.

The traceback runs in the scalar slot from the best state ``s`` at the end of
the last pass, for step *k* = *K* - 1 down to 0: the decoded bit ``x[k]`` is
``s & 1``, the decision ``d`` is bit ``s & 15`` of the halfword of group
``s >> 4`` of step *k*, and the state before step *k* is ``(s >> 1) | (d << 5)``.
The number of passes is chosen by firmware; three passes for a block of 31
bits and two for 45 bits decode a clean block at full-scale soft bits
correctly.

10.4 FFT kernels
----------------

The 128-point forward and inverse kernels are decimation-in-frequency
transforms of three radix-4 stages and one radix-2 stage. They work in place
on 128 complex samples in the DTCM, one word a sample with the real part in
bits 15:0, and read their input in natural order. Two VFFT4 on the same
sources (halves 0 and 1) compute four butterflies, one for each element. In
the radix-4 stages ``y1``, ``y2`` and ``y3`` of the butterfly at offset *n*
are then multiplied by ``W^n``, ``W^2n`` and ``W^3n`` with VCMULR at
``f4`` = 15, from a table of Q15 twiddles. The two kernels differ only in the
direction bit of VFFT4 and in the table they read.

The stages are listed below, with ``W = exp(-2 pi j / 128)`` in the forward
direction.

=====  =========  =============  =====  ==================================  ==============================
Stage  Butterfly  Input spacing  Shift  Twiddles of output *m*, offset *n*  Operand layout
=====  =========  =============  =====  ==================================  ==============================
1      Radix-4    32 samples     3      ``W^(mn)``, *n* = 0 to 31           Loaded lane-parallel
2      Radix-4    8 samples      2      ``W^(4mn)``, *n* = 0 to 7           Loaded lane-parallel
3      Radix-4    2 samples      2      ``W^(16mn)``, *n* = 0 and 1         VCILV from two blocks of eight
4      Radix-2    1 sample       1      None                                VCILV of the stage-3 outputs
=====  =========  =============  =====  ==================================  ==============================

10.4.1 Scaling and saturation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The shifts add up to 8, so the forward kernel computes
``X[k] = 2^-8 sum x[n] exp(-2 pi j nk / 128)`` and the inverse kernel
``x[n] = 2^-8 sum X[k] exp(+2 pi j nk / 128)``. The inverse kernel applied to
the output of the forward kernel, in bin order, returns the input divided by
512.

The shift of 3 in stage 1 bounds the modulus of its outputs by about 23,171 for any
16-bit input (section 6.7). Each later stage keeps the bound up to its own
rounding, and a twiddle of modulus up to 1 + 1.5 * 10^-5 scales it by that
much, so no modulus after any stage exceeds 23,177. No part reaches the 16-bit
limit, neither VFFT4 nor VCMULR saturates, and both kernels leave STICKY clear
for every input, the full-scale inputs of section 6.7 included.

10.4.2 Twiddle tables
~~~~~~~~~~~~~~~~~~~~~

A table holds 33 vectors of four Q15 twiddles (528 bytes), in the element
order in which the stages use them. Each part is ``32768 cos`` or
``32768 sin`` of the angle rounded to the nearest integer and clipped to
-32,768..32,767, so 1 is held as (32767, 0). The inverse kernel reads a second
table of the conjugate twiddles ``W^-e``, quantized in the same way. VCMULR
has no conjugating form, which is why the second table is needed.

The vectors of a table are listed below, for *m* = 1 to 3 and element *k* = 0
to 3.

=========  =====  ===================================  ===========================
Vectors    Stage  Vector                               Element *k*
=========  =====  ===================================  ===========================
0 to 23    1      ``3g + m - 1`` for group *g*         ``W^(m(4g + k))``
24 to 29   2      ``24 + 3h + m - 1`` for half *h*     ``W^(4m(4h + k))``
30 to 32   3      ``30 + m - 1``                       ``W^(16m floor(k / 2))``
=========  =====  ===================================  ===========================

The samples start at a bank offset of 0, the forward table at an offset of 16
bytes and the inverse table at 48 (section 10.4.6). The schedules below place
no two accesses of one bundle in the same bank in either kernel. A twiddle
load that fills a spare slot takes the first pending vector whose banks differ
from those of the other access of its bundle.

10.4.3 Stages 1 and 2
~~~~~~~~~~~~~~~~~~~~~

A group is four butterflies at consecutive offsets *n*. Its four VLD at the
input spacing give ``x0`` to ``x3`` already lane-parallel: ``x0`` and ``x1``
go to one even-odd pair and ``x2`` and ``x3`` to another. Half 0 writes
``y0`` and ``y1`` to a third pair, disjoint from the sources of half 1, as
section 6.7 requires. Half 1 writes ``y2`` and ``y3`` over its own ``x0`` and
``x1``. The VCMULR work in place, and the four outputs are stored where the
inputs were read. A group's loads, butterflies and stores are spread over
three group periods, so three pairs rotate for ``x0`` and ``x1`` and two for
the others.

In stage 1 the inputs of a group lie 128 bytes apart, in the same two banks.
Its loads are therefore paired with the stores of the group two earlier,
which lie 32 bytes away in the other bank pairs, and a group takes six
bundles, bound by its eleven load-store operations. The schedule of group *g*
of stage 1 is listed below, with bundles counted from the group's first.

======  ===========================  ======================  ==============================
Bundle  V0                           LS0                     LS1
======  ===========================  ======================  ==============================
0       --                           VLD ``x0``              VST ``y0`` of *g* - 2
1       VFFT4 half 0 of *g* - 1      VLD ``x1``              VST ``y1`` of *g* - 2
2       VFFT4 half 1 of *g* - 1      VLD ``x2``              VST ``y2`` of *g* - 2
3       VCMULR ``y1`` of *g* - 1     VLD ``x3``              VST ``y3`` of *g* - 2
4       VCMULR ``y2`` of *g* - 1     VLD ``W^n``             VLD ``W^2n``
5       VCMULR ``y3`` of *g* - 1     VLD ``W^3n``            VLD of a stage-2 twiddle vector
======  ===========================  ======================  ==============================

Stage 1 loads the six stage-2 twiddle vectors in bundle 5 of six of its eight
groups, and stage 2 keeps them in registers. A stage-2 group has eight
load-store operations and five V0 operations, so it takes five bundles. Its
stores fall one bundle after the load of the same offset in the group two
later, so a store always meets a load 32 bytes away. The schedule of group
*q* of stage 2 is listed below.

======  ===========================  ======================  ==============================
Bundle  V0                           LS0                     LS1
======  ===========================  ======================  ==============================
0       VCMULR ``y2`` of *q* - 2     VLD ``x0``              --
1       VCMULR ``y3`` of *q* - 2     VLD ``x1``              VST ``y0`` of *q* - 2
2       VFFT4 half 0 of *q* - 1      VLD ``x2``              VST ``y1`` of *q* - 2
3       VFFT4 half 1 of *q* - 1      VLD ``x3``              VST ``y2`` of *q* - 2
4       VCMULR ``y1`` of *q* - 1     VST ``y3`` of *q* - 2   --
======  ===========================  ======================  ==============================

The first group of stage 2 has no stores of an earlier group, and the three
stage-3 twiddle vectors are loaded in its spare slots. A stage starts after
the last store of the stage before it.

10.4.4 Stages 3 and 4
~~~~~~~~~~~~~~~~~~~~~

In stages 3 and 4 the inputs of a butterfly are closer than one register
apart, so V1 transposes them. Both stages run together on chunks of 16
samples, two blocks of eight, and the chunk stays in registers between them.
With ``a0``, ``b0`` the two vectors of the first block and ``a1``, ``b1``
those of the second, the inputs of the four stage-3 butterflies are formed as
listed below. Element *k* holds the butterfly of block ``k mod 2`` at offset
``n = k div 2``, which is why the stage-3 twiddle vectors repeat each twiddle
over two elements.

======  ============================  =============================
Input   Syllable                      Elements
======  ============================  =============================
``x0``  VCILV ``a0``, ``a1``, half 0  Samples 0 and 1 of each block
``x1``  VCILV ``a0``, ``a1``, half 1  Samples 2 and 3
``x2``  VCILV ``b0``, ``b1``, half 0  Samples 4 and 5
``x3``  VCILV ``b0``, ``b1``, half 1  Samples 6 and 7
======  ============================  =============================

After the stage-3 VCMULR, VCILV of ``y0`` and ``y1`` with halves 0 and 1
gives the two inputs of four radix-2 butterflies: the half-0 result holds the
outputs at offset 0, the half-1 result those at offset 1, and element *k*
holds output ``k mod 2`` of block ``k div 2``. ``y2`` and ``y3`` give four
more in the same way. These inputs go to the even registers ``v24``, ``v26``,
``v28`` and ``v30``, whose odd partners hold zero for the whole stage, and
each radix-2 butterfly is one VFFT4 of half 0 with ``va`` and ``vb`` from
them. Its destination pair is ``v20``, ``v21`` or ``v22``, ``v23``, so the
zero registers are never written. The two result pairs are stored in place
without being transposed back.

A chunk takes eight bundles, bound by its eight V1 syllables. V0 issues seven
syllables and the load-store slots eight. The schedule of chunk *c* is listed
below.

======  ============================  ===========================  ====================  ====================
Bundle  V0                            V1                           LS0                   LS1
======  ============================  ===========================  ====================  ====================
0       Radix-2 VFFT4 into ``v22``    VCILV ``x3`` of *c* - 1      VLD ``a0``            VLD ``b0``
        of *c* - 3
1       --                            VCILV of ``y0``, ``y1``,     VLD ``a1``            VLD ``b1``
                                      half 0, of *c* - 2
2       VFFT4 half 0 of *c* - 1       The same, half 1             VST ``v20`` of        VST ``v21`` of
                                                                   *c* - 3               *c* - 3
3       VFFT4 half 1 of *c* - 1       VCILV of ``y2``, ``y3``,     VST ``v22`` of        VST ``v23`` of
                                      half 0, of *c* - 2           *c* - 3               *c* - 3
4       VCMULR ``y1`` of *c* - 1      The same, half 1             --                    --
5       VCMULR ``y2`` of *c* - 1      VCILV ``x0``                 --                    --
6       VCMULR ``y3`` of *c* - 1      VCILV ``x1``                 --                    --
7       Radix-2 VFFT4 into ``v20``    VCILV ``x2``                 --                    --
        of *c* - 2
======  ============================  ===========================  ====================  ====================

10.4.5 Output order
~~~~~~~~~~~~~~~~~~~

The output is in the digit-reversed order of the 4-4-4-2 stages, further
permuted by the register order of the last two stages. It is not the bit
reversal of the BREV addressing mode, so a demapper reads it through an index
table of 128 halfwords, whose entry *k* is the word index in the output of bin
*k*. For the inverse kernel the bin is the time index. Word *p* of the output,
with ``p = 16c + 4q + e`` for *c* = 0 to 7 and *q*, *e* = 0 to 3, holds the
bin

``k = floor(i / 4) + 4 (i mod 4) + 16 (2 floor(q / 2) + (e mod 2)) + 64 (q mod 2)``,

where ``i = 2c + floor(e / 2)`` is the block of eight. Words 0 to 3 hold bins
0, 16, 4 and 20.

10.4.6 Memory layout and cycles
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The DTCM layout of the kernels is listed below.

==============  ======================================================================
Address         Contents
==============  ======================================================================
``0x0100``      CYCLE at the first bundle and after the last store
``0x1000``      Samples, 128 words, read and written in place
``0x1810``      Forward twiddle table, 33 vectors
``0x1C30``      Inverse twiddle table, 33 vectors
``0x2000``      Index table, 128 halfwords
==============  ======================================================================

Six scalar registers serve as pointers, one for each stream of accesses. Every
VLD and VST uses the IMM mode and post-increments its pointer to that
pointer's next address. The second CYCLE read issues 200 bundles after the
first: the first read, 7 bundles of pointer setup, 58 of stage 1, 50 of
stage 2 and 84 of stages 3 and 4, the pipeline fill and drain of each stage
included.

10.4.7 Error bound
~~~~~~~~~~~~~~~~~~

Every rounding of a part errs by at most half an LSB, so a complex value by at
most ``sqrt(2) / 2``. A radix-4 stage adds this once for VFFT4 and once for
the VCMULR rounding, and adds ``|y| * d`` for the twiddle quantization, where
``d`` = 2^-15 is the largest twiddle error (the clipped 1) and ``|y|`` is at
most 23,177. That is 2.121 LSB a stage. The radix-2 stage adds 0.707. An
error passes through a later stage with a gain of at most 1, because a
butterfly shifted by 2 (radix-4) or 1 (radix-2) averages terms of unit
modulus and a twiddle has a modulus of at most 1 + 1.5 * 10^-5. The modulus
of the error of any output against the floating-point transform of the same
input at the scaling of section 10.4.1 is therefore at most
3 * 2.121 + 0.707 = 7.07 LSB.

The inverse kernel passes an error of its input on with a gain of at most
128 / 256, so the inverse of the forward output differs from the input divided
by 512 by at most 7.07 / 2 + 7.07 = 10.61 LSB. The kernel tests require
at most 7.1 LSB for every output and 10.7 LSB for the round trip.

10.5 Turbo decode kernel
------------------------

The decode kernel runs a whole turbo decode of a block of *K* bits in eight
half-iterations. Even half-iterations run constituent decoder 1 in natural
order, and odd ones run decoder 2 in interleaved order. Both use one pass
body of 17 bundles, which advances the forward recursion of one window and
the backward recursion and extrinsic of the window before by eight steps
each. The a-priori values are gathered with VLDQ in the forward recursion and
the extrinsic values are scattered with VSTQ in the backward recursion, on
engine Q0 and engine Q1. Decoder 1 uses plain stride-8 engine sequences and
decoder 2 uses the QPP interleaver ``pi(i) = (f1 i + f2 i^2) mod K``. The
decode runs in build M only, because build N takes VACSF, VACSB and VEXT as
illegal and its DTCM cannot hold the layout.

Each half-iteration computes the recursions of section 6.5 over the block
with the following arithmetic, which the NumPy model of the kernel follows
exactly.

* The branch-metric operand of step *i* is ``ADDPK`` of the step's
  ``{Lp, Ls}`` word and its a-priori value, ``{Lp, sat16(Ls + La)}``.
* The forward recursion starts at step 0 from the metrics of state 0 (0 for
  state 0 and -16,384 for the others) and runs over the whole block with
  VACSF.
* The block is cut into windows of *W* steps. *W* is 32 where 32 divides *K*,
  otherwise the largest of 24, 16 and 8 that divides *K*. The backward
  recursion of window *w* runs from step ``(w + 1) W - 1`` down to
  ``w W`` with VACSB, and VEXT gives the extrinsic value of each step from
  the forward metrics entering the step and the backward metrics after it.
* The backward recursion of the last window starts from the tail metrics:
  three VACSB over the decoder's tail steps, with ``{Lp, Ls}`` operands, from
  the metrics of state 0. Every other window starts from the backward
  metrics that the previous half-iteration of the same decoder reached at the
  window's last step plus one, and from all-zero metrics in the first.
* After half-iteration 7, bit *k* is 1 when
  ``sat16(Ls[k] + e1[k]) + e2[k] > 0``, the sum taken exactly, where ``e1``
  and ``e2`` are the last extrinsic values of decoder 1 and decoder 2 at
  element *k*.

With eight half-iterations the kernel decodes a noiseless block at the full
scale of 8-bit channel values (+-127) correctly at every block size of the
project's interleaver table.

10.5.1 Memory layout
~~~~~~~~~~~~~~~~~~~~

Element *e* of the block owns the 8-byte slot at ``SLOTS + 8e``, in the bank
``(e + SLOTS[5:3]) mod 8``. Both half-iterations gather and scatter halfwords
of the slots. The slot is listed below.

======  =========================================================================
Offset  Contents
======  =========================================================================
0       Extrinsic value of decoder 2 (a-priori value of decoder 1), 0 before the
        decode
2       Extrinsic value of decoder 1 (a-priori value of decoder 2), 0 before the
        decode
4       Systematic channel value ``Ls[e]``
6       Zero
======  =========================================================================

Decoder 1 gathers offset 0 with ``BASE = SLOTS`` and scatters offset 2 with
``BASE = SLOTS + 2``. Decoder 2 gathers offset 2 and scatters offset 0. Each
decoder reads its systematic and parity values as one ``{Lp, Ls}`` word a
step (``Ls`` in bits 15:0) from its own input array in its own step order:
``{Lp1[i], Ls[i]}`` for decoder 1 and ``{Lp2[i], Ls[pi(i)]}`` for decoder 2.
An array holds ``K + W + 8`` words, the last ``W + 8`` of them zero, because
the last phase reads one window and one pass beyond the block.

The DTCM layout is listed below with the sizes at *K* = 6,144 (*W* = 32,
*n* = 192 windows). The layout ends at ``0x1F200``, so the decode of the
largest block fits the 128 KiB DTCM of build M with 3,584 bytes to spare.

============  ==========  ==================================================================
Address       Bytes       Contents
============  ==========  ==================================================================
``0x00100``   64          CYCLE before and after half-iteration *h*, at ``0x100 + 8h`` and
                          ``0x104 + 8h``
``0x001C0``   16          Metrics of state 0, the forward start
``0x001D0``   24          ``{Lp, Ls}`` of the three tail steps of encoder 1, then encoder 2
``0x00200``   768         Decoded bits, bit *k* in bit ``k mod 8`` of byte ``k / 8``
``0x00500``   1,536       Record ring, two windows of pass records (section 10.5.2)
``0x00B20``   6,272       Boundary metrics of decoder 1, ``n + 4`` entries of 32 bytes
``0x023A0``   6,272       Boundary metrics of decoder 2
``0x03C50``   6,240       Engine rows of decoder 1, ``n + 3`` rows of 32 bytes
``0x054D0``   6,240       Engine rows of decoder 2
``0x07000``   24,736      Input array of decoder 1
``0x0D100``   24,736      Input array of decoder 2
``0x13200``   49,152      Element slots
============  ==========  ==================================================================

The pointers of a half-iteration are constants of the program, set with MOVI
and MOVHI (section 10.5.5). The ring descriptors and the metrics of state 0
in ``v31`` are set once, before the first half-iteration. The bases of the
boundary arrays and engine tables are chosen so that the window-change
accesses of section 10.5.4 meet no bank conflict.

Entry ``w + 3`` of a boundary array holds the start metrics of window *w*
(16 bytes, the other 16 unused). Entry ``n + 2`` holds the tail metrics,
which the kernel computes before the first half-iteration. Entries 1 and 2
take metrics that start no window, and entries 0 and ``n + 3`` are not used.

10.5.2 Phases and records
~~~~~~~~~~~~~~~~~~~~~~~~~

A half-iteration runs ``n + 1`` phases of *P* = *W* / 8 passes. Phase *t*
runs the forward recursion of window *t* and the backward recursion of window
``t - 1``, so the backward recursion reads forward metrics one window old.
Phases 1 to ``n - 1`` run in a hardware loop on the full pass body. Phase 0
has no backward window and phase *n* no forward window, so both run outside
the loop without that recursion. The loop still issues the work that its
first and last pass do for the passes next to them. The first pass scatters
stale values through Q1 into slots that the same half-iteration writes
later, and the last pass gathers and loads input for phase *n* at valid
interleaver indices and in the zero tail of the input array, and these
results are not used.

The forward recursion stores, for each pass, a 192-byte record of the eight
forward metrics that enter its steps and the four ``{Lp, Lsa}`` pairs of
its steps. The backward recursion of the next phase reads the record back in
reverse step order. The records of forward pass *p* of window *w* start at
``RING + 192 (P (w mod 2) + p)``, in a ring of two windows. The offsets in a
record are listed below, with forward steps *i* = 0 to 7 of the pass.

============================================  ==================================
Data                                          Offsets by step or pair
============================================  ==================================
Forward metrics entering step *i* (16 bytes)  0, 32, 64, 160, 112, 176, 80, 48
``{Lp, Lsa}`` of steps ``2j`` and ``2j + 1``  24, 16, 96, 144
(8 bytes)
============================================  ==================================

The offsets place the two accesses of every bundle of the pass body in
different banks, and a record is three bank rows long, so every pass meets
the same banks. Of the offsets that do so, the kernel uses those whose
consecutive bundles share the fewest banks. A host beat that waits for a
bank is served in the next cycle before the core, so a bank that two bundles
in a row use can delay the second. The alpha stores, the alpha loads and the pair loads use the
CIRC mode over the whole ring, whose length is ``2 P * 192`` bytes. The
forward and the backward pointers then run through the ring without any
jump, because the backward recursion reads its windows top down in the same
ring order in which the forward recursion wrote them. SD has no CIRC form,
so the first pass of each window sets the pair store pointer from the alpha
store pointer with an ADDI.

10.5.3 Engines
~~~~~~~~~~~~~~

Engine Q0 walks the forward steps up from step 0 over the whole
half-iteration and is set once. Engine Q1 walks each backward window down by
eight steps a pass and is set again at the start of every phase, from a
table of engine rows. A row is 32 bytes: the eight H values at offset 0 and
the eight P values at offset 16, one halfword a lane. Row 0 starts Q0, and
row ``1 + t`` starts Q1 for phase *t*, whose backward window is ``t - 1``.
Rows 1 and ``n + 2`` are not used. Where E = 0 every row holds the same H and
a walk does not change it, so H of Q1 is set once a half-iteration. Only
decoder 2 at *K* = 1,008 sets it at every window change.

Each walk uses a sequence of section 5.5.4, as listed below. The descending
stride walk of decoder 1, which section 5.5.4 does not list, has
``P[j] = x + j``, ``H[j] = K - 8`` and E = 0. A backward window *w* is
walked from ``x = w W + W - 8``.

==================  ======  =========================  =========
Walk                Engine  Sequence                   Start *x*
==================  ======  =========================  =========
Decoder 1 gather    Q0      Stride 8                   0
Decoder 1 scatter   Q1      Stride 8, descending       per row
Decoder 2 gather    Q0      Ascending                  0
Decoder 2 scatter   Q1      Descending                 per row
==================  ======  =========================  =========

For example, at *K* = 1,008 (*W* = 24) the row of phase 1 starts the
descending walk of window 0 at *x* = 16, with
P = (208, 11, 990, 121, 428, 903, 538, 341) and
H = (568, 232, 904, 568, 232, 904, 568, 232).

10.5.4 Pass schedule
~~~~~~~~~~~~~~~~~~~~

In a pass, forward step ``fi`` is step ``8p + i`` of the forward window and
backward step ``bi`` is step ``W - 1 - 8p - i`` of the backward window, for
the pass *p* of the phase. VACSF of ``fi`` issues in bundle ``2i`` and VACSB
of ``bi`` in bundle ``2i + 1``, so each recursion takes exactly its two-cycle
latency a step. VEXT of ``bi`` writes lane ``7 - i`` of ``v24``, so the lane
of every value is its step mod 8, as the scatter needs. The body is listed
below. An entry marked * belongs to the next pass, and one marked + to the
pass before. ``VST a fi`` stores the forward metrics entering ``fi`` and
``VLD a bi`` loads those entering ``bi``. ``LD in`` loads two input words,
``SD`` stores two ``{Lp, Lsa}`` pairs and ``LD rec`` loads two of them back.

======  ==============  =======================  ==============  ==============  ============
Bundle  S               Load-store               Load-store      V0              V1
======  ==============  =======================  ==============  ==============  ============
0       --              VSTQ ``v24`` +           --              VEXTR ``f2``    VACSF ``f0``
1       ADDPK ``f1``    --                       --              VEXT ``b0``     VACSB ``b0``
2       --              VLD a ``b3``             VST a ``f0``    VEXTR ``f3``    VACSF ``f1``
3       ADDPK ``f2``    LD in ``f4``, ``f5``     VST a ``f1``    VEXT ``b1``     VACSB ``b1``
4       --              SD ``f0``, ``f1``        VST a ``f2``    VEXTR ``f4``    VACSF ``f2``
5       ADDPK ``f3``    LD rec ``b4``, ``b5``    VLD a ``b4``    VEXT ``b2``     VACSB ``b2``
6       --              SD ``f2``, ``f3``        VST a ``f3``    VEXTR ``f5``    VACSF ``f3``
7       ADDPK ``f4``    LD in ``f6``, ``f7``     VLD a ``b5``    VEXT ``b3``     VACSB ``b3``
8       --              VLD a ``b6``             VST a ``f4``    VEXTR ``f6``    VACSF ``f4``
9       ADDPK ``f5``    LD rec ``b6``, ``b7``    VLD a ``b7``    VEXT ``b4``     VACSB ``b4``
10      --              VLDQ ``v26`` *           --              VEXTR ``f7``    VACSF ``f5``
11      ADDPK ``f6``    SD ``f4``, ``f5``        VST a ``f5``    VEXT ``b5``     VACSB ``b5``
12      --              LD in ``f0``, ``f1`` *   VST a ``f6``    --              VACSF ``f6``
13      ADDPK ``f7``    LD rec ``b0``, ``b1`` *  VLD a ``b0`` *  VEXT ``b6``     VACSB ``b6``
14      --              SD ``f6``, ``f7``        VST a ``f7``    VEXTR ``f0`` *  VACSF ``f7``
15      --              LD rec ``b2``, ``b3`` *  VLD a ``b1`` *  VEXT ``b7``     VACSB ``b7``
16      ADDPK ``f0`` *  LD in ``f2``, ``f3`` *   VLD a ``b2`` *  VEXTR ``f1`` *  --
======  ==============  =======================  ==============  ==============  ============

The pass issues 16 V1, 16 V0 (8 VEXT and 8 VEXTR, in V0), 8 scalar and 30
load-store syllables. It takes 17 bundles rather than the 16 that the slot
counts allow, for two reasons. First, the eight VEXT of a pass merge into one
register and issue at least two bundles apart, so in 16 bundles they take
every other bundle and leave the eight VEXTR the eight bundles of the other
parity. A VEXTR must issue at least four bundles after the VLDQ whose lanes
it reads and no later than the next VLDQ, and VEXTR of ``fi`` must feed
ADDPK and VACSF of ``fi`` within three bundles. That leaves 13 consecutive
bundles, which hold at most seven of one parity. Second, the halfword writes
of VSTQ hold every bank for a second cycle (Cascais-DSP Interface
Specification, section 8), so the bundle after the scatter carries no DTCM
access. The 28 other accesses then need the 14 bundles that are neither the
scatter, the bundle after it, nor the gather. A 16-bundle pass would have
to place two accesses in the bundle after the scatter, which wait a cycle
for the held banks, so these operations take 17 cycles a pass in any
schedule.

The first pass of each phase differs from the body as follows:

* VACSB and VEXT of ``b0`` start from the boundary metrics in ``v25``, and
  ``b0`` and ``b1`` take ``{Lp, Lsa}`` and forward metrics from the registers
  of ``f7`` and ``f6`` of the pass before (``r23``, ``r22``, ``v6``, ``v5``),
  because that pass stores them only in bundles 11 to 14. The loads of their
  records still issue and are not used, except where *P* = 1 (*K* = 40).
  There every pass is the first of its window, and the kernel leaves those
  loads out.
* Bundle 0 sets the pair store pointer (ADDI), after the scatter of the pass
  before has issued.
* Bundle 1 holds QSETP of Q1. A setup makes no DTCM request, so it may sit in
  the bundle after the scatter.
* Where H of Q1 changes (section 10.5.3), bundle 10 holds QSETH of Q1 beside
  the VLDQ on Q0.
* Bundle 14 stores ``v15``, the final backward metrics of the phase before,
  to its boundary entry, in place of ``VST a f7``.
* Two bundles follow bundle 16. The first holds ``VST a f7`` and the load of
  the next phase's P row, and the second the loads of its boundary metrics
  and, where H changes, its H row, with the LOOPI of the remaining passes.
  Where *P* = 1 the pass keeps 17 bundles. The boundary and P row loads take
  the two slots of bundle 13 and ``VST a f7`` the slot of bundle 15 that the
  left-out loads leave free.

Q1 is therefore set from rows loaded one phase earlier. The registers of the
kernel are listed below.

====================================  =================================================================
Register                              Use
====================================  =================================================================
``r0``, ``r1``                        Alpha store pointer and ring descriptor (CIRC)
``r2``, ``r3``                        Alpha load pointer and ring descriptor (CIRC)
``r4``, ``r5``                        Pair load pointer and ring descriptor (CIRC)
``r6``, ``r7``                        Pair store pointer, boundary pointer
``r8``, ``r21``                       Pointers to the H rows and the P rows
``r9``                                Input pointer
``r10`` to ``r15``, ``r22``, ``r23``  ``{Lp, Ls}``, then ``{Lp, Lsa}``, of ``f0`` to ``f7``
``r16``, ``r17``                      A-priori values from VEXTR, for even and odd steps
``r18`` to ``r20``                    Gather BASE, ``{E, K}`` and scatter BASE, at setup
``r24`` to ``r31``                    ``{Lp, Lsa}`` of ``b0`` to ``b7``, the pair ``b2j``, ``b2j+1`` in
                                      ``r25 + 2j`` and ``r24 + 2j``
``v0`` to ``v7``                      Forward metrics after ``f0`` to ``f7``
``v8`` to ``v15``                     Backward metrics after ``b0`` to ``b7``
``v16`` to ``v23``                    Forward metrics loaded for ``b0`` to ``b7``
``v24`` to ``v28``                    Extrinsic values, boundary metrics, gathered a-priori values,
                                      P row, H row
``v29`` to ``v31``                    H and P rows of Q0 at setup, metrics of state 0
====================================  =================================================================

The setup of a half-iteration also uses ``r6`` to address row 0, and ``r28``
and ``r29`` for the CYCLE stamp. VEXT names its scalar register as ``r16`` to
``r31``, which is why the ``{Lp, Lsa}`` of ``f6``, ``f7`` and of every
backward step sit there.

10.5.5 Cycles
~~~~~~~~~~~~~

A phase in the loop takes ``17 P + 2`` bundles, or 17 where *P* = 1, and
phase 0 and phase *n* take ``17 P`` bundles each. The setup of a
half-iteration issues in free slots of phase *n* of the half-iteration
before. The forward pointers and Q0 are set there, and the backward pointers
and the base of Q1 in phase 0, after the last scatter before them. The first
gather of a half-iteration issues in phase *n* of the one before, ahead of
that half-iteration's last scatter. Where the two share an element (at
*K* = 40 in the half-iterations of decoder 1), VEXTR takes the value from
``v24`` instead of the gathered register. A half-iteration after the first
therefore takes ``(n - 1)(17 P + 2) + 34 P + 1`` cycles with no DTCM wait,
the last cycle being the LOOPI of the phase loop. The first half-iteration
also waits for its own setup, about 20 cycles.

The kernel reads CYCLE once between two half-iterations, after the last
scatter of the first, and stores the value as the end of one and the start
of the other. The cycles a bit of each half-iteration with no DTCM wait are
listed below.

========  ====  ===  ======================  ==============  ===============
*K*       *W*   *n*  Cycles after the first  Cycles a bit    First, cycles
                     (decoder 1, decoder 2)                  a bit
========  ====  ===  ======================  ==============  ===============
40        8     5    103, 104                2.575, 2.600    3.075
1,008     24    42   2,276                   2.258           2.278
1,024     32    32   2,307                   2.253           2.272
6,144     32    192  13,507                  2.198           2.202
========  ====  ===  ======================  ==============  ===============

The 2.5 cycles a bit of the requirements is met at every size but *K* = 40.
There a half-iteration runs six passes for five windows of eight steps, so
it takes 102 cycles at least, 2.55 cycles a bit. Phase 0 cannot overlap
phase *n* of the half-iteration before, because its first steps need
extrinsic values that the last two phases before it compute.

The figures in the table come from the bundle executor of the model, which
issues the program with the latencies of section 10.1, a cycle for two
accesses of one bundle in one bank and a cycle for an access in the bundle
after a VSTQ (``make test``, check ``turbo_decode_model``). DTCM waits from
other requesters add to them.
After the last half-iteration the kernel forms the decoded bits eight
elements at a time from four VLD of slots, seven VDILV, VNEG, VADDS, VCMPLT,
PGET and SB.
