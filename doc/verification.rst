==================================
Cascais-DSP Top-Level Verification
==================================

1 Bench
=======

The top-level bench drives ``cas_top_m`` through its flat ports only. A host
AXI4 master loads a program into the ITCM and data into the DTCM, sets
``SYS_START_PC``, places breakpoint 0 on the program's final self-jump bundle
and writes ``DBG_CTRL.RESUME``. While the program runs, a monitor reads the
commit trace at ``dut.u_dsp.u_core.trace`` on every falling clock edge and a
scoreboard replays each traced bundle on the ISA reference model. Once the core
halts, the bench reads every scalar, vector and predicate register and STICKY
through ``DBG_REG_SEL`` and ``DBG_REG_DATA``, the trap, loop and MPU registers,
and the DTCM, and compares them with the model. The DMA master is tied to an
idle slave, and its outputs are checked to stay idle.

The parts of the bench are listed below.

=================================  ==========================================================
File                               Contents
=================================  ==========================================================
``dv/model/cas_isa_enc.svh``       Instruction table, syllable encoder, program builder with
                                   labels
``dv/model/cas_isa_model.svh``     Reference model: registers, STICKY, loops and tail masks,
                                   privilege and domain, trap registers, MPU, control
                                   registers seen by the core, DTCM and ITCM
``dv/model/cas_isa_gen.svh``       Random bundle generator
``dv/model/tb_model_selftest.sv``  Known-answer checks of the model, no RTL
``dv/tb/cas_tb_host.svh``          Host AXI4 master with random backpressure on all channels
``dv/tb/cas_tb_scoreboard.svh``    Trace against model
``dv/tb/cas_tb_coverage.svh``      Covergroups
``dv/tb/cas_tb_env.svh``           Program runs, debug readback, state compare
``dv/tb/cas_tb_tests.svh``         Scenarios selected by ``+test=NAME``
``dv/tb/tb_cas_top.sv``            Top, clock, port monitors, cycle watchdog
``dv/tb/bench.vlt``                Lint waivers of the bench, each with its reason
``dv/tb/n/bench.f``                The same bench compiled for build N
=================================  ==========================================================

1.1 Reference model
-------------------

The model executes one bundle at a time with every syllable reading the state
before the bundle. A faulting bundle commits nothing and enters the trap with
the cause of highest priority. The MPU is checked at the first and last enabled
byte of each access. CYCLE is not modelled: a CSRR of CYCLE, and a core read of
a SYS register that follows host-side state, take the value the design writes.
Expected values come only from the model or from the hand-computed tables of
the self-test.

1.2 Scoreboard
--------------

Each traced bundle advances the model by one bundle, and the traced pc, next
pc, commit and trap flags and cause must equal the model's. Register writes are
matched per register in program order, because loads write back three cycles
after their bundle commits. A queued write that leaves a register unchanged may
be missing from the trace, and a traced write that leaves it unchanged is
accepted, so a merge with an empty lane mask is not held against either side.
Writes to ``p0`` in the trace are ignored. STICKY changes are matched in order.
A bundle traced after the program's end, before the start, or after a double
fault is an error. The bundle that double-faults may be left out of the trace,
since the core then stops.

1.3 Random programs
-------------------

The generator writes legal bundles of one to five syllables over all five
slots in a random syllable order. Source registers are drawn half of the time
from the last eight destinations, which gives dependency chains at distances of
one to eight bundles. Pointer registers move only by bounded post-increments
and are reloaded before their drift budget runs out, so every access stays in
the 32 KiB data area that the bench initializes. The program also holds forward
branches, hardware loops with nested and shared ends, element-mode tails,
TRAP syllables, faulting accesses and about 3 percent illegal bundles. A trap
handler steps the saved pc over the faulting bundle. The model self-test runs
40 generated programs and requires that every planned trap, and no other, is
taken.

2 Running
=========

A test is selected with ``+test=NAME`` and ``+seed=N``, and ``+verbose`` prints
every bundle as the model commits it. The test list entries are given below.

======================  ========  ====  ==========================================
Name                    Bench     Seed  Plusargs
======================  ========  ====  ==========================================
model_selftest          model     1
top_smoke               tb        1     ``+test=smoke +seed=1``
top_scalar_alu          tb        2     ``+test=scalar_alu +seed=2``
top_scalar_branch       tb        3     ``+test=scalar_branch +seed=3``
top_csr_pred            tb        4     ``+test=csr_pred +seed=4``
top_ls_modes            tb        5     ``+test=ls_modes +seed=5``
top_vector_ops          tb        6     ``+test=vector_ops +seed=6``
top_turbo               tb        7     ``+test=turbo +seed=7``
top_hazards             tb        8     ``+test=hazards +seed=8``
top_illegal             tb        9     ``+test=illegal +seed=9``
top_traps               tb        10    ``+test=traps +seed=10``
top_mpu                 tb        11    ``+test=mpu +seed=11``
top_loops               tb        12    ``+test=loops +seed=12``
top_loops_host          tb        13    ``+test=loops_host +seed=13``
top_loop_overhead       tb        14    ``+test=loop_overhead +seed=14``
top_reset_first_access  tb        15    ``+test=reset_first_access +seed=15``
top_reset_block         tb        16    ``+test=reset_block_traffic +seed=16``
top_reset_core          tb        17    ``+test=reset_core_traffic +seed=17``
top_host_reread         tb        18    ``+test=host_reread +seed=18``
top_debug_control       tb        19    ``+test=debug_control +seed=19``
top_host_bursts         tb        20    ``+test=host_bursts +seed=20``
top_host_traffic        tb        21    ``+test=host_traffic +seed=21``
top_random_1            tb        101   ``+test=random +seed=101``
top_random_2            tb        102   ``+test=random +seed=102``
top_random_3            tb        103   ``+test=random +seed=103``
top_random_long         tb        104   ``+test=random_long +seed=104``
top_n_smoke             tb/n      201   ``+test=smoke +seed=201``
top_n_turbo             tb/n      202   ``+test=turbo +seed=202``
top_n_illegal           tb/n      203   ``+test=illegal +seed=203``
top_n_traps             tb/n      204   ``+test=traps +seed=204``
top_n_mpu               tb/n      205   ``+test=mpu +seed=205``
top_n_random            tb/n      206   ``+test=random +seed=206``
======================  ========  ====  ==========================================

The bench ``tb/n`` is the same bench compiled with ``CAS_TB_BUILD_N`` against
``cas_top_n``. Its model refuses the turbo opcodes, so the turbo test there
checks that VACSF, VACSB and VEXT raise ILLEGAL, and the AHB5 master is tied to
a slave that is always ready and checked to stay idle.

3 Tests
=======

Every top-level test ends with the full state compare of section 1, so the
table below names only what each test adds.

======================  =====================================================================
Test                    Checks
======================  =====================================================================
smoke                   A four-bundle program with a load, a store and a same-bundle read
scalar_alu              Every R and I operation on eight edge values, saturation flags,
                        CSRW STICKY in a bundle that also saturates
scalar_branch           Every branch opcode and hint taken and not taken, CALL, CALLR, JR,
                        a taken branch in the bundle that ends a loop body
csr_pred                Predicate logic, PMOV, PGET, writes to ``p0``, vector compares,
                        VSEL, CSRR and CSRW of STICKY
ls_modes                Every size in IMM mode with imm7 at both ends, REG, CIRC wrapping
                        up and down, BREV, unaligned VLD and VST at every 2-byte offset,
                        predicated stores, LS0 and LS1 on one word
vector_ops              Vector ALU in both slots with predicates, shifts, reductions with no
                        lane enabled, MAC forms into saturation, VRND, VMULR and VCMULR at
                        shifts 0 to 15, every permute, pack and unpack at shifts 0, 3 and 15,
                        a six-lane VST of a VPACK6 result
turbo                   VACSF, VACSB and VEXT with metrics pinned at saturation through
                        normalization, STICKY.TURBO
hazards                 Producers of every latency class consumed at distances 1 to 6, a
                        load overtaken by a younger write of its register, post-increment
                        feeding the next address
illegal                 Every bundle rule of the ISA: slot counts, write conflicts including
                        pairs, post-increments and ``p0``, read ports, odd pair registers,
                        must-be-zero fields, undefined classes and opcodes, bad loop ends,
                        five syllables without a stop bit
traps                   Causes 1 to 9 with neighbouring syllables that must not commit, a
                        VLD running past the DTCM end, user mode in domain 3, TRAP
                        committing its bundle, a double fault with the fault pins and
                        syndrome
mpu                     Regions for code and data, a denied store, an unaligned VLD crossing
                        into a denied granule, a masked tail store and a predicated store
                        ending at the region limit, a region shrink that removes execute
                        from the following code, user domain 1 denied a write
loops                   Trip counts 0 and 1, element counts 0, 1, 5, 8 and 13 set one bundle
                        before the loop, nested loops ending on one bundle, loop registers
                        written by the core with the body following at once, a loop-register
                        read in the bundle that ends the body
loops_host              Element loop of 13 set up through the host port before RESUME
loop_overhead           Nested loops with inner bodies of 1, 8 and 64 bundles and a masked
                        tail, CYCLE read before and after, cycles against the model's bundle
                        count, target 0 overhead cycles
reset_first_access      A read and a write in the first cycle after a block reset, a read in
                        the first cycle after a core reset, ready outputs low during reset
reset_block_traffic     Block reset during host read bursts and a random program, then a
                        new program
reset_core_traffic      Core reset during a loop of loads and MACs, register state after the
                        reset, then the program again
host_reread             Host bursts that write, read and read again 64 words of the DTCM and
                        of the ITCM
debug_control           HALT in a running loop with DBG_STATUS and a register compare, six
                        STEPs of exactly one bundle each, a breakpoint on a loop body bundle
                        hit four times with DBG_PC and two bundles between hits, then RESUME
                        to the end
host_bursts             Write bursts of the FIXED, INCR and WRAP types at sizes 1, 2 and 4
                        with unaligned starts and random strobes into both TCMs, checked
                        against beat addresses and byte lanes computed in the bench,
                        narrow and wrapping ITCM reads, SLVERR for an illegal length, a
                        three-beat WRAP, an 8-byte size, a read-only register, an unmapped
                        offset and a partial register write, DECERR for unmapped addresses,
                        and a write with no strobe that changes nothing
host_traffic            Host write and read bursts on their own DTCM area, each checked,
                        while a random program of 600 bundles runs beside them
random, random_long     Generated programs of 400 and 3,000 bundles
======================  =====================================================================

4 Cover points
==============

The covergroups below are sampled for every bundle that the model commits or
traps. Verilator reports them in the coverage database (``--coverage-user``),
and no test asserts on ``get_coverage()``.

==============  ===================================================================
Covergroup      Bins
==============  ===================================================================
bundle_cg       Syllable count 1 to 5, slot mix (31 combinations), tail mask lanes
                0 to 8, loop-back, count crossed with loop-back
trap_cg         Cause codes 1 to 9
loop_cg         Element mode crossed with counts 0, 1, 5, 8, 13 and others
access_cg       Address bits 3:0, bank, size, load or store, size crossed with
                alignment, store crossed with bank
hazard_cg       Distance from the last write of a source register, 1 to 8 and
                further, scalar or vector, crossed
==============  ===================================================================

5 Corner cases
==============

The corner cases of the requirements and the findings of the design review are
mapped to tests below.

======================================================  ===========================================
Case                                                    Test
======================================================  ===========================================
Trip counts 0 and 1, nested loops ending on one bundle  loops
Interrupt inside a masked tail iteration                Not covered: no interrupt controller yet
MPU reprogramming while a DMA channel is in flight      Not covered: DMA not built
Unaligned load crossing into a denied region            mpu
Metrics pinned at saturation across normalization       turbo
Review 1, refused DTCM request under saturation         Not covered: needs DMA and host load on
                                                        one bank
Review 2, element counts 0, 1, 5, 8, 13 and by MMIO     loops, loops_host
Review 3, MPU shrink and loop-register read             mpu, loops; trap-vector write followed by
                                                        an interrupt not covered
Review 4 and 5, interrupts in buffered loops            Not covered: no interrupt controller yet
Review 6, MPU write with DMA in flight                  Not covered: DMA not built
Review 7, masked tail store at a region limit           mpu
Review 8, turbo kernel cycles per bit                   Not covered here
Review 9, outstanding DMA transfers                     Not covered: DMA not built
Review 10, overlapping LS0 and LS1 accesses             ls_modes, host_traffic (function only, no
                                                        wait bound)
Review 11, zero-overhead outer loop-back                loop_overhead
Review 13, control write behind an older store          Not covered: no refused store can be forced
                                                        without DMA or host load on the bank
Review 14, DMA descriptor completion                    Not covered: DMA not built
Review 15, host access with the core on the bus         Not covered
Review 16, MPU write and DTCM access in one bundle      traps, random
Review 17, host ITCM write and the loop buffer          Not covered
======================================================  ===========================================

6 Readings of the specification
===============================

The model takes the readings below where the specifications leave a choice.
Each is a place where the design may legitimately differ, and a mismatch there
goes to the specification's owner before it is called a design fault.

#. ``LOOPn_END`` holds the first address after the body, as the ISA
   specification (section Hardware loops) states. The Interface Specification
   (section LOOP page) describes it as the last bundle of the body, and the
   loop tests and the register compare follow the ISA.
#. MPU_CONFLICT reports the address of the LS0 syllable in TVAL.
#. A VLD or VST whose lanes are partly disabled is checked against the DTCM
   range and the MPU over its enabled bytes only.
#. PMOV takes ``rs1`` from bits 16:12, and PGET takes ``rd`` from bits 21:17,
   with the remaining bits of the P format zero.
#. Must-be-zero fields are checked only where the ISA names them. The
   generator leaves every other unused field at zero.
#. A bundle that holds TRAP is traced with both commit and trap set.
#. ``DBG_PC`` reads ``SYS_START_PC`` after a core reset.

7 Status
========

The model self-test (``model_selftest``) passes with 141 checks, including 40
generated programs of 7,405 bundles in which 166 planned traps and no others
were taken. Before the RTL top existed, the bench was run against a
behavioural stand-in that executes the model behind the same ports. That run
proves only the bench's own plumbing, and a fault planted in the stand-in's
trace was caught by the scoreboard.

Every top-level test was then run by hand, outside ``make test``, against
``cas_top_m`` and ``cas_top_n`` from the working tree, with a file list of all
RTL units because the build file lists did not yet name them. The results are
listed below. Each failure has been handed over as a short case, and every
failing test stays in the list as a known issue.

======================  ========================================================================
Test                    Result on builds M and N
======================  ========================================================================
smoke, scalar_alu,      Pass
scalar_branch,
csr_pred, ls_modes,
vector_ops, turbo,
hazards, illegal, mpu,
loops, loops_host,
reset_first_access,
reset_block_traffic,
debug_control, random,
random_long,
host_bursts and
host_traffic (M only)
host_reread             Fail. A host read beat of a DTCM word leaves zero in the word, so a
                        second read returns 0. ITCM reads are not affected.
reset_core_traffic      Fail, from the destructive host read above. ``DBG_PC`` also reads 0
                        after a core reset, where reading 7 of section 6 expects
                        ``SYS_START_PC``.
traps                   Fail. After the double fault, with ``halted`` and ``fault`` high,
                        ``DBG_REG_DATA`` answers SLVERR. Every trace and trap-register check
                        before it passes.
loop_overhead           Fail against the target of 0 overhead cycles: 25 extra cycles over 23
                        bundles (inner body of 1 bundle), 15 over 107 (8 bundles) and 15 over
                        779 (64 bundles).
======================  ========================================================================

An earlier run also found that the second register of an LD pair was missing
from the commit trace. The design has since been changed and that case passes.

The following are not built yet: host accesses checked by the MPU and
``SYS_HOST_DOMAIN``, MPU lock, narrow or wrapping reads of the DTCM (held back
while a DTCM read destroys the word), the host interrupt and doorbell,
interrupts, arbiter wait bounds under DMA and host load, and a coverage run with
merged results.
