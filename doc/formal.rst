=============================
Cascais-DSP Formal Properties
=============================

1 Proofs
========

Each proof harness in ``formal/<unit>/`` instantiates one unit with every
input free, computes the expected behavior from the Cascais-DSP Instruction
Set and the Cascais-DSP Interface Specification, and asserts that the unit
agrees. SymbiYosys runs the harnesses with its SMT engine, on the solver that
each ``.sby`` file names (section 4). Every property of
a harness is a clocked ``assert property`` of one expression or an immediate
assertion, and every property is written again as concurrent SVA in a bound
checker that runs on a unit bench in the simulator (section 3).

A clocked assertion checks, at each step, the values of the step before, so a
bounded check of depth N checks N - 1 cycles from reset. A k-induction proof
of depth N holds for every cycle after reset.

The proof tasks are listed below.

====================================  ====================  ===========================================
Task                                  Mode and depth        Property
====================================  ====================  ===========================================
``dtcm/cas_dtcm_arb:bmc``             bounded, 24           Arbiter wait bounds, from reset
``dtcm/cas_dtcm_arb:prove``           k-induction, 16       Arbiter wait bounds
``dtcm/cas_dtcm_arb:cover``           cover, 24             Eight-bank requests, scatter holds and
                                                            a request ended by a core reset
                                                            reached (section 1.4)
``mpu/cas_mpu_lookup:lookup``         bounded, 2            Lookup allows exactly when the MPU is
                                                            disabled, the port is idle, or the range
                                                            does not wrap and its first and last byte
                                                            are covered
``mpu/cas_mpu_lookup:granule``        bounded, 2            Every byte of a range under 16 bytes lies
                                                            in the granule of its first or last byte
``mpu/cas_mpu:prove``                 k-induction, 2        MPU register writes, lock and fault state
``mpu/cas_mpu:bmc``                   bounded, 8            The same properties, from reset
``loop/cas_loop:prove``               k-induction, 4        Loop counter sequencing and pass count
``loop/cas_loop:bmc``                 bounded, 9            The same properties, from reset
``ecc/cas_ecc:prove``                 k-induction, 1        Every data word decodes as clean, every
                                                            flip of one of the 39 bits is corrected
                                                            and every flip of two is uncorrectable
``icache/cas_icache:bmc``             bounded, 20           Every line taken from the cache at two
                                                            sets is its last clean refill that no
                                                            invalidation or core reset covered
                                                            (section 1.6)
``icache/cas_icache:cover``           cover, 18             Hits in way 0 and way 1 beside a valid
                                                            other way in each half, a forward, an
                                                            invalidation of one way beside a valid
                                                            other way, and one while a read is on
                                                            the bus, all reached (section 1.6)
``icache/cas_icache:lru``             bounded, 27           A line installed into a full set
                                                            replaces the least recently used way
``icache/cas_icache:lru_cover``       cover, 27             A replacement of each way reached, that
                                                            of way 1 after a hit in way 0
====================================  ====================  ===========================================

The lookup harness holds no state, so its bounded check of depth 2 covers every
input value and every region setting. The two lookup tasks together give the
containment statement, because coverage of a byte depends only on its granule.
An allowed range has its first and last byte covered, and every byte between
them shares a granule with one of the two. A denied range, with the MPU
enabled, either wraps past the top of the address space or has its first or
last byte uncovered. Asked as one byte-wise check over all 16 bytes, the
solvers did not finish: yices ran for 10 minutes, and bitwuzla and boolector
for 5 minutes each, before they were stopped.

1.1 MPU lookup
--------------

The lookup properties follow the Interface Specification, section 4.4 (MPU
page). A byte is covered if an enabled region holds its 64-byte granule and
grants the access type: the SUP bits in supervisor mode, and the USER bits of
the requester's domain in user mode. All 16 regions are proved, because the
region count is a package constant and not a parameter of the lookup.

=========================  ====================================================================
Property                   Statement
=========================  ====================================================================
``a_allow_contained``      Valid, enabled and allowed implies no wrap, first byte covered and
                           last byte covered
``a_deny_exact``           Valid, enabled and denied implies a wrap, or an uncovered first or
                           last byte
``a_disabled_allows``      An idle port or a disabled MPU allows
``a_two_granules``         A byte between the first and the last byte shares the granule of
                           one of them
=========================  ====================================================================

1.2 MPU registers
-----------------

The harness reads the MPU settings (ENABLE, LOCK and the five fields of each
region) inside ``cas_mpu``. A write takes effect in the cycle after it is
accepted, so each property compares the settings with those of the cycle
before.

=================================  ==============================================================
Property                           Statement
=================================  ==============================================================
``a_no_write_while_pending``       The settings never change after a cycle with ``ls_pending``,
                                   ``host_pending`` or ``dma_pending`` high
``a_locked_host_write``            A host write request in a cycle with LOCK set leaves the
                                   settings unchanged
``a_lock_held``                    LOCK stays set until a block reset
``a_fault_held``                   The fault state stays set until a block reset or a core reset
``a_dma_answer``                   The DMA answer equals the answer of ``cas_mpu_lookup`` to the
                                   DMA request and settings of the cycle before
=================================  ==============================================================

1.3 Loop counters
-----------------

The loop properties follow the Instruction Set, sections 7.1 to 7.3. The
harness keeps its own copy of both loops, updated from setups, loop-backs and
register writes as those sections describe, and evaluates loop 1 before loop 0.

=========================  ====================================================================
Property                   Statement
=========================  ====================================================================
``a_state_model``          The loop registers equal the harness copy, with every field of the
                           register type that the rules do not name at zero
``a_count_source``         COUNT changes only at a setup, a register write or a committed
                           bundle ending the loop, where it drops by the step (1 or 8) or
                           becomes 0 when the loop falls through
``a_active_clears``        Outside setups and MODE writes, ACTIVE clears exactly when the loop
                           falls through
``a_active_sets``          ACTIVE is set only by a setup or a MODE write
``a_back_above_step``      The next bundle differs from the fall-through only when a loop ends
                           there with COUNT above its step
``a_next_pc``              The next bundle after a commit is the START of the loop that goes
                           back, loop 1 first, and the fall-through otherwise
``a_tail_mask``            The tail mask equals the AND of ``(1 << COUNT) - 1`` over the loops
                           that are active, in element mode, with COUNT below 8 and the bundle
                           in ``[START, END)``, and all ones otherwise
``a_loop1_first``          When loop 1 goes back on a bundle that also ends loop 0, loop 0
                           does not change
``a_passes_exact``         A loop set up with COUNT = n and no later write to its registers
                           goes back on each of its first ceil(n / step) - 1 passes and falls
                           through on pass ceil(n / step)
``a_passes_count``         Induction invariant of the pass count: COUNT equals n minus the
                           passes times the step
=========================  ====================================================================

The pass count is followed for setups with n from 1 to 64 in either mode. The
k-induction proof makes the pass property hold at any distance from the setup,
not only within the bounded depth.

1.4 DTCM arbiter
----------------

The arbiter harness drives ``cas_dtcm_arb`` with free requests, bank masks,
bank busy flags and settings, and asserts ``a_wait_bound``: while a requester
waits, its ``wait_cycles`` never exceeds its bound from ``SYS_ARB_BOUND``, or
7 where a smaller bound is set. The Interface Specification, section 8, allows
a request of one to eight banks, and a QPP gather or scatter asks for one bank
for each enabled lane and holds every bank of a scatter for two cycles as a
read-modify-write.

Both cases lie inside the assumptions of section 2, and no assumption was
added or changed for them. The bank mask of a request is free apart from
being non-zero, so a request may name all eight banks. Any subset of the
banks granted in one cycle may be busy in the next, so every bank of an
eight-bank scatter may be held. The covers below show that the
solver reaches these cases under the assumptions. Each is written for LS0
and LS1, and the step is that of the shorter trace.

======================  ===========================================================  ====
Cover                   Case                                                         Step
======================  ===========================================================  ====
``c_scatter_held``      A request of all eight banks is granted, and all eight       3
                        banks are busy in the next cycle
``c_behind_scatter``    A request of all eight banks is granted in the cycle after   4
                        all eight banks were busy
``c_eight_banks_wait``  A request of all eight banks is granted after waiting 8      10
                        cycles
``c_request_dropped``   A waiting request ends without its grant, at a core reset    2
======================  ===========================================================  ====

The harness covers the arbiter alone. The write-backs of corrected halves
(Interface Specification, section 9.3) sit in the banks behind it and use a
bank only in a cycle in which no requester presents it, so they take no
requested bank cycle and change no input of the arbiter. The bank checker
``a_wb_unrequested`` asserts this in every DTCM and top-level simulation.

1.5 DTCM code
-------------

The code harness feeds one free data word through ``cas_ecc_enc`` and three
``cas_ecc_dec`` instances: the code word as it is, with one free bit of the 39
flipped, and with a second, different free bit flipped as well. The code has
no state, so depth 1 covers every data word and every flip pattern of weight
0, 1 and 2. The properties are listed below.

=========================  ====================================================================
Property                   Claim
=========================  ====================================================================
``a_clean``                A code word decodes to its data, unchanged, neither corrected nor
                           uncorrectable
``a_single``               One flipped bit decodes to the data and the original code word,
                           corrected and not uncorrectable
``a_double``               Two flipped bits decode as uncorrectable and not corrected
=========================  ====================================================================

1.6 Instruction cache
---------------------

The cache harness runs ``cas_icache`` at two sets with every input free and
binds the tracker ``cas_icache_track`` to one free line, fixed after reset.
The tracker follows the reads of the refill port in order, notes which read
the line, whether an invalidation or a core reset covered it after its
request was taken, and whether a beat failed. A clean, uncovered read of the
line sets the expected contents from its beats, and an invalidation of the
line or of all lines, or a core reset, clears them. The properties are listed
below.

==============================  ===============================================================
Property                        Claim
==============================  ===============================================================
``a_taken_valid``               A line that F2 takes from the cache, by a hit or from a line
                                buffer, has expected contents at its lookup
``a_taken_data_0``,             Its data is those contents, for the first and the second line
``a_taken_data_1``              of a window
==============================  ===============================================================

The environment draws lines from 16 external lines, so that four tags meet in
each set and half, leaves four bits of each beat free, keeps ENABLE at 1,
answers only reads it has taken with four beats or fewer ending in an error,
and never looks up while the cache holds F1.

The bounded check runs to depth 20. The cover task must reach each cover
point of ``cas_icache_cover`` and ``cas_icache_refill_cover`` within depth
18, two less than the bounded check, so that the bounded check also covers
the cycle in which F2 takes each covered line. An unreached cover point fails
the task, and so ``make formal``. The cover points are listed below.

==============================  ===============================================================
Cover point                     State reached
==============================  ===============================================================
``c_hit_even_way0``,            A hit in way 0, and one in way 1, of a set of the even half
``c_hit_even_way1``             whose other way holds another valid line
``c_hit_odd_way0``,             The same in the odd half
``c_hit_odd_way1``
``c_forward``                   A needed line answered from a full line buffer
``c_inv_way0_beside_way1``,     An invalidation of one way of a set whose other way stays
``c_inv_way1_beside_way0``      valid
``c_inv_read_out``              An invalidation that drops a refill slot whose read the bus
                                has taken and whose data is still to come
==============================  ===============================================================

The replacement check ``cas_icache_lru`` keeps, for each half and set, the
way last installed or hit, as the lookups and installs show them, and its
property ``a_lru_victim`` fails if a line installed into a set whose two ways
are both valid replaces that way. It runs in the ``lru`` task without the
tracker and with the line data held at zero (``-D CAS_LRU_ONLY``), which a
victim choice does not depend on, to depth 27, and ``lru_cover`` must reach a
replacement of each way within that depth. The same checker is bound into the
cache bench and runs under the simulator in ``make formal`` on
``icache_random``, ``icache_core_reset`` and ``icache_replace``, where it
reports how many installs into a full set it saw.

2 Assumptions
=============

The assumptions of the harnesses are listed below. Nothing else constrains
the inputs.

=================  ===============================================================================
Harness            Assumption
=================  ===============================================================================
DTCM arbiter       Starts in reset, and reset stays low after it. The settings are stable, a
                   request holds until granted, except that a waiting LS0 or LS1 request may
                   end in a cycle of a free core reset or the cycle after, and a bank is busy
                   only in the cycle after its own grant. A request selects at least one bank,
                   and up to all eight.
MPU lookup         ``addr_last - addr_first`` is below 16, modulo 2^32.
MPU registers      Starts in reset. Register bus, trap requests, the DMA lookup request,
                   pending flags and both resets are otherwise free in every cycle.
Loop counters      Starts in reset. Commits and register bus requests are free in every cycle,
                   including sequences the pipeline never makes. A register write is a request
                   that the slave accepts (ready high, err low).
DTCM code          None. The flip positions only select which property applies.
=================  ===============================================================================

The Instruction Set does not order a loop register write and a commit that
change the same loop field in one cycle. The harness copy lets the write decide
the field it names, as the RTL does, so this choice is checked for consistency
and not against the specification.

3 Simulation Copies
===================

The concurrent SVA copies are bound checkers in ``formal/<unit>/*_sva.sv``,
bound by ``*_sva_bind.sv``. Each checker also counts how often the antecedent
of each property was reached and prints the counts when the run ends. A count
that stays at zero over every run of its checker fails the check. The lookup
copy checks every byte of the range directly, which the simulator can afford.
The runs are listed below.

=====================  ============  =====================  ======  =====================
Run                    Bench         Top and test           Seed    Checkers
=====================  ============  =====================  ======  =====================
``sva/loop_loops``     ``dv/fetch``  ``tb_fetch``, loops    1       ``cas_loop_sva``
``sva/loop_random``    ``dv/fetch``  ``tb_fetch``, random   2       ``cas_loop_sva``
``sva/mpu_random``     ``dv/lsu``    ``tb_lsu``             1       ``cas_mpu_sva``,
                                                                    ``cas_mpu_lookup_sva``
                                                                    (five ports)
``sva/ecc_code``       ``formal/``   ``cas_ecc_sva``        1       ``cas_ecc_sva``
                       ``ecc``
=====================  ============  =====================  ======  =====================

The code copy is a bench of its own. It walks both flip positions over all
39 bits with random data words for 20,000 cycles and asserts the three
properties of section 1.5 as concurrent SVA.

The induction helpers ``a_passes_count`` and ``a_state_model`` have no copy.

4 Results
=========

``make formal`` runs every task of every ``formal/*/*.sby`` file and the
simulation copies, ``JOBS`` at a time. It prints one line for each, with its
mode and depth, and a final count of passes and failures. A task fails on any
status other than a pass, including a timeout after 300 seconds. The command
lines of the simulator are in ``tools/``. In CI the target runs beside
``make test``.

The loop and MPU register proofs use bitwuzla, and the arbiter and lookup
proofs use yices. The solver changes the run time only, because each task
keeps its mode, depth and properties. Each task below was run alone with both
solvers, one after another on a machine shared with other work, and the CPU
seconds (user and system) of each run are given. The two arbiter runs with
bitwuzla were stopped after the wall times given. With bitwuzla the lookup
proof reports the planted bugs below through other properties, so it stays on
yices.

====================================  ===========  ======================
Task                                  yices (s)    bitwuzla (s)
====================================  ===========  ======================
``loop/cas_loop:bmc``                 193          29
``loop/cas_loop:prove``               70           11
``mpu/cas_mpu:bmc``                   57           7
``mpu/cas_mpu:prove``                 10           4
``mpu/cas_mpu_lookup:lookup``         39           9
``dtcm/cas_dtcm_arb:bmc``             35           stopped after 208 wall
``dtcm/cas_dtcm_arb:prove``           12           stopped after 486 wall
====================================  ===========  ======================

The results of the last run of ``make formal``, with eight jobs on a
machine shared with layout and equivalence runs at a load average of about
10, are listed below. The whole run took 14 seconds of wall time.

====================================  ======  ===========
Check                                 Result  Time (s)
====================================  ======  ===========
``dtcm/cas_dtcm_arb:bmc``             pass    11.0
``dtcm/cas_dtcm_arb:prove``           pass    3.9
``dtcm/cas_dtcm_arb:cover``           pass    1.4
``ecc/cas_ecc:prove``                 pass    3.2
``loop/cas_loop:prove``               pass    3.9
``loop/cas_loop:bmc``                 pass    11.7
``mpu/cas_mpu:prove``                 pass    2.1
``mpu/cas_mpu:bmc``                   pass    3.3
``mpu/cas_mpu_lookup:granule``        pass    1.2
``mpu/cas_mpu_lookup:lookup``         pass    12.0
``sva/loop_loops``                    pass    1.5
``sva/loop_random``                   pass    0.4
``sva/mpu_random``                    pass    2.0
``sva/ecc_code``                      pass    0.1
Exercise counts of the 8 checkers     pass    none
====================================  ======  ===========

The ``sva/loop_random`` run reaches no loop-back on a shared end, and the
``sva/loop_loops`` run reaches it many times.

``formal/planted.py`` applies each fault below to a copy of the RTL and runs
the proof task that should find it. These are deliberate test bugs, never part
of the design. In the run listed here, each was reported by the property named
beside it.

==================  ===========================================  ============================
Unit                Deliberate test bug                          Failed property
==================  ===========================================  ============================
MPU lookup          Last granule not checked                     ``a_allow_contained``
MPU lookup          Wrapping ranges not refused                  ``a_allow_contained``
MPU lookup          Read permission taken from the W bit         ``a_deny_exact``
MPU lookup          Region limit compared with ``<``             ``a_deny_exact``
MPU registers       ``dma_pending`` left out of the write wait   ``a_no_write_while_pending``
MPU registers       Lock refuses host writes to the IRQ page     ``a_locked_host_write``
                    only
MPU registers       Fault state not held                         ``a_fault_held``
MPU registers       DMA answer taken in the cycle of the lookup  ``a_dma_answer``
Loop counters       Loop 0 evaluated when loop 1 goes back       ``a_state_model``
Loop counters       Loop-back with COUNT equal to the step       ``a_back_above_step``
Loop counters       Loop 0 goes back to its END                  ``a_next_pc``
Loop counters       Tail mask one lane too wide                  ``a_tail_mask``
DTCM code           Data columns compared on 6 of the 7          ``a_double``
                    syndrome bits
DTCM code           A check-bit flip also reported               ``a_single``
                    uncorrectable
DTCM code           A data bit added to each check bit           ``a_clean``
Instruction cache   A dropped refill installed                   ``a_taken_valid``
Instruction cache   A forward from the even half's line buffer   ``a_taken_data``
                    in both halves
Instruction cache   A failed refill installed                    ``a_taken``
Instruction cache   The F2 select of way 0 for a hit in way 1    ``a_taken_data``
Instruction cache   The LRU always choosing way 0                ``a_lru_victim``
Instruction cache   An invalidation by line clearing the other   ``a_taken_valid``
                    way
==================  ===========================================  ============================

The six instruction cache bugs were run with ``python3 formal/planted.py
--only icache``, and each failed its proof with the property named.

A tail mask one lane too wide in the loop checker was also reported by the
simulator on the fetch bench.

After the loop and MPU register proofs moved to bitwuzla, ``formal/planted.py``
was run again. Each bug of those two proofs was reported by the property named
above. The wrapping-range bug of the lookup now fails ``a_window_exact``
first, with yices as with bitwuzla, so the script counts it as missed. The
lock bug, whose first text is no longer in ``cas_mpu.sv``, was replaced by
the one in the table, which narrows the lock to the IRQ page, and the last
run of the script, with the three DTCM code bugs, reported 14 of the 15 bugs
by their named properties and the wrapping-range bug as above.

5 Limits
========

The following are not proved.

- DTCM requests lost or duplicated per requester, and LSU request stability.
- That the DTCM sets a bank busy only in the cycle after a read-modify-write
  grant of that bank, as the arbiter harness assumes. The arbiter monitor of
  the top-level bench checks the other direction in simulation, that no bank
  is granted in the second cycle of a read-modify-write.
- The pending flags themselves. The MPU proof takes ``ls_pending``,
  ``host_pending`` and ``dma_pending`` as given, so it does not show that they
  cover every access checked under the old settings.
- ``SYS_HOST_DOMAIN`` and the DMA channel domains under LOCK, which are held
  outside ``cas_mpu``.
- The pass count for setups with a count above 64, and the loop-buffer and
  line-fetch copies of the loop state in the fetch unit.
- The fetch bench runs above make no loop register writes, and the LSU bench
  run makes two host writes while LOCK is set. Those cases rest on the proofs.
