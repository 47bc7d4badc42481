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
and the DTCM, and compares them with the model. A system memory model answers
the DMA master (an AXI4 slave with random latency and backpressure in build M,
an AHB5 slave with random wait states in build N), and the master's outputs
are checked to stay idle in every test that starts no channel. An arbiter
monitor watches the four requester ports of the DTCM and counts the waits and
bank cycles itself (section 1.5). The tests of DTCM load sample the arbiter
outputs ``wait_cycles`` and ``urgent`` for the log only.

The parts of the bench are listed below, with those of the turbo kernel,
interrupt controller, register-bus arbiter and gate-level benches.

========================================  ==========================================================
File                                      Contents
========================================  ==========================================================
``dv/model/cas_isa_enc.svh``              Instruction table, syllable encoder, program builder with
                                          labels
``dv/model/cas_isa_model.svh``            Reference model: registers, STICKY, loops and tail masks,
                                          privilege and domain, trap registers, MPU, control
                                          registers seen by the core, interrupt controller and
                                          priority stack, WFI, DTCM and ITCM
``dv/model/cas_isa_gen.svh``              Random bundle generator, interrupt handler
``dv/model/tb_model_selftest.sv``         Known-answer checks of the model, no RTL
``dv/tb/cas_tb_host.svh``                 Host AXI4 master with random backpressure on all channels
``dv/tb/cas_tb_scoreboard.svh``           Trace against model
``dv/tb/cas_tb_coverage.svh``             Covergroups
``dv/tb/cas_tb_env.svh``                  Program runs, debug readback, state compare
``dv/tb/cas_tb_tests.svh``                Scenarios selected by ``+test=NAME``
``dv/tb/cas_tb_tests_mem.svh``            Scenarios of the memory path, the MPU and the register
                                          bus, with the host load and the arbiter watch
``dv/tb/cas_tb_tests_arb.svh``            Record of the arbiter monitor, read by the tests
``dv/tb/cas_tb_arbmon.sv``                Arbiter monitor: waits, bank cycles, port rules and the
                                          log of LS grants
``dv/tb/cas_tb_tests_loop.svh``           Loop overhead sweep and loop-buffer tag scenarios, timed
                                          from the commit trace
``dv/tb/cas_tb_tests_irq.svh``            Interrupt scenarios
``dv/tb/cas_tb_tests_dma.svh``            DMA scenarios with the system memory model
``dv/tb/cas_tb_tests_ecc.svh``            DTCM error correction scenarios at the ports, and the
                                          single-bit flips of the random and full-load runs
``dv/common/cas_ecc_ref_pkg.sv``          DTCM code from the specification's check matrix, shared
                                          by the DTCM and top-level benches
``dv/tb/cas_tb_sysmem.svh``               System memory slave on the DMA master port
``dv/tb/cas_tb_dut.sv``                   Design of either build, clock, internal probes and the
                                          bit flips in the DTCM macro models
``dv/tb/tb_cas_top.sv``                   Top, clock, port monitors, cycle watchdog
``dv/tb/bench.vlt``                       Lint waivers of the bench, each with its reason
``dv/tb/n/bench.f``                       The same bench compiled for build N
``rtl/chk/cas_chk_m.f``                   Bound checkers compiled into the top-level benches of
                                          build M, and ``cas_chk_n.f`` those of build N
``dv/tb/kernels/tb_kernels.sv``           Kernel bench of either build, running the kernel that
                                          ``+kernel`` selects
``dv/tb/kernels/cas_turbo_kernel.svh``    Turbo half-iteration kernel on the top level, checked
                                          against case files of the fixed-point model
``dv/tb/kernels/cas_fft_kernel.svh``      128-point FFT kernels on the top level, checked against
                                          the fixed-point model and a floating-point DFT
``dv/tb/kernels/cas_fft_pkg.sv``          FFT kernel programs, their slot schedule and case files
``dv/irq/tb_irq.sv``                      Interrupt controller in ``cas_mpu`` through its register
                                          page, with its own model of sources, priorities and the
                                          level stack
``dv/lsu/arb/tb_regbus_arb.sv``           Register-bus arbiter against the core write protocol
                                          and a host requester
``dv/gate/top.f``                         The top-level bench compiled with ``CAS_TB_GATE`` around
                                          a synthesized netlist
``dv/gate/tb_cas_reset_x.sv``             Control outputs of a synthesized netlist known after a
                                          reset from X
========================================  ==========================================================

The gate-level benches run outside the test list (``make gate-test`` and
``make gate-reset``).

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
be missing from the trace. The design leaves out, for example, the upper
register of a MAC pair whose value does not change. Every traced write must
match a queued write of the same register, also when it leaves the value
unchanged. A traced write to ``p0`` must match a queued write to ``p0``, and its
value is not compared because such writes are discarded. STICKY changes are
matched in order.
A bundle traced after the program's end, before the start, or after a double
fault is an error. The bundle that double-faults may be left out of the trace,
since the core then stops.

An interrupt entry is traced with commit 0, trap 1, ``intr`` 1 and the source
in ``irq_source``, at the pc of the replaced bundle and with TVEC as next pc.
The scoreboard judges it against the model and its own record of the
stimulus: the lines it drives, the events latched in the model (a doorbell
or an IRQ page write by the core, a doorbell written by the host), and the
DMA events it has armed but cannot time. Selection, the line synchronizer and
the two-cycle delay of a committed write make the design lag the model, so
each entry is judged over the last 8 cycles, the latency of ISA section 9.5
(``IRQ_WINDOW``). The source must have been pending, enabled above the level
and under STATUS.IE in that window, each condition in at least one cycle, and
no source that beats it may have been eligible under IE in every cycle of
it. The entry is then applied to the model, and the traced pc and next pc
must match. An armed event that an entry claims is latched in the model at
that point. Otherwise it is latched when the bench sees the channel stop.

Each entry is also judged in its own cycle, with the timing of ISA section
9.5 and the cycle table of the Microarchitecture (section Taking an
interrupt). The offer of cycle c is selected from the controller state left
by the commits of cycle c-2 and from the lines as the bench drove them in
cycle c-3. It is withheld when cycle c-1 held an entry or an IRQ page write
by the core, and STATUS.IE is taken as left by cycle c-1. An entry must be
of a source that can win that offer, under IE, and not withheld. A bundle
that commits or faults while a source is surely offered under IE is an
error, unless it makes a control-register access, because the ISA lets the
interrupt wait for a hold in EX2 and for a synchronizing refetch. A cycle
without a bundle is not judged, because the trace does not tell a hold or a
stall from an empty EX2. A model in WFI that goes on waiting under such an
offer is an error. An armed DMA or host doorbell event, and the two cycles
after it is disarmed, leave its source possibly pending. While the host
writes the IRQ page, and for 3 cycles after, only the window check applies.

A source that stays eligible under IE must be entered within 8 counted
cycles (``IRQ_TAKE_BOUND``). A cycle counts when it commits or traps a
bundle. A hold in EX2, a DTCM refusal, a refetch or a halt shows as a cycle
without a bundle, so holds lengthen the bound by their own length. While the
model waits in WFI every cycle counts. A WFI with IE clear must let its next
bundle commit within 16 cycles of a source becoming eligible
(``WFI_WAKE_BOUND``), and must not wake without one.

1.3 Random programs
-------------------

The generator writes legal bundles of one to five syllables over all five
slots in a random syllable order. Source registers are drawn half of the time
from the last eight destinations, which gives dependency chains at distances of
one to eight bundles. Pointer registers move only by bounded post-increments
and are reloaded before their drift budget runs out, so every access stays in
the 32 KiB data area that the bench initializes. The program also holds forward
branches, hardware loops with nested and shared ends, element-mode tails,
TRAP syllables, faulting accesses, about 3 percent illegal bundles, and the
QPP work and VEXTR in V0 of section 3.11, which may lie in branch shadows and
loop bodies. A trap handler steps the saved pc over the faulting bundle. The
model self-test runs 40 generated programs and requires in each that every
planned trap is taken, and no other trap but the QPP faults and TRAPs that the
generator placed in branch shadows.

With the interrupt option (test ``random_irq``) the prologue installs the
shared interrupt handler, writes a random action word for every source
(clear its pending bit, mask it, set IE for nesting, delay loop), random
priorities and a random enable set, and about 3 percent of the bundles
enable that set again. The handler saves r28 to r31, EPC, STATUS and CAUSE on
a stack at r0, which no generated syllable writes. A push claims its word
before writing it and a pop reads its word before releasing it, so an entry
at any bundle of the handler stacks above every saved word. While the program
runs, the bench raises random lines for 1 to 300 cycles, writes the doorbell
and starts DMA transfers that complete or are aborted, with their events armed
as described in section 1.2.

With the MPU option (test ``random_mpu``) the prologue enables the MPU. Region 0
lets the supervisor execute the ITCM, regions 1 to 3 split the DTCM at two
random granules and grant reads and writes, region 4 overlaps them with read
permission only, and region 5 is left disabled. Every access of the program is
granted except the QPP accesses whose window lies across a region end, so the
option puts the MPU on the path of every fetch and access and adds only the
planned MPU window faults of section 3.11.

1.4 Host load
-------------

The load tests run a host writer and a host reader beside the program. Each
issues bursts of 16 words back to back with no backpressure, into eight
chunks of 64 bytes at ``0x9000`` (INCR) or into eight words of bank 0 (FIXED).
A read targets one of the two chunks written last, whose write response has
arrived, and each beat is compared with the written data. The watch takes the
longest wait of each requester from the arbiter monitor, from the RESUME until
the core halts.

1.5 Arbiter monitor
-------------------

``cas_tb_arbmon`` is placed in the design harness and reads ``req``,
``bank_sel``, ``row``, ``rd``, ``be``, ``wdata`` and ``gnt`` of the LS0, LS1,
DMA and host ports of the DTCM unit. A request is new in a cycle where its port
asserts ``req`` and did not wait in the cycle before. Its wait is the number of
cycles from that cycle to its grant, so a request granted at once waits 0
cycles, and a request still waiting counts toward the longest wait as well.
A granted bank costs one bank cycle, or two where its byte enables cover part
of a 32-bit half (a read-modify-write).

The rules the monitor asserts are listed below. The load-store rules are
suspended while the core reset is asserted, because that reset clears EX3.

===============================================================  =============
Rule                                                             Ports
===============================================================  =============
``gnt`` only with ``req``                                        All
``req`` held until ``gnt``                                       All
``bank_sel`` and the selected banks' fields held while waiting   All
At least one bank a request                                      All
One requester a bank a cycle                                     All
No grant of a bank in the second cycle of a read-modify-write    All
One bank, and every byte enable set for a write                  DMA
A new request only in the cycle after a bundle entered EX3       LS0, LS1
===============================================================  =============

Beside the ports the monitor reads two internal signals. The EX3 load of the
LSU (``ex3_load``) serves the last rule, which confirms that an LS request
waits from the cycle its bundle enters EX3. The channel of the DMA request
stage (``s2_chan_q`` in ``cas_dma_tcm``) is read because the DTCM interface
does not carry it. A test may give each channel DTCM ranges of its own, and the
monitor then assigns every DMA bank cycle to the channel that owns its address
and counts the grants where the probed channel differs.

While a test asks for it, the monitor also logs every granted LS request bank
by bank, with its address, ``rd``, ``be``, ``wdata`` and wait. Each entry
carries the number of EX3 entries counted before the request was first
presented. Both slots of a bundle present their requests in the cycle after
the bundle enters EX3, so this number tells the requests of one bundle from
those of the next.

1.6 Bound checkers
------------------

The checker modules of ``rtl/chk`` hold the concurrent assertions of each
unit. They are compiled into every top-level bench and into the turbo kernel
bench, as they are into the unit benches, and bound into the design. A failed
assertion prints an ``%Error`` line and stops the simulation, which fails the
test. They are left out of ``dv/gate/top.f``, because a synthesized netlist
has none of the nets they read.

Every test starts from random register values. The core reset is a register
that follows the block reset and can start deasserted. Each checker
therefore keeps its assertions off while its unit's reset is asserted
and until it has seen that reset once. The checkers and the resets they wait
for are listed below.

=====================  ================================  ==========================================
Checker                Bound in                          Reset
=====================  ================================  ==========================================
``cas_fetch_chk``      ``cas_fetch``                     Block reset for the ITCM host port, core
                                                         reset for the rest
``cas_decode_chk``     ``cas_pipe``                      Core reset
``cas_vector_chk``     ``cas_core``                      Core reset, which clears the issue stage
                                                         of the slots
``cas_lsu_chk``        ``cas_lsu``                       Core reset
``cas_mpu_chk``        ``cas_mpu``                       Block reset, and the core reset as well
                                                         for the fault state
``cas_irq_chk``        ``cas_mpu``                       Block or core reset
``cas_dtcm_chk``       ``cas_dtcm``                      Block reset. A waiting LS0 or LS1
                                                         request may end at a core reset
``cas_dma_chk``        ``cas_dma``                       Block reset
``cas_dma_fair_chk``   ``cas_dma_fair``, every weighted  Block reset
                       pick of the DMA
``cas_dma_ahb_chk``    ``cas_dma_ahb``, build N          Block reset
``cas_sys_chk``        ``cas_sys``                       Block reset
``cas_common_chk``     ``cas_ram_sp``, ``cas_ram_1r1w``  None
=====================  ================================  ==========================================

``cas_dma_fair_chk`` checks that each weighted pick of the DMA picks at most
one requesting channel, always one when any requests, and none behind
another requesting channel of the same rank (a channel that goes first, or
one whose virtual time is less), and that the virtual times stay less than
half their range apart, so their order never wraps.

The checks of the reset values themselves (the host port's ready signals and
the DTCM grants during reset) start at the second edge of the first reset.
The vector slots have no reset, so their checkers are bound in ``cas_core``;
the vector unit bench binds them to its own first cycle instead. The RAM
wrappers have no reset either, and their address check cannot fail at the
power-of-two depths the design uses.

1.6.1 QPP and VEXTR checks
~~~~~~~~~~~~~~~~~~~~~~~~~~

The QPP checks of ``cas_lsu_chk`` judge each VLDQ, VSTQ and readback in EX2
against the committed copy of the engine that its ``q`` field names. While a
syllable is in EX2 every older bundle has committed, and bundle rule 8 keeps
the other load-store syllable of its bundle off that engine, so the committed
copy holds the state that the syllable must use. The lane mask is the one the
LSU registered for EX2. A request in the table is a VLDQ or VSTQ with an
enabled lane that asks for the DTCM or commits. The expected window end, lane
addresses, banks, rows, byte enables and readback values are formed in the
checker from the rules of the Instruction Set, section 5.5.

The assertions are listed below with the cover properties that show their
antecedents reached.

==============================  ==========================================  ==========================
Assertion                       Rule                                        Cover
==============================  ==========================================  ==========================
``a_qpp_window_range``          The MPU lookup of a request is valid and    ``c_qpp_window_range``
                                in the window form, from BASE to
                                BASE + 8K - 7 formed in 33 bits
``a_window_form``               A valid lookup of a load-store slot is in   ``c_window_form_ordinary``,
                                the window form exactly when the slot       ``c_qpp_window_range``
                                holds VLDQ or VSTQ
``a_qpp_no_lane_quiet``         A VLDQ or VSTQ with no enabled lane makes   ``c_qpp_no_lane``
                                no DTCM request and no lookup, and raises
                                no fault
``a_qpp_lane_places``           A request selects exactly the banks of its  ``c_qpp_window_range``
                                enabled lanes, each at the row of the
                                lane's own address BASE + 8 P[j], and
                                every such address lies in the DTCM
``a_qpp_byte_enables``          A VSTQ enables the two bytes of each        ``c_qpp_scatter``
                                enabled lane's halfword on that lane's
                                bank and no other byte. A VLDQ enables
                                none
``a_qpp_readback_value``        A readback writes back, to the register of  ``c_qpp_readback_pair``,
                                its ``rd`` or ``vt`` field, BASE and the    ``c_qpp_readback_vector``
                                E and K word as a scalar pair (QGETB) or
                                the zero-extended P or H lanes as a vector
                                (QGETP, QGETH), as the committed copy held
                                them at its commit
``a_qpp_readback_none_lost``    A committed readback stays in EX3, the      ``c_qpp_readback_pair``,
                                skid register or EX4 until it is written    ``c_qpp_readback_vector``
                                back
``a_extr_reads_pred``           VEXTR in V0 reads the predicate named by    ``c_extr_lane_on``,
                                its ``pred`` field                          ``c_extr_lane_off``
``a_extr_lane_off``             A committed VEXTR in V0 whose lane          ``c_extr_lane_off``
                                ``f4[2:0]`` is disabled writes no scalar
``a_extr_lane_on``              A committed VEXTR in V0 whose lane is       ``c_extr_lane_on``
                                enabled writes the scalar named by its
                                ``vd`` field
==============================  ==========================================  ==========================

The last three are in ``cas_decode_chk``. The mask bit of the selected lane
is the predicate operand ANDed with the tail mask of the bundle, taken as the
syllable leaves EX1 and judged at commit. A readback's expected value is
taken at its commit and compared at its write-back, with up to four readbacks
outstanding in each slot. The older QPP assertions remain: no committed
bundle holds two QPP accesses, the banks of a QPP request are as many as its
enabled lanes, and the working copies equal the committed copies whenever no
QPP syllable is in EX1 or EX2 and no flush is asserted.

Each new assertion was made to fail by a deliberate test bug, a one-line
change in a copy of ``rtl/`` outside the repository, built and run with
``dv/run_tests.py --root`` on the copy. These are test bugs, never an option
of the design. Each bug, the test it was run with and the assertion that
stopped that test are listed below.

==============================  ==========================================  =====================
Assertion                       Deliberate test bug in the copy             Test
==============================  ==========================================  =====================
``a_qpp_window_range``          The window end is formed as BASE + 8K - 15  ``lsu_random_m``
``a_qpp_window_range``          The LS0 lookup is not valid for VLDQ and    ``lsu_random_m``
                                VSTQ
``a_window_form``               The LS1 window form follows the vector      ``lsu_random_m``
                                kind, so VLD asks for it
``a_qpp_no_lane_quiet``         An access with no enabled lane stays        ``lsu_random_m``
                                active
``a_qpp_lane_places``           The row of every lane is taken from BASE    ``lsu_random_m``
``a_qpp_byte_enables``          The halfword offset is taken from BASE[2]   ``lsu_random_m``
                                alone
``a_qpp_byte_enables``          The bank of every lane is P[j] mod 8,       ``lsu_random_m``
                                without BASE
``a_qpp_readback_value``        QGETH returns the advanced H of the last    ``lsu_random_m``
                                access through EX1
``a_qpp_readback_none_lost``    A readback makes no EX3 entry               ``lsu_random_m``
``a_extr_lane_off``             The lane bit of VEXTR in V0 is taken from   ``decode_qpp_random``
                                the tail mask alone
``a_extr_lane_on``              Lane 7 of VEXTR in V0 is taken as           ``decode_qpp_random``
                                disabled
``a_extr_reads_pred``           VEXTR in V0 is decoded without its          ``decode_qpp_random``
                                predicate read
==============================  ==========================================  =====================

With the bank of every lane taken from P[j] alone, ``a_qpp_byte_enables``
stopped the test first, on a scatter. Its message shows enables on banks other
than those of the lanes, which ``a_qpp_lane_places`` judges too, but the
simulation stops at the first failure. The row bug was added to make
``a_qpp_lane_places`` fail alone.

On the unchanged RTL, ``make test`` with ``TESTS`` naming the tests below
passed 47 tests, and ``turbo_decode_k40`` failed on its known cycle count
(section 3.12.2) with no assertion failing. Every cover of the table was reached
in that run.

* Every directed and random test of section 3.11 in both builds, with
  ``top_qpp_scatter_traffic`` and ``top_n_qpp_scatter_traffic``
* ``turbo_decode_k40``, ``top_dma_load`` and ``top_n_dma_load``
* ``lsu_random_m``, ``lsu_random_m_s2``, ``lsu_random_n``,
  ``lsu_trap_domain`` and ``lsu_n_trap_domain``, whose programs all hold the
  QPP phase of the LSU bench
* ``decode_qpp``, ``decode_n_qpp``, ``decode_qpp_random``,
  ``decode_n_qpp_random``, ``decode_qpp_debug`` and ``decode_qpp_mbz``

2 Running
=========

A test of the top-level bench is selected with ``+test=NAME`` and ``+seed=N``,
and ``+verbose`` prints every bundle as the model commits it. The unit benches
read their own plusargs. The test list ``dv/tests.list`` gives every test
that ``make test`` runs, one a line, with its bench, seed and plusargs. The
tests of each bench are described in section 3.

The bench ``tb/n`` is the same bench compiled with ``CAS_TB_BUILD_N`` against
``cas_top_n``. Its model refuses the turbo opcodes, so the turbo test there
checks that VACSF, VACSB and VEXT raise ILLEGAL, and the AHB5 master is tied to
a slave that is always ready and checked to stay idle. The benches
``decode_n``, ``lsu/n``, ``sys/n`` and ``dma/n`` compile their unit benches for
build N in the same way.

``make test`` builds each bench once, with line and user coverage, and runs
the model checks and every test of the list on ``JOBS`` slots. The tests of a
bench start as soon as it is built. The instrumentation leaves the assertions
enabled, and an assertion made to fail in a copy of the DTCM checker fails
``dtcm_random`` at the same time in the instrumented build as in a plain one.
The fast path of every model is compiled at ``-O1``, and the DMA benches are
compiled without optimization (Cascais-DSP test benches, section 9).

Jobs start longest first by the CPU seconds in ``dv/test_times.tsv``. A build
ranks by its own time plus that of its longest test, so the top-level benches
start first, and the C++ units of a build are compiled on every slot that no
other job holds. A job that the file does not list ranks with the longest, and
among builds of equal rank the bench with the most tests starts first. ``make
test-times`` writes the times of the last run of ``make test`` into the file,
keeps the entries of jobs that did not run, and should be run after tests are
added or lengthened.

The run is recorded in ``test/run.json`` in the build folder, with a hash of
``rtl/``, ``dv/`` and ``include/`` (the times file excepted) and of the
simulator options. The record gives the wall and CPU seconds of every build,
test and check, its start and end within the run, and how many C++ units each
build compiled and how many it took from the compiler cache. The runner prints
the CPU seconds of each kind of job, and the job that ended last. ``make
coverage`` reports on the coverage data of that run, and ``make mutants-ci``
takes it as the run of each row's test on the unchanged design, as long as the
hash still matches. Otherwise each runs the tests itself. ``make test`` fails
on a failed test or model check, and ``make coverage`` on its pass rule
(section 8.2) only.

``dv/known_failures.txt`` lists the tests that miss a target, each with a
pattern between slashes and the reason. Such a test is labelled KNOWN, and
does not fail ``make test``, only when it ran to its ``TEST FAILED`` line and
every error line of its log matches its pattern, which names the listed miss
and nothing else. A listed test that fails any other check, stops on an
assertion or the cycle watchdog, times out or does not build is labelled
FAIL, and one that passes is labelled FIXED and fails the run too, until the
list is mended.

In CI, ``make lint``, ``make elab`` and ``make formal`` run one after another
beside ``make test``, and ``make coverage`` runs beside ``make mutants-ci``,
because neither of a pair takes anything from the other. Each target keeps its
own log and verdict, and the summary gives the wall and CPU seconds of each.

3 Tests
=======

3.1 Top-level bench
-------------------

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
                        committing its bundle, a misaligned access at every offset of
                        sizes 2, 4, 8 and 16, a double fault with the fault pins and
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
loop_same_start         A LOOPI at one START with a body of one bundle and then of two, for
                        4, 16 and 100 trips, each program run after the other without a
                        reset, so that the first bundle of the two-bundle body falls through
                        to the END of the nest buffered before it. CYCLE read before the
                        setup and after the loop must differ by the bundles committed
loop_sweep              LOOPI loops with trip counts 0, 1, 2, 3, 4, 8, 9 and 300 and bodies
                        of 1, 2, 3, 4, 7, 8, 9, 31, 63 and 64 bundles, alone and as the inner
                        loop of a two-trip outer loop that ends on the same bundle or one
                        bundle later, in plain mode and in element mode with 8 elements a
                        trip (up to 1,016) or with a masked last trip of 5 lanes (7 lanes at
                        the largest count, 1,023). LOOPR loops with trip counts 0 to 5, 8
                        and 9 and bodies of 1 to 5, 7, 8 and 31 bundles, whose count is
                        written by a MOVI 0, 2, 3 or 6 bundles or by a load 4 or 5 bundles
                        ahead of the setup. Each nest runs twice in a row. The cycles from the setup commit to the commit of the first
                        bundle after the loop must equal the bundles committed in between,
                        counted from the shape, plus the cost allowed in section 6
                        (results in section 7.3). The two first-pass costs of one cycle
                        that the ISA specification lists for a count of 0 are allowed
loop_sweep_strict       The same programs, with those two costs held to zero as the
                        loop overhead target requires
lbuf_tags               One loop in its own MPU granules run by the supervisor, by user
                        domain 1 and by user domain 2, which may not execute the body and
                        must take FETCH_FAULT at the loop start. A second loop run by user
                        domain 1 and then by the supervisor in domain 1, which may not
                        execute its body. While the core waits, the host patches a body
                        bundle and the bundle after the loop of the first loop and of a
                        third loop that the supervisor calls and leaves with a jump, and
                        the next run of each with matching tags must execute the new code
reset_first_access      A read and a write in the first cycle after a block reset, a read in
                        the first cycle after a core reset, ready outputs low during reset
reset_block_traffic     Block reset during host read bursts and a random program, then a
                        new program, both with no QPP work
reset_core_traffic      Core reset during a loop of loads and MACs, register state after the
                        reset, then the program again
reset_core_stores       Four core resets, each at a random cycle of a 200-trip loop whose one
                        bundle stores to one bank from LS0 and LS1, so that LS1 waits in
                        every bundle. Each array must hold a prefix of its stores followed by
                        its old words, the two prefixes within one word, and no checker may
                        fail on the dropped request
host_reread             Host bursts that write, read and read again 64 words of the DTCM and
                        of the ITCM
debug_control           HALT in a running loop with DBG_STATUS and a register compare, six
                        STEPs of exactly one bundle each, a breakpoint on a loop body bundle
                        hit four times with DBG_PC and two bundles between hits, STICKY
                        written and read back through the debug port, CYCLE read while
                        halted and after six STEPs, then RESUME to the end
debug_edges             With the core halted, vector words, scalars and predicates written
                        by a ``DBG_REG_DATA`` write on the edge after the ``DBG_REG_SEL``
                        response, alternating between two vector registers. Each register
                        then read by a ``DBG_REG_DATA`` read issued on the edge after the
                        select response, checked against the model, with a read latency
                        one cycle above that of ``DBG_STATUS``, and again with the read
                        issued before the select response, which may return either
                        selection. STEP and RESUME from a HALT that landed on a
                        breakpoint address and from ``DBG_PC`` written to it: STEP runs
                        that bundle alone and halts with cause STEP, RESUME runs one loop
                        trip back to the breakpoint, and the register that bundle writes
                        is checked after each
host_bursts             Write bursts of the FIXED, INCR and WRAP types at sizes 1, 2 and 4
                        with unaligned starts and random strobes into both TCMs, checked
                        against beat addresses and byte lanes computed in the bench,
                        narrow and wrapping ITCM reads, SLVERR for an illegal length, a
                        three-beat WRAP, an 8-byte size, a read-only register, an unmapped
                        offset and a partial register write, DECERR for unmapped addresses,
                        and a write with no strobe that changes nothing
host_traffic            Host write and read bursts on their own DTCM area, each checked,
                        while a random program of 600 bundles with no QPP work runs
                        beside them
random, random_long     Generated programs of 400 and 3,000 bundles, then the debug words
                        of both QPP engines
dtcm_load               Both slots stream VLD and VST through four overlapping circular
                        buffers with random even steps, on two or three banks each, for
                        12,068 bundles under the host load of section 1.4 (INCR). The
                        longest wait of every requester, counted by the arbiter monitor,
                        must be at most 8 cycles over at
                        least 10,000 cycles, LS0, LS1 and the host must each have waited,
                        and no trap may be taken
dtcm_refusal            Loads and stores of every width on bank 0 in both slots of every
                        bundle, with values that feed later stores, for 2,000 bundles while
                        the host loads bank 0 with FIXED bursts, with the same wait checks
ls_overlap              LS0 and LS1 on one word in 9 of the 11 bundles of a 400-turn loop,
                        under the host load (INCR). The pairs are a load beside a store, a
                        store beside a later load, two stores of one word, partial overlaps
                        of SW, SH, SB and SD, overlapping VSTs and a VST with no lane
                        enabled. The wait checks are those above, except that LS1 need not
                        wait
regbus_starve           A user-mode loop whose one-bundle body reads ``LOOP0_COUNT`` while
                        the host writes ``DBG_CTRL.HALT`` three times. The write response
                        must come at most 4 cycles later than the same write with the core
                        halted, the core must halt within 32 cycles of the response, and
                        the state is compared after each halt and at the end
mpu_sync                MPU_CONFLICT with a store in LS1, a store in LS0 and a VLD, an MPU
                        shrink beside a VST with no lane enabled followed at once by a
                        denied load, VLD and VST crossing into a denied granule at every
                        2-byte offset, tail stores of 1 to 7 lanes ending at the region
                        limit by loop mask and by predicate and one lane too wide,
                        ``TRAP_TVEC`` written with a TRAP and with a misaligned load in the
                        next bundle, a code-region shrink that denies the very next bundle
host_mpu                Host bursts under host domains 2 and 1 across read-only, writable
                        and unmapped granules, beat responses, read data and memory after
                        refused beats, ITCM beats refused, control registers not checked, a
                        strobed beat on each side of a region end, MPU lock against host
                        writes to ``MPU_CTRL``, regions and ``SYS_HOST_DOMAIN``, a core
                        program that writes a region under the lock, and the lock cleared by
                        a block reset
host_narrow             Byte and halfword write bursts of every type into the DTCM with full
                        and random strobes, 36 reads of sizes 1, 2 and 4 of every type each
                        read twice, and the whole area read twice as words
random_mpu              Generated programs of 400 bundles with the MPU option of section 1.3
irq_sources             Each of the 16 lines, DMA completion and DMA error (by ABORT) of every
                        channel through real transfers, a doorbell written by the host, and
                        the ECC source, raised by a corrected host read of a word stored
                        with one bit flipped by the injection, each entered exactly once.
                        The ECC handler masks its source, and the host then clears
                        ECC_STATUS. The model takes the ECC level from the bench, armed
                        while the read is out
irq_priority            Six sources pending while IE is clear, among them a doorbell written
                        by the core, a source at priority 0 and a disabled one, entered in
                        the order of the bench's own table (priority, then lower number)
irq_nesting             Lines at priorities 3, 6 and 9 preempting to depth 3 with IE set in
                        their handlers, then a line at priority 6 that must wait for the
                        handler of equal priority to return, depths and levels at entry
irq_lines               A line that rises and falls while a higher handler runs with IE
                        clear is never entered, a line held high is entered again after each
                        of three returns, eight one-cycle pulses
irq_tail_itcm           Element loop of count 13 with an 80-bundle body, the line raised
                        when the model enters the masked tail iteration, run with and
                        without the interrupt. The entry must fall in the tail iteration,
                        and both final states must agree outside the trap registers
irq_tail_buffer         The same with a 24-bundle body and count 51, so the body runs
                        six times before the tail
irq_refusal             30 line entries while both slots load and store on bank 0 and the
                        host and DMA channel 0 write it. At least one entry must come within
                        8 cycles of a waiting load-store request (``wait_cycles``)
irq_hold                30 line entries while a control-register write waits in EX2 behind
                        bank-0 stores under host load. At least one entry must replace the
                        control write
irq_tvec                ``TRAP_TVEC`` written in the bundle before the STATUS write that
                        lets a pending line in, which must use the new vector, then a
                        priority write and a TVEC write in consecutive bundles
irq_fault               A line enabled 0 to 4 bundles before a misaligned load, a load
                        fault or an illegal bundle, 15 times. At least one entry must
                        replace the faulting bundle, and the fault must follow the return.
                        Then a RETT after ``TRAP_CAUSE.INTERRUPT`` is written, with an
                        empty stack, which must raise NEST_FAULT
irq_wfi                 WFI woken with IE set (entry, EPC after the WFI) and with IE clear
                        (no entry, execution goes on), no bundle during either wait, and a
                        WFI with a source already eligible
irq_wfi_debug           Debug halt during a WFI (DBG_STATUS, DBG_PC after the WFI) and a
                        single step of a WFI bundle
irq_core_reset          Core reset at depth 3 with a latched doorbell: SLVERR from the TRAP
                        and IRQ pages during the reset, a doorbell lost in it, every IRQ
                        register at reset with the line still high shown pending, then a
                        new program entered from level 0 at priority 1
irq_latency             Six entries from a hold-free loop, each timed from the sampling edge
                        of the line to the handler's first bundle in EX2, target 8 cycles
irq_user                Two lines and two host doorbells entered from user mode in domain
                        5. The handler's load of ``TRAP_STATUS`` is matched against the
                        model (PPRIV 0, PDOMAIN 5, supervisor), and a control-register load
                        after the returns must trap with PRIVILEGED
irq_host_page           Host access to the IRQ page with the core halted: reset values,
                        field masks of ``IRQ_ENABLE`` and ``IRQ_PRIO``, W1C of latched
                        bits from a doorbell and real DMA events, EXT bits not cleared,
                        SLVERR for ``IRQ_LEVEL``, ``IRQ_ACTIVE`` and unmapped offsets.
                        Under ``MPU_CTRL.LOCK`` every write is refused and changes nothing
                        while reads and ``SYS_DOORBELL_C`` still work. TRAP and IRQ
                        accesses get SLVERR during a core reset
irq_clear_race          80 W1C writes of a DMA_DONE bit at varied offsets from the start of
                        a short descriptor, judged by channel STATUS reads on each side of
                        the write
irq_step                Six single steps with a line eligible and IE set, one bundle and
                        no entry each, then the entry at the first bundle after the resume
irq_mpu_hold            40 line entries while a loop rewrites an MPU region limit that
                        DMA traffic from slow memory holds in EX2. The handler and the
                        next bundle read the region back, and the region is compared at
                        the end
irq_latency_internal    Eight doorbells written by the core, each timed from the commit of
                        the store to the handler's first bundle in EX2, target 7 cycles
random_irq              Generated programs of 400 bundles with the interrupt option of
                        section 1.3
dma_load                All four channels on descriptors that name themselves as the next,
                        channels 0 and 2 filling the DTCM and 1 and 3 draining it, beside
                        both slots, with gathers and scatters in each, and the host load.
                        The waits, channel shares and gather and scatter requests of
                        section 7.1 are judged over a window of 10,000 cycles
dma_store_order         Under FIXED host bursts on bank 0 the core overwrites word 0 of a
                        descriptor beside a bank-0 store of the other slot and starts the
                        channel in the next bundle, which must fetch the new word
dma_mpu_reprogram       Channel 0 in domain 1 fills 4 KiB from slow system memory while the
                        core cuts its region to the first 256 bytes after 1 to 150 bundles.
                        STATUS must show an MPU error at a word of the removed part, every
                        word below ``DMA_ERR_ADDR`` must hold the copy and every word from it
                        up its marker
dma_done_irq            Each channel runs a chain of three descriptors with IRQ bits set on
                        none, the first, the last or all of them. STATUS, ``DMA_CUR_DESC``,
                        ``SYS_HIRQ_STATUS`` and ``host_irq`` are checked after each chain and
                        after the clear
arb_skewed              ``dma_load`` with ``SYS_ARB_WEIGHT`` set to 15, 15, 1 and 1 (LS0,
                        LS1, DMA, host)
dma_share_skewed        The load stream of ``dma_load`` with single host words at random
                        addresses, and four self-linked descriptors of 64 rows of 256 bytes
                        (8 rows with ``+skew_rows=8``), channels 0 and 2 draining the DTCM
                        and 1 and 3 filling it, with the stride 0 on the DTCM side. The
                        weights 15, 1, 1, 1, then 1, 1, 15, 1, 1, 15, 1, 1 and 1, 1, 1, 15,
                        written by the host between two of its words, are each judged over
                        their own window as in section 7.1, every channel's share, then the
                        waits, and the rows each channel wrote whole
qpp_scatter_traffic     60 trips of a scatter through Q0 (stride 8, a new mask each trip)
                        followed by a halfword store into the word of lane 0 and a load of
                        the word of lane 3, then a gather and a scatter through Q1 and a VST
                        over the halfwords of lanes 6 and 7, while the DMA and INCR host
                        bursts use every bank (section 7.1)
======================  =====================================================================

3.2 Turbo kernel bench
----------------------

The kernel bench ``tb/kernels`` runs the turbo half-iteration kernel
(``+kernel=turbo``) over a frame of 1,024 bits on the top level of build M,
with the commit trace judged by the scoreboard of section 1.2. The DTCM image
and the words expected after the half-iteration are read from case files of
the fixed-point model. A test fails on an unparsed line
of a case file, on a result word that differs, on more than 2.5 cycles a bit
from RESUME to the halt at the end bundle, or on the final state compare.

The cases are listed below.

======================  =====================================================================
Case                    DTCM image
======================  =====================================================================
nominal                 Nominal case, decoder 2
saturated               Saturated case, decoder 1
======================  =====================================================================

3.3 Decode bench
----------------

The bench ``decode`` drives ``cas_decode`` of build M, and ``decode_n`` that of
build N, with generated programs from a stand-in of fetch. The load-store and
trap units are bench models. Every traced bundle is stepped on the ISA
reference model, a LOOPR count forwarded to fetch must match the model
register, and each test except ``double`` and ``nest`` ends at a breakpoint
with a compare of the scalar and vector registers, STICKY and the debug pc. The
plusargs ``+hold``, ``+stall`` and ``+sync`` give the percentage of cycles with
a load-store hold, a stall or a loop sync, ``+mispredict`` the percentage of
fetched bundles with a wrong next pc, and ``+units`` the program length (60
units by default).

The tests are listed below.

======================  =====================================================================
Test                    Checks
======================  =====================================================================
decode_scalar           Scalar syllables only, with no memory, vector, branch, loop or fault
                        units and 30 percent multiplies
decode_random           Programs of branch, loop, fault and plain units under load-store
                        holds and stalls
decode_random_long      The same with 600 units, more stalls and mispredictions in 10 percent
                        of bundles
decode_branch           Branch units in 40 percent of units, with mispredictions in 15
                        percent of bundles
decode_loop             Loop units in 40 percent of units, and at least one LOOPR count must
                        be forwarded
decode_fault            Faulting units in 30 percent of units, each preceded by the address
                        at which the handler resumes
decode_user             The same, started in user mode, with RETT and control-register stores
                        among the faults
decode_double           Faults with STATUS.IE clear from reset. The first fault must stop the
                        core with no later bundle and no halt, and a RESUME must not restart
                        it
decode_debug            Up to six rounds of a debug halt at the model pc, register writes
                        through the debug port, one to three single steps of exactly one
                        bundle each and a resume
decode_sync             Random programs with a loop sync in 3 percent of cycles
decode_n_fault          Faulting units in build N, where the turbo and VEXT opcodes are
                        illegal
decode_mbz              A set must-be-zero field in every fault unit, over every syllable
                        format in turn
decode_irq              Interrupt offers of a random source (raised in 2 and dropped in 10
                        percent of cycles) with a handler that returns to the replaced
                        bundle. Each entry must be of the offered source with IE set, and at
                        least one must be taken
decode_wfi              WFI, alone or beside a vector add, in 10 percent of units. No bundle
                        may retire during a wait, a wait may end only on an offer or a halt,
                        and at least one wait and one entry must occur
decode_wfi_no_ie        The same with IE clear from reset, so that each WFI wakes without an
                        entry
decode_nest             TRAP syllables in 10 percent of units, with the trap-unit model
                        setting ``TRAP_CAUSE.INTERRUPT`` on every trap. The handler RETT with
                        an empty stack must raise NEST_FAULT, which stops the core as a
                        double fault
decode_n_irq            The interrupt test in build N with mispredictions in 10 percent of
                        bundles
decode_debug_irq        The debug rounds of ``decode_debug`` with the interrupt offers of
                        ``decode_irq``
======================  =====================================================================

3.4 DMA bench
-------------

The bench ``dma`` runs ``cas_dma`` with its DTCM and the AXI4 bridge, and
``dma/n`` with the AHB5 bridge, against a system memory model with random
latency and ready rate, error address windows, a mode that never accepts a
burst and, in build M, a mode that takes every address and write beat and
answers nothing. A stand-in of the MPU can stage a region change, which holds
the register bus in drain while it waits. In build M the bench fails any
change that takes effect while the slave holds a burst it accepted and has
not finished (its last read beat or its write response). Expected memory contents come from a
reference copy to which each chain is applied, and every channel must end with
the expected done or error pulse, cause and address.

The tests are listed below. The ``dma/n`` tests run the same scenarios in build N.

======================  =====================================================================
Test                    Checks
======================  =====================================================================
dma_chain               One descriptor moves S into D and the next D into T, so T must equal
                        S with one done pulse, then two-dimensional blocks with system rows
                        off the 64-byte grid
dma_random              Three rounds of chains of 2 to 4 random descriptors on every channel
                        at once, with random latency, ready rate, weights and domains
dma_random_b            The same with another seed
dma_abort               ABORT in mid-transfer of a read and of a write channel (in build M
                        with the write requests held back), one error pulse each, then a new
                        chain
dma_bus_err             Read and write error responses at chosen addresses, each stopping its
                        channel, while another channel finishes
dma_malformed           Descriptor pointer, format and range errors, a third row that leaves
                        the DTCM after two good rows, then a new chain on the channel
dma_mpu                 MPU changes that deny DTCM writes, DTCM reads, system writes and
                        system reads of a channel in flight, with a good channel beside each,
                        and the channel domain locked against the host but not the core
dma_share               Shares of DMA bank cycles under load-store traffic with all channels
                        to the DTCM, to system memory, at long latency and in mixed
                        directions, each within 10 percent of its weight over the weight sum
dma_outstanding         At 60 to 80 cycles of latency the reads and the writes outstanding
                        must each peak at exactly 8
dma_reset               Block reset in mid-traffic, a STATUS read of 0 in the first cycle
                        after it, then new random chains on every channel
dma_drain               Random drain pulses during two rounds of ``dma_random``. Pending must
                        not rise in the cycle after drain while nothing was pending, and
                        drain must have been seen with nothing pending
dma_bus_err_cancel      Read and write bursts that fail on their first, a middle or their
                        last transfer. DTCM words of the failed read burst and after it keep
                        their old data, no transfer of a failed burst may follow its error on
                        the AHB5 bus, and a chain then runs normally
dma_stuck_abort         A read and then a write channel against a system slave that never
                        accepts. The ABORT and a staged MPU change must wait with the channel
                        busy and pending high until the slave answers, then the abort ends
                        with its data dropped and a new chain runs
dma_stuck_reset         A block reset while a stuck slave holds both channels and an MPU
                        change waits. STATUS reads 0 with pending low in the first cycle
                        after the reset, the MPU change completes, and a chain then runs
dma_held                A read channel and then a write channel of eight bursts against a
                        slave that takes every address and answers nothing (build M) or
                        holds the first transfer (build N). The slave must hold all eight
                        bursts and pending must stay high. A second channel started 300
                        cycles later must make at least 12 MPU lookups (its descriptor and a
                        staging block) in 300 cycles, and once an MPU change is staged none
                        in 500 cycles, while the change waits. Once the slave answers, the
                        change takes effect and both channels finish with their data
dma_range_rows          RANGE errors on a later row: a system row that passes 0xFFFF_FFFF, one
                        that starts in the block window (negative stride), a read row that
                        wraps to 0, and DTCM rows that leave the DTCM in both directions.
                        Every row before the bad one must be moved, then the channel stops
                        with cause RANGE at the bad row's address
dma_share_change        Four busy channels, two each way, at weights 1, 9, 4 and 14, then 5,
                        14, 13 and 1 written while all are busy. Over the 10,000 cycles after
                        the writes each share of DMA bank cycles must be within 10 percent
                        of its new weight over the new weight sum
dma_stream_latency      Four channels at weight 1 stream from system memory into the DTCM,
                        each with a descriptor whose NEXT points to itself, from a slave that
                        sends the first beat of a burst 100, 110, 150 or 200 cycles after it
                        takes the address and the other beats back to back. Over 10,000
                        cycles after 2,000 of warm-up, at least 10,000 x 64 / (L + 32) words
                        must move (build M: eight blocks of 8 words, each held for the
                        latency L, its beats, its drain and its check), and a read must be
                        in flight in every cycle; build N, one burst at a time with a first
                        transfer of L wait states, must move 10,000 x 8 / (L + 24)
dma_share_skewed        Four busy channels under load-store traffic, with channels 0 and 2
                        moving data to system memory and 1 and 3 into the DTCM, at weights
                        15, 1, 1, 1, then 1, 1, 15, 1, 15, 1, 3, 1 and 2, 10, 15, 5, then all
                        four to system memory at 15, 1, 1, 1, and channels 1 and 3 to system
                        memory at 1, 15, 1, 1 with a latency of 40 to 44 cycles. Each share
                        of DMA bank cycles over 10,000 cycles must be within 10 percent of
                        its weight over the weight sum
======================  =====================================================================

3.5 Interrupt controller bench
------------------------------

The bench ``irq`` drives ``cas_mpu``, which holds the interrupt controller,
with random lines, DMA events and doorbells and with random accesses of the
IRQ, TRAP and MPU pages by the core and the host. It takes an offered interrupt
as the commit unit does when IE is set, and issues RETT at random. A model of
its own holds the latched sources, enables, priorities and the level stack. In
every cycle it checks ``irq_valid``, ``irq_source`` and ``nest_empty``, and
every IRQ page access is checked for its error response and read data (unknown
offsets, user accesses, writes of ``IRQ_LEVEL`` or ``IRQ_ACTIVE`` and host
writes under ``MPU_CTRL.LOCK`` are refused). A test runs 20,000 cycles and
fails with fewer than 20 entries, fewer than 10 returns or a stack that never
reaches depth 3.

The tests are listed below.

======================  =====================================================================
Test                    Stimulus
======================  =====================================================================
irq_random              Each line toggling in 3 percent of cycles, and each DMA event and the
                        doorbell raised in 4 percent
irq_random_busy         Lines toggling and events raised in 10 percent of cycles
irq_core_reset          Core resets of random length, started in 1 percent of cycles. The
                        model then clears every setting and the stack but keeps the MPU lock
======================  =====================================================================

3.6 Register-bus arbiter bench
------------------------------

The bench ``lsu/arb`` drives ``cas_regbus_arb`` with a core requester that
follows the write protocol of the LSU and a host requester that holds each
access until it is done. A core write that the arbiter accepts is promised the
next cycle, in which the core commits it in three cases of four. The MPU page
stalls writes while a DMA request is pending, and the pending flags of the host
and the DMA rise only while drain is low.

The test is described below.

======================  =====================================================================
Test                    Checks
======================  =====================================================================
lsu_regbus_promise      Over 200,000 cycles the arbiter's ``promise`` must match the bench's
                        own record of accepted writes, every promised cycle must be ready
                        without error and the host must be granted within 4 cycles. A
                        promise left uncommitted and a host turn during a core write must
                        both occur
======================  =====================================================================

3.7 Viterbi add-compare-select
------------------------------

The model computes VVACS from the generator definition. A code bit is the
parity of the generators ``133``, ``171`` and ``165`` (octal) over the input bit
and the six state bits, so the state masks of the ISA are not used by the
model. The self-test derives the masks from the model and compares them with
``0x36``, ``0x27`` and ``0x2B``, and it checks a whole step of four VVACS
against a trellis built from those masks, 20 times with random metrics and soft
bits. The worked step of the ISA is checked with the hand values of its table,
including the wrap to ``0x800F``, and so are the other lanes of that VVACS,
for which the hand values are ``bm(8..15, 0) = -23, -77, 23, 77, 37, 63, -37,
-63``. The self-test also runs every illegal form and every write conflict in
both builds.

The generator places VVACS in about 8 percent of the V0 syllables, with its
old registers and soft bits taken from recent destinations so that each
source meets its producer at a random distance, and with the scalar
destination drawn from r16 to r26. About 2 percent of the bundles are a short
sequence that moves two old registers next to 2^15 or 0 and runs one or two
VVACS on them. Two of the fourteen kinds of illegal bundle are VVACS forms and
VVACS write conflicts.

The directed tests are listed below. Each runs in both builds.

======================  =====================================================================
Test                    Checks
======================  =====================================================================
vvacs_steps             21 steps of the kernel's four-bundle schedule in banks v2-v9 and
                        v10-v17 from metrics next to 2^15, then v24-v31 and v16-v23 from
                        metrics next to 0 (``va`` of 27 in group 3), then the odd bank
                        v19-v26. Soft bits at -128 and 127 with bits 31:24 set, decisions
                        stored as two halfwords of one word. Then upper metrics 2,000
                        below and above the lower ones (decisions all 0 and all 1) and
                        equal metrics with soft bits of zero (ties)
vvacs_hazards           VVACS to VVACS at distances 1 to 5 on the lower and the upper old
                        register and on the soft bits, the same sources written by the
                        vector ALU, MAC, VLD, LW, MUL and VRADD, the three results read by
                        the vector ALU, MAC, VEXTR, ADD, SW and VST, and steps in group
                        orders 0, 2, 1, 3 and 3, 2, 1, 0. Then nine syllables whose ``vb``
                        field is zero (VVACS with r0, VMOV, VABS, VNEG, VBCAST, VSHL, VINS,
                        VEXTR, VRADD), each one bundle after a VVACS that writes v0, must
                        take one cycle a bundle
vvacs_masks             VVACS in element-mode tails of 5, 13, 3, 1 and 6 lanes, with the
                        ``pred`` field naming p1 to p3 set to 0, beside a predicated VADD.
                        STICKY set before the VVACS and cleared before the last step
vvacs_irq               16 chains of ten VVACS after an enable write, each taking one
                        interrupt, with the chain's first group moved so that the entry
                        meets each group, and a misaligned load between two groups in
                        every second chain. At least half of the entries must replace a
                        VVACS
vvacs_ls                VLD, LW, VST, SW and SH of the old registers, soft bits and
                        destinations in the VVACS bundle, loads into the sources at
                        distances 1 to 5, stores of the results at distances 1 and 2, and
                        the kernel schedule over banks v0-v7 and v8-v15
vvacs_illegal           Odd ``vd``, ``va`` of 28 to 31, bit 2 set in each group, and each
                        destination written by V1, VLD in LS0 and LS1, ADDI, LW, LD (both
                        registers of the pair), a post-increment, VEXTR, VRADD and CALL.
                        The count of ILLEGAL traps must equal the number of cases, and two
                        bundles of legal neighbours must commit
vvacs_timing            Eight steps of the kernel schedule of the ISA must take one cycle a
                        bundle between two CYCLE reads. The soft bits sit in r11 and r3 while
                        v11 and v3 are written one bundle before their VVACS, so a false
                        vector dependency on the ``vb`` field would stall
vvacs_random            ``random`` with the VVACS sequence in 20 percent of the bundles
vvacs_random_irq        ``random_irq`` with the VVACS sequence in 15 percent of the bundles
store_merge             80 bundles of two load-store syllables at ``0x5000``, then eight
                        steps of the kernel schedule storing decisions at ``0x5400``. Each
                        bundle's DTCM requests must follow the merge rule of the memory
                        path. The program runs once alone and once under the host load of
                        section 1.4
======================  =====================================================================

In ``store_merge`` the pairs are drawn at random bank words. Half of them are
SH to the two halves of one word, in both slot orders. The others are SH to
one halfword, SH to the two words of one bank word, SH to two banks and to two
rows of one bank, SB or SW beside SH, and LH or LW beside SH. In the second
half of the pairs, bundles that store and load outside the area are placed
between them. The testbench applies the rule of the Microarchitecture
(section Memory path) to each bundle. Two accesses on one bank word with a
store among them must reach the arbiter as exactly one request on LS0, and
any other pair as one request a slot. A request of stores only must have
``rd`` clear, byte enables on exactly the stored bytes and LS1's data over
LS0's. The two halves of one word must therefore arrive as one write with a
whole 32-bit half enabled, which needs no read-modify-write. Two halfwords in
the two words of one bank word are one request under this rule, and it is a
read-modify-write. The data of the kernel's decision stores is taken from the
reference model's DTCM after the run. For a load beside a store only the port
and the bank word are checked, because the specification does not say how a
merged read and write is encoded. The requests of each bundle are read from
the monitor's log (section 1.5), and the state compare of section 1 checks
the memory contents.

The test was run once against each of the deliberate test bugs below. Each
is a one-line change of ``cas_lsu.sv`` applied to a copy of the RTL, and none
is part of the design. The counts are bundles whose requests differed in
number from the rule, over both runs of the test.

=======================================  ============  ==============================================
Deliberate test bug                      Build M, N    Seen
=======================================  ============  ==============================================
LS1 presents its own request beside the  Failed        The bound checkers and the monitor's port rules
merged one (row M022 of the mutant                     stop the run first. With them let through
table)                                                 (``+verilator+error+limit``, build M only),
                                                       116 bundles
No merge at all                          Failed        168 bundles in each build, 30 of them decision
                                                       stores of the kernel, and wrong register
                                                       values in the scoreboard
Merge only for a load beside a store     Failed        151 and 146 bundles, 30 of them decision stores
                                                       of the kernel, and 12 and 15 DTCM words that
                                                       differ from the model
=======================================  ============  ==============================================

The last bug, which splits every pair of stores, also failed ``ls_modes``
(wrong register values in the scoreboard) and ``vvacs_timing`` (55 cycles for
33 bundles) in build M. These runs used ``dv/run_tests.py --root`` on the
copy.

The covergroups below are sampled from the model's commit records like those
of section 4.

================  ===================================================================
Covergroup        Bins
================  ===================================================================
vvacs_cg          Group 0 to 3, decision word all 0, all 1 or mixed, a candidate
                  passing 2^15 and 2^16, a compare whose wrapping difference differs
                  from the difference of the signed metrics, a masked tail
vvacs_source_cg   Lower old register, upper old register or soft bits, crossed with
                  the distance from their last write (1, 2, 3, further) and whether
                  that write was a VVACS
vvacs_illegal_cg  ILLEGAL bundle holding a VVACS with an odd ``vd``, a ``va`` of 28 or
                  more, bit 2 set, or none of these (a write conflict)
================  ===================================================================

``hazard_cg`` counts the implied upper register of a VVACS as a vector source
and its ``vb`` field as a scalar source.

Six rows of the mutant table were drawn with ``mutants/draw.py`` for this
instruction: four from ``cas_vacs.sv`` (seed 61, test ``top_vvacs_steps``)
and two from ``cas_dec_v.sv`` (seed 62, test ``top_vvacs_hazards``). The
decode file holds the decode of every vector syllable, and the draw script
cannot keep to the VVACS lines, so one of the two decode rows is not a VVACS
line. The outcomes of ``mutants/run.py`` are listed below.

=====  ==============================  ========  ============================================
Row    Fault                           Outcome   Seen
=====  ==============================  ========  ============================================
M044   Result enable inverted          killed    Wrong decision word in the first step
M045   Group compare inverted          killed    Wrong decision word in the first step
M046   Group stuck at 0                killed    Wrong decision word in the first step
M047   Upper old metric stuck at 0     killed    Wrong decision word in the first step
M048   Vector read of ``vb`` always    killed    27 cycles for 19 bundles in the window of
       requested                                 syllables without a ``vb`` source
M049   Saturation enabled for VMUL     SURVIVED  Not a VVACS line. A VMUL product of two
                                                 16-bit lanes lies within the 32-bit range,
                                                 so enabling the clamp for VMUL is taken to
                                                 change no result and no flag. The row is
                                                 waived (``mutants/README.rst``, section 4)
=====  ==============================  ========  ============================================

M048 survived the first version of ``vvacs_hazards``, which checked values only,
and the cycle window was added for it. The five killed rows are live.

All tests of this section passed on both builds against the first VVACS
design, together with ``model_selftest``, every random top-level test of the
list (whose programs now hold VVACS), both turbo kernel cases and the four
VVACS cases of the decode bench (42 tests, ``dv/run_tests.py --only``). A
coverage run of the nine tests of this section on build M
(``dv/run_tests.py --coverage``) hit all 52 bins of ``vvacs_cg``,
``vvacs_source_cg`` and ``vvacs_illegal_cg``. Build N and the full list were
not run with coverage.

3.8 Viterbi kernel bench
------------------------

The kernel benches ``tb/kernels`` and ``tb/kernels/n`` run the tail-biting
Viterbi decode kernel (``+kernel=viterbi``) on the top level of build M and
build N, with the commit trace judged by the scoreboard of section 1.2. The
bench ``tb/kernels/model`` runs the same kernel on the ISA reference model
alone, with no RTL. Each test reads one case file of the fixed-point model and
decodes every block in it after a block reset. A test fails on an unparsed line
of a case file, on a decision word or decoded bit that differs from the model,
on a clean block whose decoded bits fail the CRC, on a run that does not reach
the end bundle within 20,000 cycles, on the cycle watchdog of 2,000,000 cycles,
or on the compare of the registers and the kernel's DTCM area with the ISA
model. With ``+load`` the host load of section 1.4 runs beside each block, into
chunks at ``0x9000``.

The kernel follows the slot schedule of the Instruction Set, section 10.3. The
program is built by ``cas_viterbi_pkg::kernel_program`` for the block size *K*
and pass count of each block with the table-driven encoder. The ACS loop body
holds two steps, from bank ``v0``-``v7`` to bank ``v8``-``v15`` and back. An
odd step count starts with one step from ``v8``-``v15`` ahead of the loop, so
the last pass always ends in ``v0``-``v7``. The soft bits alternate between
``r8`` and ``r9`` with the banks, because the load of the next step's word
issues in the first bundle of a step whose other three bundles still read the
current word. The second bundle of the first step stores the decisions of a
step before the first into the slot of step *K* - 1, which the last pass
overwrites, and one bundle after the loop stores groups 2 and 3 of the last
step. The best state is found from the metrics less the metric of state 0
(VSPLAT, VSUB), the largest metric and its lowest lane of each register (VRMAX,
VRMAXI) and, in the scalar slot, the largest key ``64 * metric - state``, which
orders by metric and then by the lower state. The traceback loads the word of
the step that holds the decision of the current state and writes one byte a
decoded bit.

The DTCM layout of the kernel is listed below.

==============  ======================================================================
Address         Contents
==============  ======================================================================
``0x0100``      CYCLE at the first bundle, before the ACS loop, after it and at the end
``0x0120``      Best state
``0x0400``      Soft-bit words, *K* words, read as a circular buffer
``0x0800``      Decisions, a circular buffer of *K* steps of 8 bytes
``0x0C00``      Decoded bits, one byte a bit, value 0 or 1
==============  ======================================================================

3.8.1 Fixed-point model
~~~~~~~~~~~~~~~~~~~~~~~

The NumPy model in ``dv/viterbi/model/viterbi_fixed.py`` is written from the
Instruction Set, sections 6.6 and 10.3: VVACS from the generator definition
with 16-bit wrapping metrics, the passes over the circular soft-bit words from
all-zero metrics, the best state by a wrapping subtraction of the metric of
state 0 and a signed maximum, and the traceback. The encoder is a convolution
over the circular block, so it shares no trellis table with the decoder, and
the CRC is that of D^16 + D^12 + D^5 + 1. ``gen_cases.py`` writes the case
files in ``dv/cases/viterbi`` from fixed seeds, and ``check_model.py``, run by
``make test``, fails on any of the checks below.

==============================  ======================================================
Check                           Fails when
==============================  ======================================================
Case files                      A committed file differs from the generator's output
Clean blocks                    A clean block does not decode to its sent bits with a
                                passing CRC
Worked step                     The results of the worked step of section 6.6, the
                                wrapped one included, differ
Code                            The state masks are not ``0x36``, ``0x27`` and ``0x2B``,
                                the trellis code bits differ from the encoder, or the
                                branch metrics break the symmetry of section 6.6
CRC                             The CRC of the ASCII digits 1 to 9 is not ``0x31C3``
Wrapping                        A metric differs from the unwrapped metric modulo
                                2^16, or the unwrapped spread exceeds 4,608
Signed compare                  No clean block fails its CRC when the best state is
                                taken by a signed compare of the raw metrics
==============================  ======================================================

The case files are listed below. A noisy block carries BPSK over AWGN at an
Es/N0 drawn from -7 to 0 dB, scaled by 16, 32 or 64 and clipped to signed 8
bits, with a random byte in the ignored bits 31:24 of every soft-bit word.

==============  ======================================================================
File            Blocks
==============  ======================================================================
mpdcch.hex      Six noisy blocks with payloads of 18 to 29 bits and the CRC, two or
                three passes
npdcch.hex      Six noisy blocks with payloads of 15 and 23 bits and the CRC, two or
                three passes
clean.hex       Five clean blocks at soft bits of +127 and -127: K = 31 over three
                passes, K = 45 over two, K = 39 over two and three, and K = 31 over
                three passes at +127 and -128
==============  ======================================================================

3.8.2 Tests and figures
~~~~~~~~~~~~~~~~~~~~~~~

The tests are listed below.

=========================  ============================  =================================
Test                       Bench                         Blocks
=========================  ============================  =================================
viterbi_kernel_mpdcch      ``tb/kernels``                mpdcch.hex
viterbi_kernel_npdcch      ``tb/kernels``                npdcch.hex
viterbi_kernel_clean       ``tb/kernels``                clean.hex
viterbi_kernel_n_mpdcch    ``tb/kernels/n``              mpdcch.hex
viterbi_kernel_n_npdcch    ``tb/kernels/n``              npdcch.hex
viterbi_kernel_n_clean     ``tb/kernels/n``              clean.hex
viterbi_kernel_load        ``tb/kernels``                clean.hex under host load
viterbi_kernel_n_load      ``tb/kernels/n``              clean.hex under host load
viterbi_model              ``tb/kernels/model``          All three, ISA model of build M
viterbi_model_n            ``tb/kernels/model``          All three, ISA model of build N
=========================  ============================  =================================

The cycles of the ACS loop are the difference of the two CYCLE reads around it
less the two bundles between them that are not steps (the bundle of the first
read and the loop setup), over all steps of all passes. The cycles of a decoded
bit are those from the first bundle of the kernel to its last CYCLE read,
divided by *K*. Section 10.3 of the Instruction Set gives four bundles a step.
The bench prints that figure and a note when the loop is slower, but does not
fail on it.

The figures below were measured by ``make test`` in the tests named, over
every block of the test's case file. With no other requester on the DTCM the
ACS loop took exactly four cycles a step in both builds, so every decision word
was stored with no stall. The host load added DTCM waits of 0.102 cycles a
step. A decoded bit costs four cycles a step for each pass,
9 cycles of traceback, and about 80 cycles a block of setup and best-state
search, so the figure a bit ranges from 18.78 (*K* = 45, two passes) to 23.58
(*K* = 31, three passes).

=========================  =====  ===============  =====================
Test                       Build  Cycles a step    Cycles a decoded bit
=========================  =====  ===============  =====================
viterbi_kernel_mpdcch      M      4.000            21.66
viterbi_kernel_npdcch      M      4.000            21.53
viterbi_kernel_clean       M      4.000            21.35
viterbi_kernel_load        M      4.102            21.61
viterbi_kernel_n_mpdcch    N      4.000            21.66
viterbi_kernel_n_npdcch    N      4.000            21.53
viterbi_kernel_n_clean     N      4.000            21.35
viterbi_kernel_n_load      N      4.102            21.61
=========================  =====  ===============  =====================

3.8.3 Limits
~~~~~~~~~~~~

The following limits of the Viterbi tests are known:

* The program is built for each block with its size and pass count as
  constants, so no single image that reads them at run time is run.
* No interrupt, DMA transfer or debug halt meets the kernel. The host load is
  the only other DTCM requester.
* The NumPy model and the VVACS of the ISA model are both written from the
  Instruction Set, section 6.6. A misreading shared by the two is caught only
  through the CRC of the clean blocks.
* The CRC of the test blocks is not masked by an identifier, and the payload
  sizes are chosen within the range of the control formats.
* The per-bit figure counts from the kernel's first bundle, so the host's load
  of the soft bits into the DTCM is not counted.

3.9 Radix-4 FFT butterfly
-------------------------

The model computes VFFT4 in both builds from the sums of the Instruction Set,
section 6.7: ``a0`` to ``b1``, the rotation of ``b1`` by ``-j`` or ``+j``, and
``sat16(rnd(z, s))`` on each part of the two outputs that the half selects.
It writes both registers of the pair, with the old value in every disabled
lane, and sets STICKY.VALU only for a clamp of a written part on an enabled
lane. For the cover points it also records clamps of the other half and of
disabled lanes, which must not set the flag. An odd ``vd``, ``va`` or ``vb``
is illegal, and the pair counts as two writes for rule 4 of section 2.2.

The self-test checks the worked example of the ISA (exact values, half 1 at
``s`` = 1, and the inverse, in which ``y1`` and ``y3`` trade places) and the
saturating case (``y1`` of 32,767 at ``s`` = 2, a clamp at ``s`` = 1 that
half 0 flags and half 1 does not). It checks by hand values that a part of
-131,072 gives -32,768 at ``s`` = 2 with no clamp, that one of 131,070 gives
32,768 and clamps, that predicate ``0x96`` keeps the disabled lanes of both
registers, and that the in-place pair ``VFFT4 v0, v0, v2`` followed by half 1
gives ``y3 = 1 + j`` from ``x0 = 1``. It then compares 400 syllables of random
form, predicate and build, on operands biased to full scale, with a four-point
DFT written in the self-test (``y_m`` as the sum of ``x_n (-j)^(mn)``, or
``(+j)^(mn)`` for the inverse, rounded by a real floor), and runs every odd
register and pair conflict in both builds.

Every random test issues VFFT4 beside the other slots. ``fft_share`` is the
percentage of V0 syllables that are VFFT4 (4 by default), with each pair often
taken from recent destinations and now and then equal to the destination.
``fft_edge_share`` is the percentage of bundles that start a short sequence (2
by default): two source pairs moved to full scale by VSHLS by 15, one register
of them sometimes moved by up to 300 with VADDS, both halves on them and a
VCMULR at ``f4`` = 15 of one output. While ``fft_share`` is above 0, 30 percent
of the illegal bundles are a VFFT4 with an odd register or beside another
write of its pair. The tests ``vfft4_random`` and ``vfft4_random_irq`` raise
both shares. The self-test runs 20 programs with raised shares on the model
alone, 10 of each build, and requires the planned traps and at least 100
VFFT4, some of which clamp.

The directed tests are listed below. Each runs in both builds
(``top_vfft4_NAME`` and ``top_n_vfft4_NAME``), and the scoreboard of section
1.2 checks every register write, STICKY change and trap against the model.
The checks named in the table are made in addition, against hand values or
the DFT form of the testbench, on the final state that the scoreboard has
found equal to the design's.

======================  =====================================================================
Test                    Checks
======================  =====================================================================
vfft4_worst             The worst-case vectors ``x0 = (32767, 32767)``, ``x1 = (-32767,
                        32767)``, ``x2 = (-32767, -32767)``, ``x3 = (32767, -32767)``
                        through both halves, forward and inverse, at shifts 2 and 3, then
                        VCMULR of the large output by ``W^16 = (23170, -23170)``. The large
                        output must be 32,767 at shift 2 and 16,384 at shift 3, the other
                        three zero, STICKY clear after the butterflies, and the product
                        (32,767, 0) with STICKY.MAC at shift 2 and (23,170, 0) with
                        STICKY clear at shift 3
vfft4_halves            Both halves into disjoint pairs at every direction and shift, stored
                        after each pair. Half 0 in place before half 1, half 1 in place over
                        ``x2`` before half 0, one register pair as all sources and the
                        destination, and the case ``x0 = 1``, which must give ``y3 = 1 + j``.
                        A radix-2 VFFT4 that keeps its zero partners, one that writes over
                        ``v1`` and one that then reads the damaged partner
vfft4_extremes          Eight operand sets in which each element drives one part of one output
                        to an end of its range (131,070 and -131,070, or 131,068 and
                        -131,072 for ``y0``), and a ninth at both ends of ``y0``, each
                        through all 16 forms with STICKY cleared after every VFFT4. The
                        ninth set is checked against the DFT form
vfft4_sticky            The saturating case with the clamping output left unwritten (half 1
                        forward, half 0 inverse), or written under ``p1 = 0`` or under a
                        tail of element 0 alone, at shifts 0 and 1: STICKY must stay clear
                        and the pairs under ``p1`` must keep their old values. One clamping
                        lane enabled by ``p2 = 0x80`` or by a tail of three lanes must set
                        STICKY.VALU
vfft4_masks             Predicates ``p1`` to ``p7`` (``0x96``, ``0x01``, ``0x80``, ``0x55``,
                        ``0xAA``, ``0x3C``, ``0xFE``), element-mode tails of 5, 13, 3 and 1
                        lanes with and without a predicate, and a LOOPR tail of 6 lanes.
                        ``p5`` and ``p6`` written by PMOV and VCMPLT one to three bundles
                        before their VFFT4. The pair under ``0x96`` is checked against the
                        DFT form
vfft4_hazards           Each of ``va``, ``va + 1``, ``vb`` and ``vb + 1`` written by VFFT4,
                        VCMULR and V1 at distances 1 to 3 before a VFFT4, both results read
                        by VCMULR and VFFT4 (as ``va`` and as ``vb``) at the same distances,
                        later writes of the pair by VCMULR, VFFT4 and V1, loads into
                        ``va + 1`` and ``vb + 1`` at distances 1 to 5, and a VFFT4 under
                        ``p1 = 0x96`` at distances 1 to 5 after VCMULR, V1, VFFT4 and VLD
                        writes of its pair, which its disabled lanes must keep, also with
                        that pair as ``va`` or ``vb``. Then a chain of 12 VFFT4, each
                        reading the pair written two bundles before, which must take one
                        cycle a bundle
vfft4_illegal           Every combination of odd ``vd``, ``va`` and ``vb``, and each register
                        of the pair written by V1 (VMOV, VADD, VUNPK8) or by VLD in LS0 and
                        LS1. The count of ILLEGAL traps must equal the number of cases, and
                        two bundles that write or store the sources beside the VFFT4 must
                        commit
vfft4_forms             All 16 forms on random lanes, on lanes saturated to full scale, and
                        with two registers then moved by 5 with saturation, under ``p0``,
                        ``p1`` and ``p2``
vfft4_irq               16 chains of ten bundles after an enable write, each taking one
                        interrupt: both halves (one under ``p3 = 0xC3`` every second
                        time), a VCMULR of an odd result and a VFFT4 of both results, with
                        the entry moved along the chain and a misaligned load in every
                        second chain. At least half of the entries must replace a chain
                        bundle
vfft4_random            ``random`` with ``fft_share`` 25 and ``fft_edge_share`` 6, seeds 89
                        and 91 (281 and 291 in build N)
vfft4_random_irq        ``random_irq`` with ``fft_share`` 20 and ``fft_edge_share`` 5, seeds
                        90 and 92 (290 and 292 in build N)
======================  =====================================================================

The covergroups below are sampled from the model's commit records like those
of section 4. ``hazard_cg`` also counts ``va + 1`` and ``vb + 1`` of a VFFT4
as vector sources.

================  ===================================================================
Covergroup        Bins
================  ===================================================================
fft_cg            Half, direction, shift 0 to 3 and their 16 crosses, and the lanes
                  disabled: none, by the predicate, by the tail mask, by both, or all
fft_clamp_cg      A clamp of a written part on an enabled lane, for each of the real
                  and imaginary parts of ``y0`` to ``y3``
fft_hidden_cg     A clamp that must not set STICKY: in an output of the other half,
                  or in a written part on a disabled lane
fft_source_cg     ``va``, ``va + 1``, ``vb``, ``vb + 1`` or the destination pair,
                  crossed with the distance from the last write (1, 2, 3, further),
                  and the four sources crossed with whether that write was a VFFT4
fft_illegal_cg    ILLEGAL bundle holding a VFFT4 with an odd ``vd``, ``va`` or ``vb``,
                  or none of these (a write conflict)
================  ===================================================================

To show that the directed tests compare what they claim, four deliberate test
bugs were put into copies of the model, one a copy, and the six value tests of
build M were run on each against the unchanged design. The product model is
not changed. The outcomes are listed below.

=================================================  ==========================================
Deliberate test bug in a copy of the model         Tests that failed
=================================================  ==========================================
A clamp in the other half also sets STICKY.VALU    vfft4_extremes, vfft4_sticky, vfft4_forms
Disabled lanes of ``vd + 1`` written               vfft4_sticky, vfft4_masks, vfft4_forms
Direction of the rotation swapped                  all six
Truncation in place of rounding                    all but vfft4_sticky
=================================================  ==========================================

All 26 tests of this section and ``model_selftest`` pass against the
VFFT4 design (``dv/run_tests.py --only``). The coverage data of that run hit
all 84 bins of ``fft_cg``, ``fft_clamp_cg``, ``fft_hidden_cg``,
``fft_source_cg`` and ``fft_illegal_cg``, counted over the 26 tests by a
merge of their coverage files. ``make coverage`` was not run, and no
mutant rows were drawn for VFFT4.

3.10 FFT kernel bench
---------------------

The kernel benches ``tb/kernels`` and ``tb/kernels/n`` run the 128-point
forward and inverse FFT kernels (``+kernel=fft``) on the top level of build M
and build N, with the commit trace judged by the scoreboard of section 1.2.
The bench ``tb/kernels/model`` runs the same kernels on the ISA reference
model alone, with no RTL. Each test reads one case file of the fixed-point model and
runs every transform in it after a block reset, with the twiddle and index
tables of ``tables.hex`` and the transform's input written to the DTCM by the
host. A chained transform takes as its input the output of the transform
before it as read back from the design, in bin order. With ``+load`` the host
load of section 1.4 runs beside each transform, into chunks at ``0x9000``.

The kernels follow the Instruction Set, section 10.4.
``cas_fft_pkg::kernel_program`` places every syllable at its bundle of the
stage schedules with the table-driven encoder, and computes the
post-increment of each VLD and VST from the next address of its pointer. It
refuses a program in which a slot is used twice, one bundle holds two
accesses on one pointer or in one bank, or a step does not fit ``imm7``. The
turbo, Viterbi and FFT kernels share one top module and its harness
(``cas_kernel_harness.svh``), which holds the design, the trace monitor, the
port checks, the DTCM image loader and the cycle watchdog.

A test fails on an unparsed line of a case file, or when for any transform:

* the run does not reach the end bundle within 20,000 cycles, or the cycle
  watchdog of 2,000,000 cycles fires,
* an output word differs from the fixed-point model,
* an entry of the index table, read back after the run, differs from the
  bin order that the bench derives itself,
* the modulus of the error of any bin against the bench's own DFT of the
  transform's input, at the scaling of section 10.4.1, exceeds 7.1 LSB,
* the largest bin of a tone is not the tone's bin,
* the round trip differs from the first input divided by 512 by more than
  10.7 LSB in any sample,
* STICKY differs from the model, which expects it clear in every case,
* the registers and the kernel's DTCM area differ from the ISA model,
* with no host load, the cycles of a transform differ from the kernel's
  bundles between its two CYCLE reads, because the schedule of ISA section
  10.4 never stalls then.

The cycles of a transform are the difference of the two CYCLE reads of the
kernel. The bench prints them for every transform and their mean for each
direction. Under host load they are reported and not bounded.

3.10.1 Fixed-point model
~~~~~~~~~~~~~~~~~~~~~~~~

The NumPy model in ``dv/fft/model/fft_fixed.py`` is written from the
Instruction Set, sections 6.2, 6.3, 6.7 and 10.4: VFFT4 and VCMULR with the
rounding shift (ties towards plus infinity) and ``sat16``, VCILV, the twiddle
tables, the data movement of the four stages and the output order.
``fft_float.py`` holds the floating-point transform at the scaling of 2^-8
(``numpy.fft``) and the derivation of the error bound of section 10.4.7.
``gen_cases.py`` writes the case files and ``tables.hex`` into
``dv/cases/fft`` from fixed seeds. ``check_model.py``, run by ``make test`` as
the check ``fft_model``, fails on any of the checks below.

==============================  ======================================================
Check                           Fails when
==============================  ======================================================
Operations                      VFFT4 (every shift and direction) or VCMULR differs
                                from a literal reading with Python integers on 4,000
                                random and extreme operand sets, or a tie does not
                                round towards plus infinity
Worked examples                 The outputs of the worked example of section 6.7 at
                                ``s`` = 1, or those of the saturating example at
                                ``s`` = 2 and 1, differ from the specification
Tables                          The inverse table is not the conjugated forward
                                table, the data and the two tables share a bank
                                offset, or the DTCM areas overlap
Order                           A tone at any of the 128 bins does not peak at its
                                index table entry
Bound                           A test bound is below the derived bound, the derived
                                modulus reaches 32,767, or 300 random inputs (a third
                                at full scale) exceed a bound or set STICKY in either
                                direction or in the round trip
Case files                      A committed file differs from the generator's output,
                                or a case exceeds the bound, sets STICKY or misses
                                its tone
Kernel package                  The DTCM layout or a bound in ``cas_fft_pkg.sv``
                                differs from the model
==============================  ======================================================

The case files are listed below.

==============  ======================================================================
File            Transforms
==============  ======================================================================
random.txt      Forward and inverse of uniform random input over the 16-bit range,
                and forward of uniform input of a 64th of that range
tone.txt        Forward of complex tones at bin 5 (amplitude 20,000) and bin 83
                (32,767), and inverse of a tone at time index 21 (30,000)
full_scale.txt  Forward and inverse of random parts of -32,768 and 32,767, and
                forward and inverse of the saturating example of section 6.7 as
                the inputs of every stage-1 butterfly
round_trip.txt  Forward of uniform random input, then inverse of its output
                taken in bin order
tables.hex      Forward and inverse twiddle tables and the index table
==============  ======================================================================

3.10.2 Tests and figures
~~~~~~~~~~~~~~~~~~~~~~~~

The tests are listed below.

=========================  ========================  ======================================
Test                       Bench                     Transforms
=========================  ========================  ======================================
fft_kernel_random          ``tb/kernels``            random.txt
fft_kernel_tone            ``tb/kernels``            tone.txt
fft_kernel_full_scale      ``tb/kernels``            full_scale.txt
fft_kernel_round_trip      ``tb/kernels``            round_trip.txt
fft_kernel_load            ``tb/kernels``            random.txt under host load
fft_kernel_n_random        ``tb/kernels/n``          random.txt
fft_kernel_n_tone          ``tb/kernels/n``          tone.txt
fft_kernel_n_full_scale    ``tb/kernels/n``          full_scale.txt
fft_kernel_n_round_trip    ``tb/kernels/n``          round_trip.txt
fft_kernel_n_load          ``tb/kernels/n``          random.txt under host load
fft_model_isa              ``tb/kernels/model``      All four, ISA model of build M
fft_model_isa_n            ``tb/kernels/model``      All four, ISA model of build N
=========================  ========================  ======================================

The figures below were measured with the test runner of ``make test`` in the
tests named, as the mean cycles a transform between the kernel's two CYCLE
reads over the transforms of each test. With no other requester on the DTCM
every transform took 200 cycles in both builds and both directions, which is
the bundle count of the program (Instruction Set, section 10.4.6), so no
bundle stalled. The host load added 16 to 24 cycles a transform. The largest
error against the floating-point DFT was 2.069 LSB (the saturating example of
section 6.7, forward), and the round trip differed from the input divided by
512 by at most 1.327 LSB.

=========================  =====  ========  ========
Test                       Build  Forward   Inverse
=========================  =====  ========  ========
fft_kernel_random          M      200       200
fft_kernel_tone            M      200       200
fft_kernel_full_scale      M      200       200
fft_kernel_round_trip      M      200       200
fft_kernel_load            M      224       216
fft_kernel_n_random        N      200       200
fft_kernel_n_tone          N      200       200
fft_kernel_n_full_scale    N      200       200
fft_kernel_n_round_trip    N      200       200
fft_kernel_n_load          N      220.5     216
=========================  =====  ========  ========

3.10.3 Limits
~~~~~~~~~~~~~

The following limits of the FFT tests are known:

* The NumPy model, the VFFT4 of the ISA model and the design are all written
  from the Instruction Set, section 6.7. A misreading shared by all three is
  caught only by the comparison with the floating-point DFT, within its bound
  of 7.1 LSB.
* The bound of 7.1 LSB is a worst case. The largest error seen on random
  input is about 2 LSB (``fft_model``), so an error of a few LSB in one
  operation can pass the floating-point comparison and is caught only by the
  bit-exact comparison with the model.
* The round trip leaves about 7 bits of each input part, because the two
  transforms together scale by 2^-9.
* No interrupt, DMA transfer or debug halt meets the kernels. The host load is
  the only other DTCM requester.
* The kernels are straight-line code for one fixed DTCM layout, and no
  variant with the tables or the samples elsewhere is run.

3.11 QPP engines
----------------

The model holds both engines in each build, and the block and the core reset
clear every field. A VLDQ or VSTQ with no enabled lane makes no access, takes
no check and advances its engine. Any other access is checked in the order of
the Instruction Set, section 5.5.3, with the TVAL given there, and a faulting
access changes neither engine. A committed access advances every lane, ``P``
first with the old ``H``, with the 14-bit sums of section 5.5.1. Setups and
readbacks read or write all eight lanes, write no base register and never
fault. ILLEGAL is raised for rules 7 and 8 of section 2.2, for a QGETB pair
that meets another write under rule 4, for an odd QGETB destination, for a
``pred`` field on a setup or readback and for any other operand field that
section 5.5.2 does not name. VEXTR is decoded in V0 at OP 0x19 with the
fields and result of the V1 form. The model also reads and writes the debug
words of the engines (Interface Specification, DBG page), and a test that
writes an engine through the debug port updates the model first.

The self-test runs the ascending sequence of K = 1,008, f1 = 55 and f2 = 84
(E = 672) in both builds. Three setups with junk in the ignored bits are
followed by six gathers from a block whose element *e* holds *e*, and by the
readbacks. The expected lanes are ``pi(i) = (55 i + 84 i^2) mod 1,008`` for
*i* = 0 to 55 and ``H`` after one gather from the closed form of section
5.5.4, both computed in Python and typed into the self-test, never taken from
the model. An update of ``H`` before ``P`` fails the second gather. The
self-test then checks each check with its TVAL: an engine used before any
setup, odd BASE over a lane out of range, ``P`` at K and at 8,191 with the
lowest enabled offender winning, offenders disabled by the predicate and by a
tail of 7 lanes, a repeated residue and its partner disabled, K = 12, windows
1 byte past the DTCM end (both builds, both directions) and ending on its
last byte, a window past 2^32, two adjacent granting regions, one read-only
region, a region one granule short and a disabled second region, and an access
with no enabled lane that advances an engine in a state that would fault. It
runs 21 illegal bundles in both builds, four legal mixes, VEXTR in V0 beside
VEXTR in V1 and on a disabled lane, and the debug words.

Every random test of the generator issues QPP work and VEXTR in V0 beside
the other slots. ``qpp_share`` is the percentage of body steps that are a QPP
block (4 by default): a setup from valid start values (25 percent), a setup
that fails one check (10), an access (35), an element loop around an access
(8), a readback (14) or an illegal form (8). While ``qpp_share`` is above 0,
``qpp_body_share`` is the percentage of the bundles of a hardware loop body
that hold QPP work (10 by default), and ``vextr_v0_share`` is the percentage
of V0 syllables that are VEXTR (3 by default). ``host_traffic`` and
``reset_block_traffic`` set ``qpp_share`` to 0, because they load no memory
above the data area and the host area of ``host_traffic`` overlaps a window.

The generator follows both engines along the program it writes, so it knows
the outcome of every access it places and announces each fault to the trap
handler like the other planned faults. It does not know which way a branch
goes or how many trips a loop body runs, so it holds each engine in one of
the three states below.

=====  ==========================================================================
State  Meaning
=====  ==========================================================================
Exact  Every field of the engine is known.
Sure   The fields may be unknown, but every access passes whatever its mask and
       however often it runs. ``P`` and ``H`` come from a start sequence of
       section 5.5.4 and have moved only by accesses, and the window passes
       checks 3 and 4 for both VLDQ and VSTQ.
Lost   Neither holds.
=====  ==========================================================================

A setup makes its engine exact, and its three bundles are never split by a
label. A committed access advances the exact copy. At a forward branch the
generator keeps the engines of the taken path, and they meet those of the
fall-through path where the label is placed: two equal exact engines stay
exact, two sure ones give a sure engine, and anything else a lost one.
Setups, readbacks and accesses may lie in branch shadows. A fault or TRAP
placed in a shadow is taken only when its branch falls through, so it is
counted apart from the planned traps. Illegal bundles, the other planned
faults and hardware loops stay out of shadows. A loop body holds readbacks
and accesses to sure engines only, and an exact engine accessed in a body
becomes sure. The element loop of a QPP block has a known trip count and is
placed only around a sure engine, which stays exact if it was. A lost engine
takes readbacks and accesses with no enabled lane, which pass without a
check, and three times in four a step that would access it becomes a valid
setup instead.

The valid start values are ascending, descending or stride-8 sequences at a
random start index, for the four block sizes of the turbo decoder's
interleaver table (K = 40, 1,008, 1,024 and 6,144), the last in build M only.
The setup reads them from a table at ``0x1000`` to ``0x2FFF``, which no
generated store reaches, with junk in every ignored bit. The failing setups
have an odd BASE, one lane at K or above, a repeated residue, a window past
the DTCM end, at ``0xFFFF_0000`` or in the ITCM, or, with the MPU enabled, a
window across the end of the prologue's middle region. An access uses a
random predicate only when no mask could change its outcome, and otherwise
``p0`` or a mask written to ``p7`` just before, sometimes 0. About a fifth of
the accesses that pass share their bundle with a branch over the next bundle
(taken or not, hinted or not), which holds QPP work half of the time, and a
tenth with TRAP. One setup in ten shares its bundle with a rewrite of
``TRAP_TVEC``, which is a synchronizing write. Half of the element loops of
the QPP blocks take their count from a register, so their first body bundle
is the one the tail-mask check refetches when its mask was stale. The
windows lie where the program keeps no other data, as listed below.

===================  ======  ==========================
Area                 Builds  Use
===================  ======  ==========================
``0x8000-0x9FFF``    M, N    Windows up to K = 1,024
``0xC000-0xDFFF``    M, N    Windows up to K = 1,024
``0x10000-0x1FFFF``  M       Windows up to K = 6,144
===================  ======  ==========================

The self-test runs 20 programs of 200 steps with ``qpp_share`` 30 and
``vextr_v0_share`` 10 on the model alone, both builds, half of them with the MPU prologue, with
the window areas filled and the rest of the DTCM above the data area left
unwritten. Each program must take every planned trap, and no trap beyond
those and the faults placed in branch shadows, and load no unwritten byte.
Over the 20 it requires 100 committed accesses, accesses at E not 0, with
lane-varying ``H`` and with no enabled lane, VEXTR in V0, a fault of each of
the five checks, a taken branch over an access, over a setup and over a
readback, accesses in a loop body and in two nested bodies, and a fault taken
in a branch shadow.

The directed tests are listed below. Each runs in both builds
(``top_qpp_NAME`` and ``top_n_qpp_NAME``), and the scoreboard of section 1.2
checks every register write and trap against the model. Every fault or TRAP
enters a handler that loads TRAP_TVAL and TRAP_CAUSE, so the scoreboard
compares each TVAL, and stores both in a log that the final DTCM compare
reads. Each test ends with the state compare and a read of all 32 debug words
of the engines, and a test that takes faults requires exactly the planned
number. A faulting access is followed by a readback, so an engine that
advanced on a fault shows as a wrong register value.

The last five tests of the table (``vextr_v0_mask`` to ``qpp_halt_setup``)
also keep their own copy of both engines, of the halfwords they gather, store
and scatter, and of the registers they check, stepped with the update of
section 5.5.1 as the test writes it. After the state compare the debug words,
those registers and those halfwords are compared with this copy as well.

======================  =====================================================================
Test                    Checks
======================  =====================================================================
qpp_flush_branch        Q0 at K = 1,008 from ``x = 0`` and Q1 at K = 40, f1 = 3, f2 = 10 from
                        ``x = 0``. 15 bundles of a branch beside VLDQ or VSTQ and a
                        readback of the other engine: BNE taken without the hint, BEQ.T
                        not taken, JR, and the predicted BEQ and BNE.T. Each is followed by
                        QGETP and VLDQ of the same engine
qpp_flush_rett          A TRAP handler saves Q0 with the readbacks, runs its own block
                        through Q0 (a gather and a scatter) and restores it, with QSETB,
                        QSETP or QSETH in the RETT bundle in turn over six TRAPs. The main
                        program gathers, reads P back and gathers again after each return
qpp_flush_trap          Eight bundles of TRAP beside VLDQ or VSTQ (one with a QGETB of the
                        other engine), each followed by QGETP and VLDQ
qpp_step                A breakpoint before a run of QPP bundles (gather, scatter, a taken
                        branch, a setup beside TRAP), then 12 single steps with the 32
                        debug words compared after each
qpp_debug_write         Six halt requests in a loop of gathers and a scatter, the engines
                        compared at each, and at the fourth every word of Q1 written
                        through the debug port with junk in unused bits and words, and a
                        CLASS 5 access that must read 0. The loop then goes on from the
                        written state
qpp_check_odd_base      Odd BASE on VLDQ and VSTQ, and over a lane at 5,000. An access with
                        no enabled lane on that engine, which advances it
qpp_check_range         Accesses before any setup (TVAL 0), lanes 0, 3 and 6 at K, 8,191 and
                        K + 77 with a higher offender beside lane 3, each then passed with
                        the offenders disabled by the predicate, and a lane above K
                        disabled by a tail of 7 lanes
qpp_check_residue       Lane 5 equal to lane 2, the pair disabled, lanes 4 and 7 sharing
                        residues with lanes 0 and 1 (VSTQ), and K = 12 from index 6, which
                        repeats a residue in lane 6
qpp_check_dtcm_end      Windows 1 byte past the DTCM end (VLDQ and VSTQ), one ending on the
                        last byte (gather, scatter, gather), BASE in the ITCM, BASE at
                        ``0xFFFF_F000``, and K = 1,008 one element past the end
qpp_check_mpu_split     MPU on with regions split inside both windows: refused for VLDQ and
                        VSTQ. A third region over both windows lets them pass. With it
                        disabled they are refused again, and with the MPU off they pass
qpp_check_mpu_denied    A window partly outside every enabled region, a read-only region
                        (VLDQ passes, VSTQ is refused), and a region granting only user
                        domains while the core is in supervisor mode
qpp_mpu_reprogram       Four rounds on one engine: a gather, the region shrunk by the core
                        (refused gather), the region restored read-only or read-write
                        (refused or passing scatter), and the next gather, which must read
                        the next elements
vextr_v0_mask           VEXTR in V0 of lane 6 disabled by ``p2`` beside a V1 VEXTR, a MOVI
                        and a load, its register read in the next two bundles, and enabled
                        by ``p4`` beside a V1 VADD and a store. A lane disabled and enabled
                        by ``p5`` written in the bundle before, a VEXTR right after a load
                        of its register (disabled, then enabled), and lane 6 disabled by an
                        element loop tail of 5 lanes beside a V1 VEXTR of lane 4
qpp_skip                Three bundles of gathers, scatters and setups skipped by each of BNE
                        and BGE (taken, not hinted), BNE.T, J, JR and CALLR, each followed
                        by a readback and a gather. Bodies skipped by a LOOPI and an element
                        LOOPR of count 0. VLDQ and VSTQ with no lane enabled by a predicate
                        written in the bundle before (PMOV and VCMPLT), also on Q1 with an
                        odd BASE, and with the mask 0x5A. A ``pred`` field on QSETP, on QSETB
                        naming a predicate written in the bundle before, on QGETP and on
                        QSETH beside a VLDQ, each ILLEGAL
qpp_loop                LOOPI of 12 trips, LOOPR of 9, element LOOPI of 13 (tail of 5 lanes),
                        element LOOPR of 5 with its count written in the bundle before, and
                        LOOPI of 3 around element LOOPR of 11 (tail of 3 lanes) on one end,
                        all short enough for the loop buffer. Each trip gathers through one
                        engine, stores the vector and scatters it through the other, and
                        both engines are read back after each loop
qpp_irq_setup           Line 3 held high and enabled 0 to 6 bundles before a QSETB of Q0 with
                        a new BASE, with the gather right after it, in seven rounds. The
                        handler sets up Q1, gathers and scatters through it and restores
                        nothing. At least one entry must replace the gather. In an eighth
                        round the QSETB shares its bundle with WFI, and the doorbell rung by
                        the host must be entered with EPC at the gather
qpp_halt_setup          A breakpoint on the gather after a QSETB of Q0 with the engines read
                        over the debug port, a step over that gather, a HALT request during
                        a WFI in the bundle of a QSETB of Q1 (DBG_STATUS and DBG_PC), BASE of
                        Q1 written over the debug port, and the gather after the resume
======================  =====================================================================

The random tests are ``qpp_random`` (``random`` with ``qpp_share`` 20 and
``vextr_v0_share`` 5, seeds 521 and 524, the second with shares 35 and 10),
``qpp_random_irq`` (``random_irq`` with the same shares, seed 522),
``qpp_random_mpu`` (``random_mpu`` with the same shares, seed 523), and
``vextr_v0`` (``random`` with ``qpp_share`` 0 and ``vextr_v0_share`` 40,
seed 525). Build N runs ``qpp_random`` (621), ``qpp_random_irq`` (622) and
``vextr_v0`` (625). The plusargs ``+qpp_share=N`` and ``+vextr_share=N``
override the shares of these tests. Each compares the debug words of the
engines after the state compare, as do ``random``, ``random_long``,
``random_mpu``, ``random_irq``, ``vvacs_random``, ``vvacs_random_irq``,
``vfft4_random`` and ``vfft4_random_irq``.

The covergroups below are sampled from the model's commit records like those
of section 4. The step bin is sampled by ``qpp_step`` for each stepped bundle
that holds a QPP syllable.

================  ===================================================================
Covergroup        Bins
================  ===================================================================
qpp_cg            For each committed VLDQ or VSTQ: E 0 or not, ``H`` equal in every lane
                  or not, an enabled lane or none
qpp_fault_cg      The check that refused an access: odd BASE, lane at K or above,
                  repeated residue, window outside the DTCM, MPU window
qpp_flush_cg      A bundle holding a QPP syllable that flushes: mispredicted branch
                  (a taken branch without the hint, a hinted one not taken, JR or
                  CALLR), TRAP, RETT, synchronizing write (LOOP or MPU page,
                  TRAP_STATUS, TRAP_TVEC, TRAP_DOMAIN), single step, the first body
                  bundle after an element-mode LOOPR whose first trip is masked, an
                  interrupt entry in its place, and a fault
qpp_skip_cg       A taken forward branch over a VLDQ or VSTQ, a setup or a readback,
                  crossed with whether the branch was predicted (a hinted branch or J)
                  or not
qpp_loop_cg       For each committed VLDQ or VSTQ inside an active loop body: one loop
                  or two nested loops, a masked tail or a full trip, the loop-back
                  bundle or another
vextr_v0_cg       A committed VEXTR in V0
================  ===================================================================

To show that the self-test compares what it claims, four deliberate test bugs
were put into copies of the model, one a copy, and ``model_selftest`` was run
on each. The product model is not changed. The outcomes are listed below.

===============================================  ============================================
Deliberate test bug in a copy of the model       Self-test checks that failed
===============================================  ============================================
``H`` advanced before ``P``, ``P`` with the new  18, from the second gather of the K = 1,008
``H``                                            sequence on
E dropped from the update of ``H``               8, from the third gather and QGETH
A faulting access advances its engine            16, the engine compare of every fault case
Residues not checked                             7, the repeated residue cases and K = 12
===============================================  ============================================

Two deliberate test bugs were also put into copies of the model and run with
the top-level tests against the unchanged QPP design of build M
(``dv/run_tests.py --root`` on the copy). With ``H`` advanced before ``P``,
``qpp_flush_branch``, ``qpp_flush_rett``, ``qpp_flush_trap`` and
``qpp_random`` (seed 521) failed on a readback or gather value. With a
faulting access advancing its engine, all seven check tests failed, six on the
readback after the first fault and ``qpp_check_range`` on a scatter that the
design refused.

Three deliberate test bugs were put into copies of the generator, one a copy,
and ``model_selftest`` was run on each. The product generator is not changed.
Each made some programs take other traps than those planned, as listed below.
With programs of 80 steps the second bug passed the self-test, so the QPP
programs of the self-test run for 200 steps.

==============================================  =============================================
Deliberate test bug in a copy of the generator  Self-test checks that failed
==============================================  =============================================
Engines not merged where a label is placed      2, QPP programs 6 and 20
A lost engine taken as sure                     2, QPP program 8 (2,799 traps against 32
                                                planned, and the end not reached)
A fault in a branch shadow counted as planned   7, random program 18 and QPP programs 1, 3,
                                                4, 8, 13 and 17 (fewer traps than planned)
==============================================  =============================================

The 32 tests of this section that precede ``vextr_v0_mask`` in the table,
``model_selftest``, ``top_illegal`` and
``top_n_illegal`` pass against the QPP design of both builds
(``dv/run_tests.py --only``). In the first run ``qpp_check_mpu_denied`` and
``qpp_mpu_reprogram`` failed in both builds because the MPU was left on with
regions that deny the host, so the final DTCM compare read errors. The tests
now grant the user domains and turn the MPU off at the end, and all five MPU
tests pass. The coverage files of the last run of the 32 tests hit all 20 bins of
``qpp_cg``, ``qpp_fault_cg``, ``qpp_flush_cg`` and ``vextr_v0_cg``, counted by
a merge of those files, and ``make coverage`` of the last full run found all
444 bins of the suite hit.

The five tests from ``vextr_v0_mask`` on pass in both builds against the
unchanged design (``make test`` with ``TESTS`` naming the ten runs). In
``qpp_irq_setup`` every line entry of both builds came two bundles after the
``IRQ_ENABLE`` write, so the round without a gap had its gather replaced, the
round with a gap of one had its QSETB replaced and the other five were entered
before the QSETB. The WFI round was entered with EPC at the gather. Their
coverage was not merged with that of the earlier 32 tests, and
``dv/test_times.tsv`` has no entry for them.

To show that these five tests compare what they claim, four deliberate test
bugs were put into one copy of the tree, three in the model and one in the
test's own copy of the engines, and the five tests were run on it in build M
(``dv/run_tests.py --root`` on the copy). The product model and tests are not
changed. Every test failed, each on the checks of its bug, as listed below.

=====  ===============================================  =====================================
In     Deliberate test bug                              Tests that failed on it
=====  ===============================================  =====================================
Model  VEXTR in V0 writes ``rd`` with its lane          ``vextr_v0_mask``, on the scoreboard
       disabled                                         and the state compare
Model  A VLDQ or VSTQ with no enabled lane leaves its   ``qpp_skip``, on the scoreboard and
       engine                                           the state compare
Model  VLDQ and VSTQ ignore the tail mask               ``qpp_loop``, on the tail gathers
Test   ``P`` advanced with the new ``H``                ``qpp_skip``, ``qpp_loop``,
                                                        ``qpp_irq_setup`` and
                                                        ``qpp_halt_setup``, on the test's copy
=====  ===============================================  =====================================

With QPP work in the default mix, every random test of the generator in the
list (43 tests of both builds, ``host_traffic`` and ``reset_block_traffic``
among them), the directed tests of this section, ``qpp_scatter_traffic``,
``smoke``, ``illegal`` and ``traps`` of both builds, ``scalar_branch``,
``loops`` and ``model_selftest`` passed (78 tests, ``make test`` with
``TESTS`` and ``JOBS=2``). Further seeds outside the list were run on both builds with the
test runner on a list of their own (``dv/run_tests.py --list``): 12 seeds of
``random``, 5 of ``random_irq``, 3 of ``random_mpu``, 2 of ``random_long`` and
4 of ``qpp_random`` at the default shares of that test, then 8 seeds of
``qpp_random_irq`` and 6 of ``qpp_random_mpu`` with ``qpp_share`` 25, and 6
of ``qpp_random`` with ``qpp_share`` 40, 46 seeds a build in all. All of them
passed, so no design fault was found. In a later run of the 43 random tests
and ``model_selftest`` on the same generator, the 35 random tests other than
``qpp_random*`` and ``vextr_v0`` committed 458 gathers and scatters (90 of
them with no enabled lane), 284 VEXTR in V0 and took 93 QPP faults of all
five checks. The coverage files of that run, merged, hit all 17 bins of
``qpp_skip_cg`` and ``qpp_loop_cg``, and so do those of the 35 tests alone.
``make coverage`` was not run.

Eight rows of the mutant table were drawn with ``mutants/draw.py --since``
from the lines that the QPP change added (seed 56): two from ``cas_qpp.sv``,
one each from ``cas_lsu_req.sv`` and ``cas_lsu_align.sv``, one from the MPU
lookup, two from ``cas_dec_ls.sv`` and one from ``cas_valu.sv``. The outcomes
of ``make mutants`` are listed below.

=====  ==============================  ===============  ========  ==============================
Row    Fault                           Test             Outcome   Seen
=====  ==============================  ===============  ========  ==============================
M056   EX2 QPP valid loaded when EX1   lsu_random_m     killed    A faulting bundle entered EX3
       does not advance
M057   TVAL of a lane fault stuck at   lsu_random_m     killed    Wrong TVAL of QPP_FAULT
       all ones
M058   Read enable of every bank set   lsu_random_m_s2  SURVIVED  Waived then. The row has left
       for a QPP access                                           the table, because its line is
                                                                  gone
M059   Halfword of each bank for the   lsu_random_m_s2  killed    Wrong gathered lanes
       gather stuck at all ones
M060   MPU allow stuck at 1            lsu_random_m     killed    A refused range allowed
M061   Predicate read of every QPP     decode_qpp       SURVIVED  Proved equivalent
       syllable                                                   (``mutants/README.rst``,
                                                                  section 5)
M062   Must-be-zero fields of setups   decode_qpp_mbz   killed    ILLEGAL not raised
       and readbacks not checked
M063   VEXTR result in V0 stuck at 0   vector_random    killed    Wrong scalar result
=====  ==============================  ===============  ========  ==============================

M062 first survived ``decode_qpp_random`` and M063 ``vector_random``, because
neither test issued a QPP syllable with a must-be-zero field set or a VEXTR in
V0. ``decode_qpp_mbz`` (fault kind 22 of the decode generator) was added for
M062, and VEXTR in V0 joined the random and directed stimulus of the vector
testbench for M063, checked against the decode model and the vector reference
model. The six killed rows are live.

Every legal setup and readback names ``p0``, which reads as 0xFF, so M061 could
at most change the cycle in which an illegal setup or readback issues when its
``pred`` field names a predicate with a pending write. The Instruction Set
gives no issue cycle for an illegal bundle, because its latencies (section
10.1) count only to a dependent bundle, and the reference model of the decode
bench is untimed. Cases for it were therefore run but not kept. They were added
to ``decode_qpp`` and ``decode_n_qpp`` and run with ``make test``, and
``decode_qpp`` also with ``make mutants MUTANTS="M061"``. In every run an
illegal QSETB, QSETP, QSETH, QGETB, QGETP or QGETH whose ``pred`` field names
``p1`` to ``p4`` issued one cycle after a compare into that predicate. A VLDQ
and a VLD on ``p1`` made illegal by a must-be-zero bit also issued one cycle
after such a compare, and an illegal QSETB one cycle after a MUL into its
``rs2``, while a legal VLDQ on ``p1`` waited two cycles. An illegal bundle thus
waits for no operand, and no issue cycle can show M061.

M061 was proved equivalent instead, for the decode unit of both builds, with
``mutants/prove.py M061`` (``mutants/README.rst``, section 5). Eqy proved all
60 partitions in 32 minutes in build M and in 52 minutes in build N, each in
one run. The vector register file (``u_operands.u_vrf.regs``) is the longest
partition. It took 27 minutes in build M and ran past an earlier limit of
1,800 s on a loaded machine, so the limit of each partition is 6,000 s.
With the fault of M048 (a ``vb`` read for every vector syllable) in place of
M061, the build M configuration failed on the partition of ``fb_ready``, so
the proof does see a change of the interlock.

3.12 Turbo decode kernel bench
------------------------------

The kernel bench ``tb/kernels`` runs the whole turbo decode kernel of the
Instruction Set, section 10.5 (``+kernel=turbo_decode``), in build M only,
with the commit trace judged by the scoreboard of section 1.2. The bench
``tb/kernels/model`` runs the same program on the ISA reference model alone.
Build N has no turbo unit, so no test runs the kernel there.

The program of each block size is generated by ``dv/turbo/model/decode_kernel.py``
as a listing of syllables, one a line with its slot, name, operand fields and
encoded word. The bench encodes every syllable through the table-driven
encoder of the testbench and refuses the program when a name is missing from
the instruction table or the encoder and the listing disagree on a word. Each
test decodes a noisy and a clean block of its size (``+blocks`` chooses)
after a block reset, from the DTCM images and expected words of
``dv/cases/turbo_decode``. A test fails on an unparsed line of a case file,
on an extrinsic value, boundary metric or decoded bit that differs from the
fixed-point model, on a decoded bit of the clean block that differs from the
sent bit, on a half-iteration above 2.5 cycles a bit, on a run that does not
reach the end bundle within 400,000 cycles, on the cycle watchdog of
2,000,000 cycles, or on the compare of the registers and the whole DTCM with
the ISA model. With ``+load`` the host load of section 1.4 runs beside each
block, into chunks at ``0x6D40``, which the kernel layout leaves free.

The cycles of a half-iteration are the difference of the two CYCLE values
that the kernel stores for it. Between two half-iterations the kernel reads
CYCLE once and stores the value as the end of one and the start of the
other, so the half-iterations together cover the decode from the first read
to the last. The cycles include the DTCM waits and the setup of the next
half-iteration, which issues in the last phase of the one before
(Instruction Set, section 10.5.5). The bench prints them for every
half-iteration and the mean and worst for the first (decoder 1) and the
second (decoder 2) half-iteration of each test.

3.12.1 Fixed-point model
~~~~~~~~~~~~~~~~~~~~~~~~

``dv/turbo/model/turbo_decode.py`` decodes a block as the kernel does, from
the half-iteration of ``turbo_fixed.py`` (Instruction Set, sections 6.5 and
10.5): windows of *W* steps, boundary metrics carried from one half-iteration
of a decoder to the next, the extrinsic values kept per element in natural
order, and the decisions of section 10.5. ``gen_decode_cases.py`` writes the
programs and cases, and ``check_decode.py``, run by ``make test`` as the check
``turbo_decode_model``, fails on any of the checks below.

==============================  ==============================================================
Check                           Fails when
==============================  ==============================================================
Interleaver                     An entry of the interleaver table is not a permutation with
                                its listed inverse, or eight consecutive indices (cyclically)
                                share a residue mod 8
Engines                         An engine set from the start values of section 5.5.4 leaves
                                the QPP in an ascending or descending walk over the whole
                                block and past its end, or the descending stride walk
                                leaves its sequence
Frame decoder                   The slot-form decode differs from the frame decoder of the
                                half-iteration kernel at *K* = 1,024
Clean blocks                    A clean block does not decode to its sent bits
Layout                          The layout at *K* = 6,144 passes the end of the DTCM of
                                build M, or meets the host load area
Case files                      A committed file differs from the generator's output
Bundle executor                 The program, run on the bundle executor of ``kernel_sim.py``
                                with VLDQ, VSTQ, the setups and VEXTR in V0, differs from the
                                model at a word (noisy blocks of all four sizes)
==============================  ==============================================================

The blocks are listed below. Each block size has its own program, because the
window, the loop counts and the pointers are constants of the program.

=======  ===========================================================================
Block    Channel values
=======  ===========================================================================
noisy    BPSK over AWGN at 1.0 dB, scaled by 8 and clipped to +-127, fixed seed per
         size
clean    +127 for a sent 1 and -127 for a sent 0, with no noise
=======  ===========================================================================

3.12.2 Tests and figures
~~~~~~~~~~~~~~~~~~~~~~~~

The tests are listed below.

=========================  ====================  ============================================
Test                       Bench                 Blocks
=========================  ====================  ============================================
turbo_decode_k40           ``tb/kernels``        *K* = 40, noisy and clean
turbo_decode_k1008         ``tb/kernels``        *K* = 1,008, noisy and clean
turbo_decode_k1024         ``tb/kernels``        *K* = 1,024, noisy and clean
turbo_decode_k6144         ``tb/kernels``        *K* = 6,144, noisy and clean
turbo_decode_load          ``tb/kernels``        *K* = 1,024, noisy, under host load
turbo_decode_model         ``tb/kernels/model``  *K* = 40, 1,008 and 1,024, noisy and clean,
                                                 ISA model of build M
=========================  ====================  ============================================

*K* = 1,008 is the size whose interleaver has E = 672, so its engines change
their lane increments at every access and these differ across lanes. At the
other three sizes E is 0 and every lane has the same increment, which would
hide an update of H before P or a dropped E shared by the model and the
design.

The figures below were measured by ``make test`` in the tests named, as the
mean and the worst cycles a bit over the half-iterations of each decoder and
every block of the test. With no other DTCM requester every half-iteration
took the cycles that the bundle executor gives in the Instruction Set,
section 10.5.5 (2,307 after the first and 2,327 for the first at
*K* = 1,024). Every extrinsic value, boundary metric and decoded bit matched
the fixed-point model at all four sizes, the clean blocks decoded to their
sent bits, and the state compare with the ISA model passed. Under the host
load the longest wait of LS0, LS1 and the host was 2 cycles, and the host
completed 441 write and 439 read bursts in 24,704 cycles.

=========================  ========  ====================  ====================
Test                       *K*       First half (D1),      Second half (D2),
                                     mean and worst        mean and worst
=========================  ========  ====================  ====================
turbo_decode_k40           40        2.700, 3.075          2.600, 2.600
turbo_decode_k1008         1,008     2.263, 2.278          2.258, 2.259
turbo_decode_k1024         1,024     2.258, 2.272          2.253, 2.254
turbo_decode_k6144         6,144     2.199, 2.202          2.198, 2.199
turbo_decode_load          1,024     2.720, 2.733          2.716, 2.718
=========================  ========  ====================  ====================

The target of 2.5 cycles a bit is missed at *K* = 40 and under the host load,
and both tests are listed as known failures. At *K* = 40 a half-iteration
runs six passes for five windows of eight steps, which is 2.55 cycles a bit
at least, and the first half-iteration also waits for its own setup. Under
the host load nearly every bundle of a pass accesses the DTCM and the gather
and scatter take all eight banks, so host beats delay about 3.6 of the 17
bundles of a pass.

3.12.3 Limits
~~~~~~~~~~~~~

The following limits of the decode tests are known:

* The NumPy model, the bundle executor, the ISA model and the design are all
  written from the Instruction Set. A misreading of VLDQ, VSTQ or the engine
  update shared by all of them is caught only through the decode of the clean
  blocks.
* No interrupt, DMA transfer or debug halt meets the kernel, and no fault is
  raised by it. The host load is the only other DTCM requester, and only at
  *K* = 1,024.
* The engines are compared with the ISA model only through the addresses of
  the accesses, because the state compare does not read the engines back.
* The first loop pass of every half-iteration scatters stale values into
  slots that the same half-iteration writes later. The tests check only the
  final slot contents.
* The first gather of a half-iteration issues before the last scatter of the
  one before, and VEXTR takes the shared values from ``v24``. Only
  *K* = 40 has such shared values, in the half-iterations of decoder 1, so a
  wrong lane there is caught only at that size.
* The program builder is checked with the first timetable of its search
  only. With other timetables that the search returns, the bundle executor
  differs from the model, so the builder is not general in the timetable.
* The record layout is ranked by the banks that consecutive bundles of the
  body share, a count that stands in for the waits under host load. Only the
  chosen layout and the one it replaced were measured under load.
* Only the final extrinsic values of each decoder are compared word by word.
  An error in an earlier half-iteration is seen through the values it
  propagates to.
* The systematic values in the interleaved order of decoder 2 are written to
  its input array with the block, so the kernel gathers only a-priori values
  and never the channel values.
* The check ``turbo_decode_model`` takes two to five minutes, most of it in
  the bundle executor at *K* = 6,144.


3.13 VFFT4 and VVACS behind a DTCM refusal
-------------------------------------------

``vfft4_refusal`` and ``vvacs_refusal`` hold a VFFT4 or a VVACS in EX3 while
the DTCM refuses the load of its own bundle. The host writes and reads FIXED
bursts on bank 0 (section 1.4), and the four DMA channels run the self-linked
descriptors of ``dma_load`` (section 7.1) with weights 1 to 4, from before the
RESUME until the core halts. A loop of 48 trips runs two copies of the
bundles below. Each copy has its own destination pairs (``v8`` to ``v11`` or
``v12`` to ``v15``) and its own random direction and shift, and VVACS its own
decision registers and groups.

======  ========================================================================
Bundle  Syllables
======  ========================================================================
Held    VFFT4 half 0 under ``p3`` (or VVACS on ``v2``), VLD of banks 0 and 1 in
        LS0, VLD (LW for VVACS) of banks 4 and 5 in LS1
Skid    VFFT4 half 1 under ``p5`` (or VVACS on ``v3``), reading nothing that
        the held bundle writes, so it can commit in the cycle the held bundle
        is refused
Store   Two bundles, each with VST of one pair, VXOR of the old destination
        lanes with the loaded data, and CSRR of STICKY
Update  SW of the STICKY word (XORed with the decisions for VVACS), new
        sources, new masks in ``p3`` and ``p5``, then CSRW STICKY
======  ========================================================================

LS1 uses other banks than LS0, so a wait of the LS0 load comes from the host
or the DMA only. The test counts the LS0 grants of bank 0 in the area that
only the held bundle loads from, as logged by the arbiter monitor (section
1.5), and requires exactly 96 of them and at least one that waited. A request
that waits is in EX3 by the last rule of the monitor, so its bundle, with the
VFFT4 or VVACS, was held there. The scoreboard checks every pair write,
decision write and STICKY change against the model, and the final compare
checks the stored pairs and STICKY words. The VFFT4 masks change every copy,
so the kept lanes of both registers of the pair are compared under many
masks, and the sources are moved to full scale often enough that enabled
lanes clamp and set STICKY.VALU while clamps on disabled lanes must not. The
test also requires every wait within 8 cycles and no trap, and checks the DMA
rows after the channels have moved two passes and are aborted.

The results of the last run are listed below (``make test``).

===================  =====  ===========  =======  ==========  ===  ===  ===  ====
Test                 Build  Held loads   Refused  Held wait   LS0  LS1  DMA  Host
===================  =====  ===========  =======  ==========  ===  ===  ===  ====
vfft4_refusal        M      96           39       2           2    0    2    2
vvacs_refusal        M      96           35       2           2    1    2    3
vfft4_refusal        N      96           19       2           2    0    2    2
vvacs_refusal        N      96           14       2           2    0    2    2
===================  =====  ===========  =======  ==========  ===  ===  ===  ====

The held wait is the longest wait of a held load, and the last four columns
the longest wait of each requester. The bench does not observe that the skid
bundle commits in the cycle the held bundle is refused. That follows from the
program only, and a stall between the two bundles would go unnoticed.

3.14 DTCM error correction
--------------------------

The error correction of the DTCM (Interface Specification, section 9) is
checked on the DTCM bench, at the top level in both builds, by the bank and
log checkers and by a proof of the code. The expected values come from the
check matrix as typed into ``dv/common/cas_ecc_ref_pkg.sv`` from the
specification's table, never from the RTL, whose own table is a row form of
the same matrix.

``dtcm_ecc`` keeps a 39-bit code word for each half in the bench's model. It
writes the first seven rows of every bank whole, sets CHECK, and runs all four
requesters with random reads, whole and partial writes and read-write
requests, while the bench arms the injection register at random times for a
random requester with a flip mask of weight 0, 1 or 2 over the 39 bits. Every
read half is compared with the model's decode, every ``rerr`` bit with the
model's uncorrectable halves, and after each phase the status, the log and
the count are read. The count must lie between 1 and the number of corrected
half reads the model saw, because the model does not follow write-backs.
Before the random phases the bench runs the write-after-read case of review
finding E1: a corrected read, then a write of the same half one or two
cycles later from each requester, direct and as a read-modify-write, then a
read that must return the new data. One phase runs with CHECK at 0 after the
rows are written whole again, and the stored bits must then pass unchanged.
The test also checks the lock against host writes, a core write under the
lock, and refused writes and unmapped offsets. It reads all seven error
registers at their reset value of 0 before its first access, and again after
a reset that follows an uncorrectable error of LS1 in the log, a count above
0 and the injection armed for the host.

The directed top-level tests are listed below. Each runs in both builds
(``top_ecc_*`` and ``top_n_ecc_*``). They keep the scoreboard off and take
their expected values from the specifications, and they plant errors with
the injection register, mostly on host writes. The random run ``ecc_model``
further below is judged by the ISA model.

========================  ========================================================================
Test                      Checks
========================  ========================================================================
``ecc_host``              Corrected host read, its log, count, ``SYS_HIRQ_STATUS`` and
                          ``IRQ_PENDING`` bits, and the repair seen with CHECK at 0. Uncorrectable
                          read with SLVERR and the stored bits, a refused byte write, the log
                          kept over a later corrected error, W1C and the next error, a whole
                          write over a bad half, a byte write merged over a corrected half, a
                          flipped check bit, CHECK at 0, the lock, and a block reset, after
                          which all seven error registers read 0.
``ecc_registers``         All seven error registers read 0 before the run's first access. Then
                          CHECK is set, a corrected and an uncorrectable host read leave STATUS
                          at 3, COUNT at 1 and the uncorrectable half in the log, the injection
                          is armed for LS1 with a flip in the data and in the check bits, and
                          each register is read at that value. After a block reset all seven
                          read 0 again, and the next corrected read is logged as the first
                          error, with UNCORRECTABLE at 0.
``ecc_core``              Corrected LW with no trap. Uncorrectable LW, SB and unaligned VLD,
                          each with CAUSE, TVAL, EPC and the number of younger bundles that
                          committed against the bound of 10, the stored bits in the LW
                          destination, and the half the SB left. A VLD beside a bad half that
                          it does not use stays silent. A merged LS0 load and LS1 store whose
                          load half is corrected, and that half written back. A core store
                          with the injection armed for LS0. A merged LW and SB that meet bad
                          halves of one bank word: TVAL is the lower half, the SB's, and that
                          half is left. A LW with IE at 0 stops the core with DATA_ERROR in the
                          syndrome.
``ecc_trap_wfi``          {LW; TRAP 5} on a bad half: TRAP entry first, DATA_ERROR at the bundle
                          after the RETT. An uncorrectable LW followed by WFI with IE at 1 ends
                          the wait with EPC at the bundle after the WFI.
``ecc_dma``               A corrected source word is moved corrected and logged as the DMA's. An
                          uncorrectable source word stops the channel with cause 9, its word
                          address and no write of that word to system memory. An
                          uncorrectable descriptor word stops the channel the same way. A DMA
                          write with the injection armed for the DMA stores the flips in both
                          halves of its word.
``ecc_step``              A stepped LW finds its error while the core is halted. With IE at 1
                          the next step takes DATA_ERROR before its bundle and halts at the
                          handler, with IE at 0 it stops the core.
``ecc_rett_fault``        A load before a misaligned load: the precise fault is taken first and
                          the error waits. A load in a RETT bundle stops the core although the
                          RETT sets IE.
``ecc_core_reset``        A logged error, the check and the ECC source survive a core reset,
                          the first host read after it is served, and the restarted program
                          takes the ECC interrupt at priority 5.
``ecc_vst``               A VST at bank-word offset 2 over a bad whole half writes it with no
                          error, and over a bad partial half leaves that half, writes the
                          rest and takes DATA_ERROR. A masked VST with lane 0 off does the
                          same to its first half.
``ecc_pending``           A load whose bundle clears IE leaves the error pending while the
                          doorbell interrupt becomes pending and enabled, and DATA_ERROR goes
                          first when IE is set. An error left pending at a debug halt is
                          dropped by a core reset.
``ecc_write_after_read``  A load meets a half with one flipped bit, and a SW or an SB to that
                          half follows in the next bundle or one later, from LS0 or LS1 (review
                          finding E1). A load of the half afterwards and a read with CHECK at
                          0 must both return the new data.
``ecc_qpp``               A VLDQ whose lane 0 meets a bad half takes DATA_ERROR with that
                          half's address, and a VSTQ leaves that half, writes lane 1 and takes
                          DATA_ERROR, each with the younger bundles counted against the bound
                          of 10 and the log checked.
``ecc_check_toggle``      A loop of 400 trips loads a bad half once a trip, and the handler
                          logs the trip count at each DATA_ERROR. The host turns CHECK off and
                          on again while the loop runs. The logged counts must step by one
                          except for one gap, the trips made with CHECK at 0, the entries
                          must reach within three trips of the loop's first and last trips,
                          and the load returns the stored bits.
``ecc_reset_write_back``  A loop loads bank 2 in every cycle, one of its loads from a half with
                          one flipped bit, and the SRAM model must still hold the flipped word,
                          the write-back held by the traffic. After a core reset the word is
                          repaired and the status kept, and after a block reset the flipped
                          word stays and is read back with CHECK at 0.
========================  ========================================================================

``ecc_random`` (seeds 707 and 708, and 807 in build N) and ``ecc_dma_load``
run the random programs of section 1.3 and the full load of ``dma_load``
(section 7.1) with CHECK at 1, while the testbench inverts one bit of a
random half of the DTCM macro models every 100 to 1,500 cycles, never twice
in one half. The flip is a test action on the SRAM model at a falling edge,
never a port of the design. Single-bit errors change no architectural result,
so the scoreboard, the final compare with the model and, for the load, every
wait within 8 cycles and every channel's share within 10 percent are judged
as with the check off, and no half may read uncorrectable. In the last runs
``ecc_random`` (seed 707) made 284 flips and 161 corrected half reads, and
``ecc_dma_load`` (seed 709) 273 flips and 32 corrected half reads, with the
longest waits LS0 4, LS1 5, DMA 5 and host 5 cycles and the largest share
deviation 0.3 percent (``make test``).

``ecc_model`` (seeds 713 to 716, and 813 and 814 in build N) runs a random
program of section 1.3 with CHECK at 1 and the scoreboard on, and the ISA
model judges every error. The model holds the stored data bits and the seven
stored check bits of every half. It encodes every half that is written
whole, reads the halves that hold an access's enabled bytes (Interface
Specification, section 9.2), corrects a single-bit error and repairs the half
at once, and makes a partial write a read-modify-write that leaves an
uncorrectable half unwritten. For each bundle it records the first failing
half of each request, by lowest bank and then lower half, and the STATUS.IE
the bundle committed under. LS0 and LS1 requests on a common bank word with
a store count as one request, as the LSU merges them.

The scoreboard takes a traced DATA_ERROR against that record instead of
replaying a bundle. The entry must replace the model's next bundle with IE
at 1, and a failing access must be waiting for it. Once 10 bundles (B + 2
with the reset ``SYS_ARB_BOUND``) have committed after a failing access made
with IE at 1, the next commit point with IE at 1 must be its entry, and an
interrupt entry there fails too. An access made with IE at 0 must stop the
core at the next commit point after that many bundles. The program's
handler reads ``TRAP_TVAL`` after each DATA_ERROR, and that register write
must carry the first half of a waiting access. Where both requests of one
bundle failed, either one's half is accepted and a second entry for the
other may follow, because a request granted a cycle after the other reports
on its own. A waiting access that may have been merged into an earlier entry
may be taken later, and is dropped once a commit with IE at 1 shows that it
was merged. The handler keeps r29 and r30 in two words above the data area
and returns to ``EPC``, so that the entry can replace any bundle.

Before the start, 120 halves get a flip of weight 1 or 2 at random, 80
percent of them among the halves that a run of a second model without flips
touches. The bench then halts the core every 60 to 400 cycles, up to 24
times, flips one to three new halves, most of them among the 64 halves the
program touched last, in the SRAM models and in the model alike, and
resumes. At each halt the host also reads four halves, most of them flipped
or used by the program last, writes one byte and writes one whole word with
the injection register armed for the host with a mask of weight 0 to 2. The
model gives each read its data and response (SLVERR with the stored bits for
an uncorrectable half) and each byte write its response, and applies the
injected mask to the code word it keeps. Every other halt, DMA channel 0
also moves a row of 64 bytes, most often over a flipped half, from the DTCM
to system memory. The model gives the first word with an uncorrectable half,
at which the channel must stop with cause DATA_ERROR and that word's
address, and the data of the words before it. No word from the failing one
on may reach system memory, and a word before it may be missing only in a
row that stopped, because the burst that carries the failing word is not
issued. One halt in five turns CHECK off or on again through the host, and
the model follows. The QPP start-value table and the handler's save words
are never flipped, because the generator's plan for the engines needs the
table as written, also while CHECK is 0. Before CHECK goes off and at the
end, the bench reads every half that the model repaired from the SRAM model.
One whose write-back was dropped, which section 9.3 allows while the entry
is full, keeps its old word in the model too. At the end every stored code
word of the DTCM must be the model's, ``SYS_ECC_STATUS`` must show the
corrected and uncorrectable reads the model saw, at least one corrected and
one uncorrectable read must have occurred, and with CHECK at 0 the registers
and the whole DTCM are compared with the model.

In the last ``make test``, the six runs took 184 DATA_ERROR entries, 18 of
them with a choice of TVAL, and found 2 dropped write-backs. The failing
accesses were 27 scalar loads, 121 VLD, 3 VLDQ (seeds 715 and 813), 31
partial stores, 4 VSTQ (seeds 716 and 813) and no merged request, and each
of their entries was held to the bound. The host made 416 reads and 104
injected writes, and 64 of its accesses were refused with SLVERR as the
model expected. Of 49 DMA rows, 14 stopped with DATA_ERROR. Two deliberate test bugs in copies of the RTL were run
against the six runs (before the host accesses at the halts were added), and
each failed all six: the LSU taking the failing
half of the highest bank, which the model found as a wrong TVAL, and an
uncorrectable old half written by the merge, on which
``a_uncorrectable_kept`` fired before the model's compare.

``ecc_model`` leaves out the following:

* A failing merged request, which no seed produced.
* An access with IE at 0: the handler reads no flipped half, so the stop
  path of the scoreboard is not exercised. The directed tests cover it.
* A CHECK change while the core runs. A change under traffic meets accesses
  in flight whose grant cycle the model does not know, so CHECK changes
  only at halts.
* The injection register for the core and the DMA, DMA descriptor reads,
  DMA writes into the DTCM, ``SYS_ECC_COUNT`` and the log, which the model
  does not follow. Write-backs are followed only through the SRAM models
  while the core is halted.

The bank checker ``cas_dtcm_bank_chk`` runs in every DTCM, DMA and top-level
run. It decodes each write-back's read again by itself and asserts that a
write-back goes only into an unrequested and unheld bank cycle, only with the
corrected word of its read and never after a newer write to its half, that a
half overwritten whole is never read, and that an uncorrectable old half of
a partial write is not written. The log checker ``cas_dtcm_ecc_chk`` asserts
the priority rule of the log, the sticky bits and the use of the injection
only while armed. Each checker was seen to fire on a deliberate test bug in
a copy of the RTL (the write-back with the idle condition removed, and with
the load-cycle compare removed).

Fifteen mutant rows were drawn from the lines that the SECDED work added or
changed (``mutants/draw.py --since``), eight in the DTCM and seven in the LSU,
the commit stage, the host port, the register bus and the DMA, and committed
before their first run. The outcomes of ``make mutants`` on them are listed
below.

=====  ====================================  ==================  ===========  ==========================
Row    Fault                                 Test                Outcome      Seen
=====  ====================================  ==================  ===========  ==========================
M064   Count saturation condition inverted   dtcm_ecc            killed       Count out of its bounds
M065   Log load inverted                     dtcm_ecc            killed       ``a_log_keeps_*`` failed
M066   CHECK written by any register write   dtcm_ecc            killed       Wrong read data
M067   Write-back entry loaded inverted      dtcm_ecc            killed       ``a_wb_loaded`` failed
M068   Host error flags stuck at 1           dtcm_ecc            killed       Wrong ``rerr``
M069   Every error register access refused   dtcm_ecc            killed       CHECK write refused
M070   Injection select without the owner    dtcm_ecc            build error  Left the table
M071   Write-back word stuck at all ones     dtcm_ecc            killed       ``a_wb_corrected_word``
M072   Merged read halves ANDed              top_ecc_core        killed       LSU checker
M073   Readback without a valid slot         top_ecc_core        killed       LSU checker
M074   Stop flag of the trap request at 0    top_ecc_rett_fault  killed       Cycle watchdog
M075   Pending stop dropped                  top_ecc_step        killed       No fault state
M076   Host beat done in every cycle         top_ecc_host        killed       Cycle watchdog
M077   No page refused for user mode         sys_regs            killed       User MPU page access
M078   DMA error address ANDed with base     top_ecc_dma         killed       Wrong ``ERR_ADDR``
=====  ====================================  ==================  ===========  ==========================

M074 first survived, because the same test left a DATA_ERROR pending from its
first case, so the RETT case stopped the core through an interrupted handler
with IE at 0. A core reset now drops it, and the RETT case checks the fault
address. M077 first survived ``sys_regs``, whose SYS slave refuses user
accesses itself, and the test now also makes user accesses to the MPU, DMA
and error register pages. The 14 killed rows are live.

M098, written by hand, resets the UNCORRECTABLE bit of the log to 1. Only a
read of ``SYS_ECC_INFO`` before the log's first error after a reset can
show it, which ``ecc_registers``, ``ecc_host`` and ``dtcm_ecc`` make. It is
killed by ``top_ecc_registers`` and is live, and ``top_n_ecc_registers``,
``top_ecc_host`` and ``dtcm_ecc`` were seen to fail on it too.

``dtcm_ecc`` also reads one corrected half in every cycle for 65,552 cycles,
which leaves the bank no idle cycle for the write-back, and requires the
count to saturate at 0xFFFF.

The following is not covered yet: a CHECK change while the core runs that
the model judges (``ecc_check_toggle`` judges only the entries it causes).

3.15 Instruction cache
----------------------

The instruction cache (Interface Specification, section 10) is checked on a
bench of its own, by a bounded proof with a simulation copy, by the bound
checkers of the cache and the system-bus merge, and at the top level in both
builds against the ISA model, which fetches from the system memory model
while ENABLE is 1 and raises FETCH_ERROR for a line that the model marks as
failing.

The unit bench ``dv/icache`` drives the cache as the line fetcher does: F1
looks up a window when the cache does not hold it, F2 retries a window with a
needed line missing, and a flush drops the request. Its slave takes requests
at random, returns four beats after a random latency, and fails a random beat
of one read in ten, ending the burst early in half of those as the AHB bridge
does. Each line of the pool holds data made from its address and a version.
A change of a line is followed by an invalidation of that line or of all
lines, and until the invalidation has taken effect either version may be read.
Every line that F2 takes must hold one of the versions it may hold. The tests
are listed below.

========================  ==========================================================
Test                      Content
========================  ==========================================================
``icache_random``         32 lines over four sets of each half, so two ways overflow,
``icache_random_b``       windows and single lines, 400 rounds of changes with
                          invalidations of one line and of all, and fetcher flushes
``icache_counters``       One demand and its prefetch, then three window hits, the
                          exact counts, and each counter cleared alone
``icache_core_reset``     30 core resets with both slots reading behind a slow slave,
                          every line changed under each reset, so an old answer taken
                          for a new read shows
``icache_hold``           A slave that stops for 3,000 cycles, at most two reads out
``icache_mpu``            MPU changes under random fetch, made only when no refill is
                          pending as the MPU's drain rule requires, and any read of a
                          denied line fails
``icache_replace``        Three lines of one set and half, where the least recently
                          used line is replaced and the recent one kept
========================  ==========================================================

The proof ``formal/icache/cas_icache.sby`` runs the cache at two sets with a
tracker (``cas_icache_track``) that follows one line through its refills on
the bus. A clean refill of the line that no invalidation or core reset covered
after its request was taken sets the expected contents, and an invalidation
or core reset clears them. Every line that F2 takes from the cache, hit or
forward, must be present in the tracker and match it. Lines come from 16
external lines and four bits of each beat are free. The bounded check runs to
depth 20, and its cover task must reach, within depth 18, a hit in each way of
a set of each half while the other way holds a valid line, a forward from a
line buffer, an invalidation of one way beside a valid other way, and an
invalidation while a read is on the bus. A separate task checks the LRU
victim to depth 27. The Formal Properties document, section 1.6, lists the
tasks, the cover points and six planted bugs (deliberate test bugs applied to
a copy of the RTL by ``formal/planted.py``), among them the F2 select of way 0
for a hit in way 1, an LRU that always picks way 0 and an invalidation of the
wrong way; each fails the proof. The tracker and the LRU check, bound into
the unit bench, also run under the simulator in ``make formal`` on
``icache_random``, ``icache_core_reset`` and ``icache_replace``.

The top-level tests are listed below. Each runs in build M and, as
``top_n_...``, in build N.

==============================  ====================================================
Test                            Content
==============================  ====================================================
``top_icache_timing``           A program of single, nested and masked-tail loops
                                with a 64-bundle body, run from the ITCM and then
                                twice from system memory at the same offset within
                                64 bytes. Every commit of the warm run must fall in
                                the cycle of the ITCM run
``top_icache_miss``             The same program from a cold cache with a slave of
                                fixed latency and no other traffic. Each wait for a
                                single line, from the cycle a hit would have reached
                                F2 to the cycle its window enters the fetch queue, is
                                judged against L + B + 4, where L is measured on the
                                bus: from the accepted AXI read to its first beat in
                                build M, from the AHB address phase to the first data
                                beat, wait states included, in build N
``top_icache_miss_prefetch``    A branch from line n to a line of the half that the
                                prefetch of n + 1 holds, with a slave of fixed latency
                                and no other traffic. The demand's delay over a hit
                                is judged against 2 (L + B) + 4
``top_icache_stale``            A line changed in system memory still runs its old
                                code until ``ICACHE_INV_ADDR`` names it
``top_icache_errors``           FETCH_FAULT with ENABLE at 0, FETCH_ERROR from a
                                failing line, and a failing line only read ahead
``top_icache_fault_order``      Bundles that start in a failed line and run into a
                                denied line, that start in a denied line and run into
                                a failed one, and that start in a good line and run
                                into each: the cause and TVAL of every trap against
                                the model (FETCH_ERROR for a bundle that starts in a
                                failed line, whatever follows)
``top_icache_wait``             A refill held for 4,000 cycles, an interrupt taken in
                                place of the awaited bundle with its latency measured,
                                and a debug halt during the next wait
``top_icache_disable_handler``  An ITCM handler clears ENABLE under an external loop
                                held in the loop buffer, and the next bundle raises
                                FETCH_FAULT
``top_icache_core_reset``       A core reset with refills out behind a slow slave,
                                new code at the same address, and a restart at once
``top_icache_block_reset``      A block reset in a refill, the registers read right
                                after it, and the program run again
``top_icache_dma``              The full DTCM load of ``top_dma_load`` with the
                                program in system memory, judged by the same wait,
                                share and outstanding-read rules
``top_icache_region_end``       Code up to the end of an executable region, with a
                                memory model that fails any refill of the line past it
``top_icache_mpu_wait``         A branch to a line whose odd slot holds a prefetch
                                whose data the memory model holds, with the even line
                                of the redirect window warm. The host then shrinks the
                                executable region to exclude the awaited line. The
                                write must wait for the held refill in both builds.
                                The demand must raise FETCH_FAULT, and the memory model
                                fails any refill of a line outside the region issued
                                after the write
``top_icache_mpu_refill``       A jump to external code whose refill the slave takes
                                and holds for 300 cycles, and a host MPU write 5 to 60
                                cycles (from the seed) after the refill was taken. The
                                write must not be answered while the slave holds the
                                refill, must be answered OKAY once it lets it go, with
                                no refill outstanding, and the run must match the model
``top_icache_inv_line``,        An invalidation of one line, or of all lines, while
``top_icache_inv_all``          the refill of the awaited line is held on the bus. The
                                line must be read a second time
``top_icache_disable_host``     The host clears ENABLE under an external loop held in
                                the loop buffer. The scoreboard stops at the write, and
                                a bundle of the body must raise FETCH_FAULT within 300
                                cycles, where the buffer would replay for 16,000
``top_icache_wait_error``       A load of an uncorrectable DTCM half in the bundle of
                                the jump to external code, whose refill is held. The
                                DATA_ERROR must replace the awaited bundle, judged from
                                the trap registers with the scoreboard off
``top_icache_random``,          Random programs of the default mix run from system
``top_icache_random_b``         memory while the host invalidates all lines or one
                                line of the program at random times
``top_icache_random_dma``       The same beside all four DMA channels and a slave of
                                30 to 60 cycles, where build M must reach eight DMA
                                reads outstanding beside the refills
``top_icache_random_calls``,    A random program of the default mix, 500 units, in
``top_icache_random_calls_b``   two parts, one in the ITCM and one in system memory,
                                which jump to each other at random. Both parts also
                                jump to a denied line between two executable regions,
                                to a bundle whose second syllable lies past the end of
                                the first region, and to a line whose refill fails,
                                whose traps the handler turns into returns; call a
                                routine whose next line fails and is only prefetched;
                                and invalidate lines. The ITCM part clears ENABLE
                                around a jump to external code and sets it again, and
                                the external part clears ENABLE itself and returns
                                through the fault into the ITCM. The host invalidates
                                lines, or halts the core, steps it one to three
                                bundles and resumes it, at random times. The memory
                                model fails any refill of a line outside the regions.
                                The run must switch parts at least 10 times, step at
                                least once and raise both FETCH_ERROR and FETCH_FAULT
``top_icache_random_calls_dma`` The same beside all four DMA channels on the system
                                master, started once the program has opened their
                                system memory in an MPU region, with a slave of 20 to
                                60 cycles
``top_icache_random_calls_irq`` The same with the interrupt prologue and handler of
                                the generator, which also take the faults, while the
                                bench raises the external lines at random times
==============================  ====================================================

The memory model of the top-level bench checks every request: the DMA reads
and writes with IDs 0 to 3 and protection 0b000, a refill reads one aligned
line with ID 4 and an instruction protection, an AHB refill is an INCR8 burst,
and at most two refills are outstanding. It answers a failing code line with
an error on every beat, so that the model can predict FETCH_ERROR whatever the
cache has read ahead.

The first runs of ``top_icache_random_calls`` stopped on the cycle watchdog
in build M: a jump to a failed line whose next line also failed left the
fetcher reading the two lines in turn without end, because a failed line
stayed in its slot for one cycle only and the two never sat in their slots
together. A failed line now stays in its slot until the slot is reused
(Cascais-DSP Interface Specification, section 10.6). Mutant M096, which keeps
good lines in their slots as well, fails the checker ``a_one_copy`` in that
test.

The checker ``cas_icache_chk`` holds the covergroup ``icache_cg``, sampled in
every cycle out of block reset, with one bin for each of these events: a hit
in the even half and in the odd half, a demand refill started in each half,
both lines of a window missing, a prefetch started, a lookup of a line whose
refill is in flight, an invalidation of a refill in flight, a failed refill,
a core reset with a refill in flight, and a redirect of the line fetcher
while it waits on a refill. The unit bench hits all of them.

The cases that are not covered yet are listed under the README's known issues.

4 Cover points
==============

The covergroups below are sampled for every bundle that the model commits or
traps. Verilator reports them in the coverage database (``--coverage-user``),
and no test asserts on ``get_coverage()``.

==============  ===================================================================
Covergroup      Bins
==============  ===================================================================
bundle_cg       Syllable count 1 to 5, slot mix (the 23 combinations the steering
                rule allows; the 8 with LS1 but no LS0 are ignore bins), tail mask
                of 1 to 8 lanes, loop-back, count crossed with loop-back
trap_cg         Cause codes 1 to 9
loop_cg         Element mode crossed with counts 0, 1, 5, 8, 13 and others
access_cg       Address bits 3:0, bank, size, load or store, size crossed with
                alignment (misaligned accesses are sampled from the bundles they
                make trap), store crossed with bank
hazard_cg       Distance from the last write of a source register, 1 to 8 and
                further, scalar or vector, crossed
irq_cg          Source of each interrupt entry (0 to 24), stack depth after the
                entry (1, 2 and 3)
irq_context_cg  Condition met by an entry: none, fault in the replaced bundle
                (sampled when it faults after the return), loop-end bundle, masked
                tail iteration, refusal scenario, hold scenario, WFI wake (also a
                WFI with IE clear that wakes), within 8 cycles of a TVEC change
nest_fault_cg   Cause NEST_FAULT (code 10)
==============  ===================================================================

5 Corner cases
==============

The corner cases of the requirements and the findings of the design review are
mapped to tests below.

======================================================  ===========================================
Case                                                    Test
======================================================  ===========================================
Trip counts 0 and 1, nested loops ending on one bundle  loops, loop_sweep (M and N)
Interrupt inside a masked tail iteration                irq_tail_itcm, irq_tail_buffer (M and N)
MPU reprogramming while a DMA channel is in flight      dma_mpu_reprogram (M and N)
Unaligned load crossing into a denied region            mpu, mpu_sync (every 2-byte offset)
Metrics pinned at saturation across normalization       turbo
Review 1, refused DTCM request under saturation         dtcm_refusal, with host load on one bank.
                                                        Load from the DMA is not covered
Review 2, element counts 0, 1, 5, 8, 13 and by MMIO     loops, loops_host
Review 3, MPU shrink and loop-register read             mpu, loops, mpu_sync (shrink of the next
                                                        bundle and of the next load, trap-vector
                                                        write followed by a trap), irq_tvec
                                                        (followed by an interrupt)
Review 4, loop-buffer tags on privilege and domain      lbuf_tags (M and N)
Review 4 and 5, interrupts in buffered loops            irq_tail_buffer, random_irq. Whether the
                                                        body was replayed from the loop buffer is
                                                        not observed
Review 6, MPU write with DMA in flight                  dma_mpu_reprogram (M and N)
Review 7, masked tail store at a region limit           mpu, mpu_sync (1 to 7 lanes)
Review 8, turbo kernel cycles per bit                   Not covered here
Review 9, outstanding DMA transfers                     Not covered here: 8 reads but 3 writes seen
Review 10, overlapping LS0 and LS1 accesses             ls_modes, host_traffic, ls_overlap (under
                                                        host load, wait bound of LS0 and the host)
Review 11, zero-overhead outer loop-back                loop_overhead
Review 13, control write behind an older store          dma_store_order (M and N)
                                                        without DMA or host load on the bank
Review 14, DMA descriptor completion                    dma_done_irq, status and interrupt only
Review 15, host access with the core on the bus         regbus_starve
Review 16, MPU write and DTCM access in one bundle      traps, random, random_mpu, mpu_sync
Review 17, host ITCM write and the loop buffer          lbuf_tags (M and N), a body bundle and the
                                                        bundle after the loop patched while the
                                                        core waits between two runs
Review V2, VVACS banks not aligned to 4                 vvacs_steps, vvacs_random (M and N)
Review V3, VVACS sources at distances 1 to 3            vvacs_hazards, vvacs_irq, vvacs_ls (M and N)
Review Q1, QPP engine reloaded on a flush               qpp_flush_branch, qpp_flush_rett,
                                                        qpp_flush_trap, qpp_step, qpp_debug_write
                                                        (M and N), qpp_random_irq, and the QPP
                                                        syllables in branch shadows of every
                                                        random test (``qpp_skip_cg``)
Review Q2, VEXTR in V0                                  vextr_v0, qpp_random (M and N)
Review Q3, E not 0 and lane-varying H                   qpp_flush_branch (K = 1,008), qpp_random
                                                        (cover points of section 3.11)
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
#. Every LOOPI loop, and every LOOPR whose count is written at the distance
   of the ISA specification (section Setup of Hardware loops) or further, must
   cost no cycle. The one-cycle costs that the ISA specification (section
   Timing) lists for loops of no trips are not allowed, because the
   requirements give zero cycles of loop overhead for nested inner loops with
   no exception. A LOOPR whose count is written closer may cost exactly the
   figure listed there for a count of 0 (4 cycles), a masked tail in the first
   two bundles after the setup (5) or an exit there (4), and otherwise up to 2
   cycles when it has three trips or fewer.
#. The interrupt latency of ISA section 9.5 is counted in cycles from the
   one that the sampling edge starts up to and including the cycle in which
   the handler's first bundle is in EX2. Counting edges after the sampling
   edge instead gives one cycle less.
#. A WFI in the bundle that ends a loop body saves the next bundle to
   execute, not the fall-through address. No test places a WFI there.
#. A WFI single-stepped or interrupted by a debug halt does not wait again
   after the resume.
#. A DTCM request that only writes has ``rd`` clear. Two halfwords in the two
   32-bit words of one bank word share a bank word, so the merge rule of the
   Microarchitecture (section Memory path) makes them one request, although
   the ISA specification (section Viterbi decode kernel) speaks only of the
   two halves of one word.
#. A VFFT4 that reads a pair written by the VFFT4 two bundles before must not
   stall, as the latency table of ISA section 10.1 gives, although that
   section is informative. ``vfft4_hazards`` fails on such a stall.
#. A VEXTR in V0 whose lane is disabled writes nothing, as the ISA states for
   VEXTR in V1, and still counts as a write of ``rd`` under rule 4.
#. A QPP setup or readback beside a faulting syllable of the other
   load-store slot changes nothing, as any syllable of a faulting bundle.
#. An MPU region holds the window when the granule of BASE is not below the
   region's base and the granule of ``BASE + 8K - 7`` is not above its limit,
   the same granule rule as for the bytes of any other access.

7 Status
========

The model self-test (``model_selftest``) passes with 4,330 checks, including
40 generated programs of the default mix (8,256 bundles) in which the 211
planned traps and no others were taken, the one QPP fault placed in a branch
shadow lying on a path that was not run, and 25 known-answer checks of the
IRQ page, the priority stack, interrupt entry, NEST_FAULT, WFI and the core
reset of the controller. Before the RTL top existed, the bench was run
against a behavioural stand-in that executes the model behind the same ports. That run
proves only the bench's own plumbing, and a fault planted in the stand-in's
trace was caught by the scoreboard.

Every top-level test runs in ``make test`` against ``cas_top_m`` and
``cas_top_n``. In the last run every test of sections 2 and 3 passed on both
builds except ``loop_overhead``, which is listed as a known failure, and
``loop_sweep`` (section 7.3). The nest of ``loop_overhead``
with an inner body of 1 bundle took 33 cycles for 23 bundles, against the
target of 0 overhead cycles, while the bodies of 8 and 64 bundles took no extra
cycle. Each failure has been handed over as a short case.

The interrupt tests of section 3 up to ``irq_latency`` and ``random_irq``
were run on both builds with the test runner of ``make test``, together with
every other top-level test and the model self-test (87 tests), and all of
them passed. The unit benches of the list were not part of that run. The
tests from ``irq_user`` to ``irq_latency_internal`` were added later and run
on both builds with the same runner, together with ``top_irq_sources``,
``top_irq_nesting`` and both smoke tests (16 tests), and all of them passed.
The measured figures are listed below (tests ``top_irq_latency``,
``top_irq_wfi``, ``top_irq_refusal``, ``top_irq_hold``, ``top_irq_fault``,
``top_irq_latency_internal``, ``top_irq_mpu_hold`` and ``top_irq_clear_race``
with their build N twins).

==========================================================  ======  ======  ======
Figure                                                      M       N       Target
==========================================================  ======  ======  ======
Interrupt latency, six rounds each (cycles)                 8       8       8
Interrupt entry after the sampling edge (cycle)             3       3
Next bundle after a WFI woken with IE clear (cycle)         9       9
Entries within 8 cycles of a waiting request, of 30         29      30
Entries replacing the held control write, of 30             9       2
Entries replacing a faulting bundle, of 15                  3       3
Core doorbell latency, eight rounds each (cycles)           7       7       7
Entries replacing the held MPU write, of 40                 16      29
W1C attempts with the event first, of 80                    25      38
W1C attempts with the W1C first, of 80                      43      30
W1C attempts not ordered by the bench, of 80 (bit set)      12 (5)  12 (6)
==========================================================  ======  ======  ======

7.1 DTCM load target
--------------------

The requirement allows no requester a wait above 8 cycles while both load-store
slots, the four DMA channels and the host load the DTCM. ``dma_load`` runs all
of them together, with gathers and scatters in both slots, and ``dtcm_load``
the load-store slots and the host alone, without them.
``arb_skewed`` runs ``dma_load`` with ``SYS_ARB_WEIGHT`` set to 15, 15, 1 and
1 (LS0, LS1, DMA, host), so that the bound of the DMA and the host rests on
urgency rather than on round-robin turns. The longest waits counted by the
arbiter monitor are listed below (``make test``, tests ``top_dma_load``,
``top_n_dma_load``, ``top_arb_skewed``, ``top_n_arb_skewed``,
``top_dtcm_load`` and ``top_n_dtcm_load``). The arbiter's own ``wait_cycles``
gave the same values.

==========  =====  ====  ====  ===  ====
Test        Build  LS0   LS1   DMA  Host
==========  =====  ====  ====  ===  ====
dma_load    M      3     4     5    5
dma_load    N      3     5     5    5
arb_skewed  M      3     4     6    6
arb_skewed  N      3     5     5    6
==========  =====  ====  ====  ===  ====

Every inner loop of ``dma_load`` holds four more bundles, one for each slot
and kind (VLDQ or VSTQ in LS0 or LS1), in a random order. An access in LS1
follows a readback of the other engine, and an access in LS0 has one beside
it in half of the bundles. Q0 walks the interleaver of K = 1,008 (f1 = 55,
f2 = 84) and Q1 that of K = 1,024 (f1 = 31, f2 = 64), from random start
indices, in windows that no other access of the program reaches. The scatter
of LS0 enables every lane, and the other three use random predicates with
some but not all lanes enabled. The arbiter monitor logs every LS grant, and
the test groups the banks of one request by port and bundle. It fails unless
each slot made gathers and scatters, every one of them took exactly one bank
for each enabled lane, and some scatter took all eight banks. Each bank of a
scatter costs two bank cycles, because a halfword write is a
read-modify-write. The requests are listed below (``make test``, tests
``top_dma_load`` and ``top_n_dma_load``), with the lanes each enabled and
the longest wait counted by the monitor.

=====  ====  =======  ========  =====  ===========
Build  Slot  Kind     Requests  Lanes  Wait
=====  ====  =======  ========  =====  ===========
M      LS0   VSTQ     3,000     8      3
M      LS0   VLDQ     3,000     2      2
M      LS1   VSTQ     3,000     6      3
M      LS1   VLDQ     3,000     6      2
N      LS0   VSTQ     3,000     8      3
N      LS0   VLDQ     3,000     4      2
N      LS1   VSTQ     3,000     7      2
N      LS1   VLDQ     3,000     3      3
=====  ====  =======  ========  =====  ===========

In ``dma_load`` every channel owns its descriptor and 2 KiB of DTCM rows, so
the monitor assigns each DMA bank cycle to a channel by its address. The window
opens 2,000 cycles after the RESUME and lasts 10,000 cycles. Each channel runs
a descriptor that names itself as the next until it is aborted after the
window, and it must be granted in every tenth of the window. The expected share
of a channel is its weight divided by the sum of the weights of the busy
channels, which are all four here. The limit is 10 percent of the share. The
test also fails when a DMA bank cycle lies outside every channel's range, when
the probed channel differs from the owner on any grant, or when LS0, LS1 or
the host is not granted in the window. The bytes moved on the system bus are
printed only.

The shares are listed below (``make test``, tests ``top_dma_load`` and
``top_n_dma_load``).

=======  ======  ======  ===============  ========  ===============  ========
Channel  Weight  Target  Bank cycles (M)  Dev. (M)  Bank cycles (N)  Dev. (N)
=======  ======  ======  ===============  ========  ===============  ========
0        1       0.100   637              -0.2 %    332              -0.2 %
1        2       0.200   1,280            +0.3 %    668              +0.5 %
2        3       0.300   1,899            -0.8 %    1,000            +0.3 %
3        4       0.400   2,564            +0.5 %    1,325            -0.4 %
=======  ======  ======  ===============  ========  ===============  ========

The DMA took 6,380 of the 10,000 bank cycles in build M and 3,325 in build N.
The largest deviation was 0.8 percent (channel 2) in build M and 0.5
percent (channel 1) in build N. In ``arb_skewed`` it was 0.5 percent (channel
2) in build M and 1.7 percent (channel 0) in build N.

``dma_share_skewed`` gives the weight of 15 to each channel in turn, against
three channels at 1, under the same core load and single host words.
Channels 0 and 2 move data to system memory and channels 1 and 3 into the
DTCM. With descriptors of 16 KiB a descriptor's end, where a channel waits
for its last transfers, falls outside most windows; with descriptors of 2 KiB
(8 rows, ``+skew_rows=8``) it comes about every 500 cycles for the channel at
15 in build M. Every channel's share is judged. The shares are listed below (``make
test``, tests ``top_dma_share_skewed``, ``top_n_dma_share_skewed``,
``top_dma_share_skewed_short`` and ``top_n_dma_share_skewed_short``), as the
bank cycles of the channel at 15 and its deviation, and the largest
deviation of the three channels at 1.

===========  ===========  ================  ==========  ===========  ================  ==========  ===========
Descriptors  Weights      At 15 (M)         Dev. (M)    Others (M)   At 15 (N)         Dev. (N)    Others (N)
===========  ===========  ================  ==========  ===========  ================  ==========  ===========
16 KiB       15, 1, 1, 1  5,697             +0.1 %      -0.9 %       2,660             +0.1 %      -0.6 %
16 KiB       1, 1, 15, 1  5,651             +0.0 %      -0.2 %       2,621             +0.3 %      -3.6 %
16 KiB       1, 15, 1, 1  5,732             +0.0 %      -0.8 %       2,903             -0.1 %      +3.2 %
16 KiB       1, 1, 1, 15  5,692             -0.4 %      +1.9 %       2,880             -0.3 %      +3.8 %
2 KiB        15, 1, 1, 1  5,279             +0.2 %      -0.9 %       2,640             -0.9 %      +5.3 %
2 KiB        1, 1, 15, 1  5,261             -0.0 %      +0.3 %       2,681             +0.8 %      -5.3 %
2 KiB        1, 15, 1, 1  5,238             +0.2 %      -2.4 %       2,893             -1.0 %      +4.8 %
2 KiB        1, 1, 1, 15  5,225             -0.3 %      +1.9 %       2,908             -0.4 %      +4.8 %
===========  ===========  ================  ==========  ===========  ================  ==========  ===========

The largest deviation was 1.9 percent (M) and 3.8 percent (N) with
descriptors of 16 KiB and 2.4 percent (M) and 5.3 percent (N) with 2 KiB.


The ``dtcm_load`` figures are listed below.

=======  ======  ====  ====  ===  ====  =====================================
Build    Cycles  LS0   LS1   DMA  Host  Host bursts (write and read)
=======  ======  ====  ====  ===  ====  =====================================
M        37,620  2     3     0    4     660 and 658
N        42,067  3     4     0    4     694 and 693
=======  ======  ====  ====  ===  ====  =====================================

Under the same load ``dtcm_refusal`` saw longest waits of 3 (LS0), 4 (LS1) and
3 (host) cycles, and ``ls_overlap`` 2 (LS0), 0 (LS1) and 3 (host) cycles. LS1
never waited in ``ls_overlap`` because every one of its accesses shares a word
with the LS0 access of its bundle. A probe run with every ``SYS_ARB_BOUND`` at
63 and weights of 15 for LS0 and the host raised the longest LS1 wait to 7
cycles and no further.

In ``qpp_scatter_traffic`` the scatters of Q0 are told from the other
writes of their window by their byte enables, and the requests of the next
bundle by the EX3 entry count. The test fails unless at least 30 scatters
were made, one of them waited for its banks, and one bank of the next bundle
waited behind a scatter. Every wait must stay within 8 cycles, and the
scoreboard and the final compare check the words that the scatter, the
halfword store and the VST share. The figures are listed below (``make
test``, tests ``top_qpp_scatter_traffic`` and ``top_n_qpp_scatter_traffic``).

=====  ========  =======  ===========  =======  =======  ====  ====  ===  ====
Build  Scatters  Waited   Next banks   Waited   Longest  LS0   LS1   DMA  Host
=====  ========  =======  ===========  =======  =======  ====  ====  ===  ====
M      59        18       118          30       2        2     3     3    2
N      60        11       120          20       2        2     3     3    3
=====  ========  =======  ===========  =======  =======  ====  ====  ===  ====

The deliberate test bugs below were each applied to a copy of ``rtl/``, never
to the design, and run in build M. The monitor column gives the longest wait
it counted, and the counter column the largest ``wait_cycles`` value.

===  ===========================================  ==============  ========  ==============================
Bug  Change in the copy                           Monitor         Counter   Outcome
===  ===========================================  ==============  ========  ==============================
A    The wait counter clears on any grant, so     DMA 7           1         ``dtcm_load`` and ``dma_load``
     no requester turns urgent                                              pass, ``arb_skewed`` fails
                                                                            (DMA and host 11)
B    A, and a fixed order among requesters that   DMA 8           1         ``dtcm_load`` and ``dma_load``
     are not urgent                                                         pass
C    The host is granted only after 12 cycles     DMA 15          7         ``dtcm_load`` and ``dma_load``
     of waiting, and the counter output is                                  fail on the bound
     halved
D    The host port is also granted with every     none            none      ``dma_load`` fails on one
     DMA grant                                                              owner a bank
===  ===========================================  ==============  ========  ==============================

These runs predate the gathers and scatters of ``dma_load`` and were not
repeated with them. With the earlier watch, which judged the arbiter counter,
C passed ``dtcm_load``. Bugs A and B show that the reset weights keep every
wait of ``dtcm_load`` and ``dma_load`` within 8 cycles even without urgency,
so only ``arb_skewed`` exercises the urgency path.

7.2 Known weaknesses
--------------------

The following limits of the bench are known:

* ``dtcm_wrr_change`` changes the arbiter weights in 16 phases while all four
  requesters keep their traffic. In one wait that spans a change it allows a
  requester its credit left from before the change, at most the smaller of
  its old and new weight, beside a round of its new weight. The bound was
  reasoned from the credit cut, not proved; the arbiter without the cut
  exceeds it, and the runs reached up to four grants above the new weight.

* The Instruction Set gives no issue cycle for an illegal bundle, and no
  test checks it. The design issues an illegal bundle without waiting for any
  operand (section 3.11). ``qpp_skip`` runs an illegal QSETB whose
  predicate is written in the bundle before, and checks only its trap.
* The proof of mutant row M061 reads the RTL through the SystemVerilog front
  end of the formal tools, not through the simulator, so it rests on that
  reading of the source.
* The load-store stand-in of the decode bench ignores the lane mask of QPP
  setups and readbacks, so the all-ones mask that decode must send for them
  (Microarchitecture, section QPP syllables and VEXTR in V0) is not checked
  there.
* The vector testbench checks the scalar result of VEXTR in V0 but not the
  rule that it writes nothing when its lane is disabled, which is decided
  outside the vector ALU. ``cas_decode_chk`` asserts that rule in the decode
  and top-level benches (section 1.6.1), and ``vextr_v0_mask`` checks it at
  the top level with lanes 0 and 6 disabled.
* The QPP checks of section 1.6.1 take the lane mask from the LSU's EX2
  register and the engine state from its committed copy. A wrong mask from
  the issue stage, or a committed copy that advanced wrongly, is seen only by
  the scoreboard through the registers, the readbacks and the debug words.
* The VEXTR checks take the predicate operand after the bypass and the tail
  mask that fetch gave the bundle, so a wrong predicate value or tail mask is
  not caught by them.
* The byte enables, banks and rows of a QPP request are judged in EX2. Their
  transfer to the DTCM port is covered by ``a_request_stable`` and
  ``a_nothing_dropped`` only.
* The coverage data merges the two slots of each per-slot cover, so it does
  not show that slot 1 reached ``c_qpp_no_lane`` or ``c_qpp_scatter``.
* In the random tests no access sits in a loop whose trips the generator
  does not know, unless its engine is sure to pass (section 3.11).
  ``qpp_skip`` and ``qpp_loop`` cover skipped syllables and loops with fixed
  programs as well. Each skipped shadow there is three bundles of one
  syllable, no loop count comes from a load, and no loop that holds an access
  is interrupted, halted or stepped.
* In ``qpp_irq_setup`` the line entries fall where the design takes them,
  and only the round without a gap placed one between the QSETB and the
  gather (section 3.11). A design that took entries at another distance from
  the ``IRQ_ENABLE`` write would move that hit to another round or leave no
  round hitting, which fails the test without a design fault. Only the WFI
  round places the entry exactly. ``qpp_halt_setup`` writes only BASE of Q1
  over the debug port between the QSETB and the gather, and steps over one
  such gather only.
* ``host_traffic`` and ``reset_block_traffic`` make no QPP accesses, because
  they load no memory above the data area.
* After a branch label or a loop body the generator may hold an engine only
  as sure or lost (section 3.11). It then places no faulting access on that
  engine until its next setup.
* No loop body holds a QPP setup, a faulting QPP access or an illegal QPP
  bundle. No branch shadow holds an illegal bundle, a hardware loop or a
  planned fault other than a QPP fault or TRAP.
* The bins of ``qpp_skip_cg`` are taken from the program words between a
  taken branch and its target. Whether fetch had read the skipped bundles, or
  how far they went down the pipeline, is not observed.
* No QPP access runs in user mode or in a domain other than 0, and no random
  test halts the core through the debug port. Gathers and scatters meet DMA
  and host load only in ``dma_load``, ``arb_skewed`` and
  ``qpp_scatter_traffic`` (section 7.1).
* ``dtcm_load`` makes no gather or scatter. In ``dma_load`` every gather and
  scatter bundle keeps its predicate for the whole run, so each of the four
  requests always takes the same banks.
* ``qpp_scatter_traffic`` shows that scatters and the bundle after them
  waited, but the monitor does not record which requester held the bank, so
  a wait is not tied to the DMA, the host or the hold of the scatter itself.
* The tail-mask refetch bin of ``qpp_flush_cg`` is sampled on the bundle that
  the refetch rule names, not on an observed refetch, because the bench does
  not see the mask that fetch gave the bundle.
* The model, the generator's copy of the engines, the copy kept by the
  directed tests from ``vextr_v0_mask`` on and the start values typed into
  the self-test are all written from the ISA text, so a misreading common to
  them is not caught.
* The model and the DFT form of the self-test and the testbench are all
  written from the ISA text, so a misreading common to them is not caught.
* The top-level VFFT4 tests do not measure the bank conflicts of a kernel
  stage (radix-4 review finding F3).

* The halt bound of 32 cycles in ``regbus_starve`` is a choice of the bench,
  because the specification gives no figure for the drain after the register
  bus has taken the write.
* A queued register write that leaves the value unchanged may still be missing
  from the trace (section 1.2).
* The random programs place no access in a denied region, so MPU denials come
  only from the directed tests.
* In ``dma_store_order`` the host load on the descriptor's bank was light, so
  the descriptor store waited only 1 or 2 cycles.
* ``dma_mpu_reprogram`` checks the final memory only. A word checked under the
  old MPU settings and written after the MPU write took effect would not be
  seen.
* The system memory answers within 2 to 12 cycles in ``dma_load``, so at most
  3 DMA writes were outstanding. No AXI or AHB error response is given.
* The bench cannot see which bundles come from the loop buffer. The second
  pass of each ``loop_sweep`` nest and the runs of ``lbuf_tags`` rely on the
  capture rule of the Microarchitecture (section Fetch), under which a loop
  whose tags are not held is captured in its first trip. A second pass that
  was fetched from the ITCM at no cost would pass as well.
* Every change of privilege or domain goes through a trap, a RETT or a
  synchronizing write, so ``lbuf_tags`` would also pass on a design that drops
  the loop buffer on any of them. Only the third loop's patch is run with no
  such event between its capture and its patched run. The rule that only ITCM
  writes inside the captured range and MPU writes invalidate the buffer is not
  checked.
* The sweep bodies hold no load, branch or dependent vector operation, so its
  figures hold for bodies free of data hazards only.
* In ``store_merge`` the host load met few of the requests in the merge area
  (9 of 105 requests waited in build M and 12 of 109 in build N,
  ``dv/run_tests.py --only top_store_merge top_n_store_merge``). No DMA
  traffic runs beside it, and vector stores are not paired with scalar ones.
* For a load merged with a store, ``store_merge`` checks only that one request
  on LS0 covers the bank word. Its ``rd`` and ``be`` are not judged.

* The interface specification gives a request one to three banks, but a
  merged LS0 request can span more (43 grants in ``top_dtcm_load``). The
  monitor counts and prints these grants and does not fail on them.
* The specification calls only a partial write a read-modify-write. A merged
  request that reads and writes one bank is counted as one bank cycle, so the
  monitor's bank cycles of LS0 and its read-modify-write rule may miss such
  holds. The DMA shares are not affected, because DMA writes are whole words.
* An LS wait starts in EX3. Cycles a bundle spends in the skid register before
  EX3 are not counted.
* The channel probe reads an internal register of the DMA. Only tests that
  give the channels address ranges, ``dma_load`` so far, judge the share
  independently of it.
* A busy channel is shown by its STATUS after the ABORT and by a grant in
  every tenth of the window. Whether a channel had DTCM work queued in every
  cycle is not observed.

The unit benches of sections 3.3 to 3.6 have the following limits:

* The decode bench offers interrupts of random sources from a stand-in, so
  priorities, enables and the timing of the controller play no part there.
* The interrupt controller bench takes each entry itself, in place of the
  commit unit, with a constant EPC and TVAL. It judges the controller only
  through its offer, ``nest_empty`` and the register page.
* ``lsu_regbus_promise`` sends constant write data, and the read data of the
  slaves is constant and not compared, so the routing of data through the
  arbiter is not checked. Every page except the MPU page is always ready.
* ``dma_drain`` checks only that pending does not rise in the cycle after
  drain while nothing was pending. A transfer started under drain while
  pending is already high would not be seen.
* ``dma_bus_err_cancel`` checks that no transfer follows the error of its
  burst on the AHB5 bus only, in ``dma_n_bus_err_cancel``. In build M it
  checks the DTCM, the channel status and the chain that follows.
* The gate-level benches are outside the test list and run only through
  their own make targets.

7.3 Loops and the loop buffer
-----------------------------

``loop_sweep`` times 720 LOOPI cases and 1,152 LOOPR cases on each build, each
on two passes, from the commit trace. The second pass of a nest starts just
after the first has ended, so by the capture rule of the Microarchitecture
(section Fetch) its loop replays from the loop buffer, although the bench
cannot see which path was taken.

In the last run (``make test``, tests ``top_loop_sweep`` and
``top_n_loop_sweep``) both builds gave the same figures. Every LOOPR case
whose count was written closer than the distance of the ISA specification
stayed within the cost allowed in section 6. The cases outside their allowed
overhead are listed below, with the cycles of the first and second pass. The
LOOPR rows hold for plain, element and tail mode. Every other case took
exactly its bundle count. ``loop_sweep`` allows these first-pass cycles and
passes, so a new cost anywhere else in the grid fails it. ``loop_sweep_strict``
holds them to zero and is listed as a known failure on both builds.

===================================  =====  ====  =======  =====  ======
Shape                                Count  Body  Bundles  First  Second
===================================  =====  ====  =======  =====  ======
Shared-end nest, element inner       0      4     2        3      2
Shared-end nest, tail inner          0      4     2        3      2
LOOPR, counted by MOVI 3 or 6 ahead  0      31    1        2      1
LOOPR, counted by a load 5 ahead     0      31    1        2      1
===================================  =====  ====  =======  =====  ======

These are cases that the ISA specification (section Timing) lists with a cost
of one cycle. ``loop_sweep`` took 83 s (build M) and 82 s (build N) of
simulator CPU time.

``lbuf_tags`` passes on both builds. Its failing side was seen to fire in one
probe run of an earlier version of the test, not kept, in which the model
alone granted execute in every region. The scoreboard then reported the loop
start of the run in user domain 2 as a fetch fault in the design where the
model committed the bundle.
The interrupt checks have the following limits:

* Each condition of an entry (pending, enabled above the level, IE) is
  checked somewhere in the 8-cycle window, not in one cycle together. An
  entry made from a stale mix of them inside the window passes.
* DMA events are timed only between the START (or ABORT) and the bench's
  next read of a stopped channel. The latency of internal sources is
  measured only for the doorbell written by the core
  (``irq_latency_internal``), whose event is the traced commit of its store.
  The DMA_DONE pulse is not visible at the top, so its latency is not
  measured.
* The bound on an untaken interrupt counts only cycles that commit or trap a
  bundle, so a pipeline that stops committing for good is caught only by the
  cycle watchdog. The 16-cycle bound on a WFI with IE clear is the bench's
  own choice, and 9 cycles were measured (``irq_wfi``).
* Whether ``irq_tail_buffer`` ran from the loop buffer is not observed, and
  the refusal and hold scenarios are judged from ``wait_cycles`` and from the
  replaced bundle, not from a probe of EX2 or EX3.
* ``irq_clear_race`` cannot place the W1C in the cycle of the DMA event.
  Each attempt brackets the event by channel STATUS reads, so the rule is
  checked only where the order is known (event before the W1C, or after
  its response). In the attempts whose event fell inside the W1C access
  either outcome is accepted and only counted. The bracket assumes that
  STATUS shows the channel idle no earlier than the done pulse. The
  doorbell is not used, because its write and the W1C both pass the
  register bus one at a time and never meet in one cycle.
* ``irq_mpu_hold`` sees the hold only as entries at the MPU write bundle. A
  write made by a replaced bundle is caught through the region value that
  the handler loads before the bundle runs again.
* ``irq_user`` checks the domain through PDOMAIN in the handler and
  ``TRAP_DOMAIN`` at the end, not through MPU permissions of the domain.
* The host driver serves one write caller and one read caller at a time,
  so no test writes through the host while the host load runs. The
  interrupt lines of ``irq_refusal`` and ``irq_hold`` therefore fall as soon
  as their entry is traced instead of being masked and enabled again.
* ``make coverage`` has not been run since the interrupt tests were added.
  A coverage run of those 32 tests alone (the test runner with
  ``--coverage``) hit every bin of ``irq_cg``, ``irq_context_cg`` and
  ``nest_fault_cg``.

8 Coverage
==========

``make coverage`` takes the coverage files of every test of the list, known
failures included, from the run of ``make test`` (section 2), and merges them
with ``verilator_coverage``. ``dv/coverage_report.py`` then sums the
points of each source location over all instances and benches, so a line
reached in a unit bench and in the top-level bench counts once. The figures are
taken over the files of ``rtl/cas_m.f`` and ``rtl/cas_n.f``, and the checkers
in ``rtl/chk`` are left out, although the benches compile them. The report is
printed and written to ``test/report.txt`` in the build folder, beside
``uncovered.txt``, the merged database and an annotated copy of each source.

8.1 Counted items
-----------------

The two figures count the items below.

======  ======================================================================
Figure  Item
======  ======================================================================
Line    A source line of a statement in a procedural block or in a function
        or task. It is reached when any point whose statements include the
        line was reached.
Branch  Each arm of an ``if``, the ``else`` arm included when it is not
        written, each case item including ``default``, and each side of a
        ``?:`` operator in procedural code and in continuous assignments.
======  ======================================================================

The simulator places no point in a continuous assignment other than its
``?:`` arms, in a generate branch that neither build elaborates, or in some
package functions. The functions of ``cas_fetch_pkg`` are measured, while
those of ``cas_pkg``, ``cas_decode_pkg``, ``cas_lsu_pkg``, ``cas_sys_pkg`` and
``cas_vector_pkg`` carry no point. The report lists every file without a line
point.

Note that Verilator 5.052 never counts an ``if`` arm or case item whose
statement is ``return``, even when it is taken. Such points count as missed,
and the report marks them.

8.2 Pass rule
-------------

``make coverage`` fails when any of the following holds:

* the total line or branch figure is below 90 percent,
* a cover bin of any covergroup was never hit,
* a test wrote no coverage file,
* a waiver no longer reads its source line, matches no point, or matches a
  point that was reached,
* the points read from the merged database differ in number from the summary
  of ``verilator_coverage``, or the database holds an unparsed line or an
  unknown kind of point.

Default bins are left out of the cover bin count. Verilator numbers the bins
of an array bin ``x[]`` from 0 in the order they are listed, so ``mix[3]`` of
``cp_slots`` is the slot mix 6.

8.3 Exclusions
--------------

Each line of ``dv/coverage_waivers.txt`` names one point by file, line, kind
and the text of that line, and gives the reason. A waived branch also takes the
lines that only it covers. The entries are listed below.

======================  ============  =====  ==========================================
File                    Item          Kind   Reason
======================  ============  =====  ==========================================
``cas_loop.sv``         Read default  case   The two register-select bits name four
                                             registers
``cas_loop.sv``         Write         case   The two register-select bits name four
                        default              registers
``cas_host_access.sv``  Target        case   The target enum names all four values of
                        default              its two bits
======================  ============  =====  ==========================================

8.4 Results
-----------

The report of the last ``.ci/run`` (271 tests, every one with a coverage
file) gave the figures below, with the three exclusions above.

=======  =====================  =====================
Unit     Lines                  Branches
=======  =====================  =====================
common   19 of 19, 100.0%       10 of 10, 100.0%
decode   951 of 963, 98.8%      266 of 266, 100.0%
dma      702 of 720, 97.5%      270 of 289, 93.4%
dtcm     131 of 131, 100.0%     44 of 46, 95.7%
fetch    842 of 847, 99.4%      309 of 310, 99.7%
lsu      208 of 208, 100.0%     106 of 107, 99.1%
mpu      229 of 229, 100.0%     94 of 94, 100.0%
scalar   102 of 102, 100.0%     70 of 70, 100.0%
sys      428 of 431, 99.3%      206 of 209, 98.6%
vector   404 of 404, 100.0%     198 of 199, 99.5%
Total    4,016 of 4,054, 99.1%  1,573 of 1,600, 98.3%
=======  =====================  =====================

The twelve decode lines left are the bodies of the three functions in
``cas_operands.sv`` that build the wired-port masks, which run only while
the model is elaborated. All 340 cover bins were hit. Most of the other
points left are ``return`` arms of
functions, which Verilator 5.052 does not count even when they run (the weight
table of the DMA's build N pick and the AXI burst address function), and the
saturating arms of the arbiter's wait and age counters. The five fetch lines
left are one arm of the two-loop evaluation function in ``cas_fetch_pkg.sv``
(an event of the second loop while it is not active), which no test
reaches.

9 Unused memory and debug halt causes
=====================================

9.1 Random words in unused memory
---------------------------------

The fetch unit reads a two-line ITCM window and predecodes it for loops of no
trips, so it acts on the words that follow a program before any of them is
committed. In the top-level random tests (``random``, ``random_long``,
``random_mpu`` and ``random_irq``) every ITCM word outside the program and
every DTCM word above the 32 KiB data area is therefore written with a random
word before the run, through the host port as the program and the data area
are. The words come from a stream of their own, seeded by the test's seed, so
that the program and the stimulus of a seed are the same as without the fill.
The model is given the same ITCM and DTCM words.

After the run the whole DTCM is read back and compared with the model, not only
the data area and the words the program wrote. A store or any other
architectural effect of a word that is never committed then shows as a
mismatch. In ``random_irq`` the DMA buffers (``0xA000`` to ``0xAFFF``) and
descriptors (``0xF000`` to ``0xF3FF``) are written by the bench without the
model and are left out of the compare.

The random tests of the list run 14 fills in build M and 7 in build N. The
tests below were added for further fills of the plain random program.

======================  ========  =====  ==============================================
Test                    Bench     Seed   Program
======================  ========  =====  ==============================================
top_random_4            tb        105    400 random bundles, build M
top_random_5            tb        106    400 random bundles, build M
top_n_random_2          tb/n      211    400 random bundles, build N
top_n_random_3          tb/n      212    400 random bundles, build N
======================  ========  =====  ==============================================

9.2 Halt cause tests
--------------------

The two tests below check the debug rules of the Interface Specification
(section DBG page) on the halt cause. The expected causes are those of the
specification, and the next bundle and the state read back are compared with
the model.

======================  =====================================================================
Test                    Checks
======================  =====================================================================
debug_break_halt        HALT during a WFI wait with a breakpoint on the next bundle reads
                        DEBUG with DBG_PC on that bundle. Then 150 HALT requests at 0 to 24
                        cycles after RESUME in a counted loop with a breakpoint on its first
                        body bundle. A stop that the halted pin shows only after the HALT
                        write was answered must read DEBUG, also at the breakpoint, and at
                        least one such stop must land on the breakpoint. A stop shown before
                        the write began must read BREAK at the breakpoint.
debug_pc_cause          A DBG_PC write under each cause (RESET before the first resume,
                        DEBUG, STEP and BREAK) leaves DBG_STATUS as it was and DBG_PC reads
                        the written address. The core goes on from that address, which
                        overrides SYS_START_PC after the reset, and the model follows it
                        to the end.
======================  =====================================================================

Stops whose halted pin rose during the HALT write are judged only as DEBUG or
as BREAK at the breakpoint, because the cycle in which the request reached the
core is not visible at the ports.

9.3 Gate-level fill seeds
-------------------------

The SRAM models of ``dv/common/macros`` take their power-up words from one
include, ``cas_ram_fill.svh``, seeded by ``+ram_fill_seed`` and the instance
name. ``make gate-test`` runs its test once for each seed of ``GATE_SEEDS``
(1, 2 and 3 by default).

9.4 Results
-----------

The results below were measured with ``dv/run_tests.py`` on the tests named and
with ``make gate-test`` on each build's netlist from ``make synth``.

==========================================================  ======  ======
Run                                                         M       N
==========================================================  ======  ======
Random tests of the list with the fill, passed              14/14   7/7
``debug_break_halt``, passed                                yes     yes
``debug_break_halt``, HALT stops on the breakpoint judged   4       3
``debug_break_halt``, stops during the HALT write           55      65
``debug_pc_cause``, passed                                  yes     yes
``make gate-test``, SRAM fill seeds 1 to 3, passed          3/3     3/3
==========================================================  ======  ======

The two faults below were planted in a copy of the commit stage outside the
repository, each alone, and run with build M. These are deliberate test bugs.

==============================================  ====================  =========================
Fault                                           Test                  Result
==============================================  ====================  =========================
BREAK reported whenever a breakpoint matches,   ``debug_break_halt``  failed, 4 errors (every
also at a halt request                                                judged stop on the
                                                                      breakpoint read BREAK)
Cause set to DEBUG by every DBG_PC write        ``debug_pc_cause``    failed, 4 errors (RESET,
                                                                      STEP, BREAK and BREAK
                                                                      at the same address)
==============================================  ====================  =========================

The first fault leaves the WFI case of ``debug_break_halt`` passing, because a
halt in the wait takes the cause of the request by another path. Only the four
judged stops of the sweep catch it.
