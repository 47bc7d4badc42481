=====================================
Cascais-DSP Microarchitecture
=====================================

1 Block structure
=================

Cascais-DSP runs on one clock, ``clk``, at 307.2 MHz. The block is built from
the units below. ``cas_top_m`` and ``cas_top_n`` carry the flat ports of the two
builds and instantiate ``cas_dsp``, which holds the core, the data TCM, the
MPU and the system unit. ``cas_core`` groups the pipeline.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Unit
     - Contents
   * - ``cas_fetch``
     - ITCM, line fetch, fetch queue, bundle alignment, predecode, the
       architectural and fetch-side loop state, the loop buffer, the host ITCM
       port
   * - ``cas_decode``
     - Steering, decode, register files, scoreboard, operand bypass, pipeline
       control, commit stage, debug run control
   * - ``cas_scalar``
     - Scalar ALU, two-stage 32x32 multiply, branch resolution, predicate
       logic
   * - ``cas_v0``
     - V0 slot: ``cas_valu``, ``cas_vmac`` and the extrinsic half of the turbo
       butterfly
   * - ``cas_v1``
     - V1 slot: ``cas_valu``, ``cas_vperm``, ``cas_vpack`` and the ACS half of
       the turbo butterfly
   * - ``cas_lsu``
     - Two address generators, MPU lookups, control-register access, DTCM
       request formation, EX3 hold and skid, load alignment
   * - ``cas_dtcm``
     - Eight interleaved 64-bit banks and the arbiter for LS0, LS1, DMA and
       host
   * - ``cas_mpu``
     - 16 regions, five lookup ports, privilege, domain and trap registers
   * - ``cas_sys``
     - Host AXI4 slave, control register bus, system and debug registers

Units connect through SystemVerilog interfaces: ``cas_dtcm_if`` (one per DTCM
requester), ``cas_mpu_if`` (one per lookup port), ``cas_regbus_if`` (one per
control-register page owner) and ``cas_itcm_host_if``. Packed structures of
``cas_pkg`` carry the bundle from fetch to decode, the issue to each slot, the
slot results and the commit information.

2 Pipeline
==========

The pipeline moves whole bundles in order through the stages below.

======  ==========  ===================================================================
Stage   Unit        Work
======  ==========  ===================================================================
F1      fetch       Next line address, ITCM or loop-buffer read, MPU execute lookup
F2      fetch       Line data into the fetch queue
AL      fetch       Stop-bit scan, alignment, predecode, loop-end and tail-mask marking
DE      decode      Steering, decode, register read, scoreboard, issue or bubble
EX1     slots       Operand bypass, scalar ALU, branch condition, address generation,
                    first stage of MAC, multiply and turbo
EX2     decode      Commit: fault merge, next-address and tail-mask check, register
                    writes, control-register access; second stage of MAC, multiply
                    and turbo
EX3     LSU         DTCM arbitration and bank access
EX4     LSU         Load alignment and write-back
======  ==========  ===================================================================

2.1 Issue and interlocks
------------------------

The scoreboard in DE compares the sources and destinations of the bundle with
the bundles in EX1 and EX2 and with the load tags that the LSU reports for
EX3, its skid register and EX4. A bundle issues whole once every source will
be ready when it reaches EX1. Otherwise DE holds and a bubble enters EX1.

2.2 Operand bypass
------------------

Operands are selected at the start of EX1, youngest first, from the EX2 results
that are already final (scalar ALU results and post-incremented bases), the
results written to the register files at the previous edge, the load results
written at the previous edge, and otherwise the value read in DE. While EX1 is
held, its operand registers are reloaded from the same selection every cycle,
so no value is lost when its producer leaves the pipeline.

2.3 Commit
----------

EX2 is the commit point. A bundle commits when it is valid, has no fault and
is not held. All scalar, vector, predicate, STICKY and post-increment writes
happen at the commit edge. A faulting bundle writes nothing and raises a trap
request to ``cas_mpu``.

Each bundle carries the address that fetch placed after it and the tail mask
that fetch gave it. Commit computes the true next address (trap vector, trap
return, taken branch, loop setup, loop-back from the architectural loop state,
or fall-through) and the architectural tail mask. A wrong next address commits
the bundle and redirects fetch. A wrong tail mask flushes the bundle itself and
refetches it. Every redirect reloads the fetch-side loop copy from the
architectural state.

Element-wise vector operations that merge disabled lanes do not interlock on
their destination. At commit, their disabled lanes take the value written to
the register file at the edge where the operation entered EX2, so a chain of
predicated operations on one register issues back to back.

2.4 Stalls
----------

The stall that freezes DE, EX1 and EX2 is formed from registered conditions,
so that it can fan out across the pipeline in a cycle. A DTCM refusal in EX3
holds that bundle on a local enable. A one-bundle skid register takes the
bundle that committed in the same cycle, and the registered refusal holds EX2
and the stages before it from the next cycle. No committed bundle is dropped.

3 Fetch
=======

The ITCM holds 2048 lines of 256 bits in eight macros, with even and odd lines
in separate halves, so a redirect reads a two-line window in one cycle. The
aligner delivers one bundle a cycle, including bundles that span two lines.
Unconditional direct branches and conditional branches with the taken hint are
redirected from the align stage. The line fetcher follows loop-backs from its
copy of the loop state, so a loop runs from the ITCM without a bubble.

A LOOPR count is known only when its register is read. Fetch marks such a
loop pending in both of its loop copies and counts the loop-backs it takes
meanwhile. Decode forwards the count from the EX1 operand as the LOOPR enters
EX2, and fetch subtracts the loop-backs already taken, so the exit and the
tail mask are predicted exactly. The line fetcher goes round a pending loop at
most three times before it waits for the count. When the align stage emits a
loop setup whose last body line is already queued, the queue is cut after
that line and the line fetcher restarts at the loop start, so the first
loop-back costs no bubble in that case either.

The loop buffer holds 64 bundles in one 64x256 macro. Each entry holds the
syllables, the syllable count and a last-entry bit. The first bundle of the
loop is kept in a head register, so the first loop-back never waits for the
macro, which then holds entries 1 to 63. Capture starts at the START of an
active loop whose tags are not held, and the inner loop wins when both loops
start together. A capture is abandoned, and the loop remembered in a one-entry
reject tag, when the body holds a predicted-taken transfer, a loop setup or a
fetch fault, runs past END, or exceeds 64 bundles. While the buffer replays,
the line fetcher is parked, and it fetches the exit path during the
second-to-last bundle of the final iteration. It captures a loop nest
from a loop start, is tagged with the start and end addresses, privilege,
domain and a complete bit, and replays only on a tag match. A capture cut by a
flush is dropped. An ITCM write inside the captured range or an MPU write
invalidates the buffer and also flushes the fetch queue, so old code is never
captured or replayed after a write.

4 Memory path
=============

The LSU forms addresses in EX1 and checks alignment, target and MPU permission
in EX2 on the first and last enabled byte. Accesses of LS0 and LS1 of one
bundle that share a bank word, with at least one store, are merged into one
request, which reads once and writes LS1's bytes over LS0's. A DTCM request
enters EX3 at the commit edge and is presented to the arbiter in that cycle,
which is where its wait starts.

The DTCM arbiter grants every requester whose banks are free, up to four a
cycle. Urgent requesters come first, oldest first, and the others follow by
weighted round-robin. An urgent requester that is blocked reserves its banks.
A requester turns urgent six cycles before its bound, which gives the smallest
legal bound of seven cycles.

A bundle leaves EX3 only when the requests of both slots have been granted,
which keeps the program order across the slots. The registered stall is the
skid register being full. When the two slots of a bundle share a bank word
and one of them stores, one merged request goes out on the LS0 port and LS1's
load data is taken from it.

Core control-register accesses use the register bus in EX2. A write takes
effect at the commit edge, and waits until every older core DTCM store has
been granted. The first EX2 cycle of a control-register access always holds
and registers the slave's answer. A write answered ready without error is
promised the bus for the next cycle, and that cycle is the one in which it can
commit. The EX2 hold is formed from the registered answer and a flop that
marks the promised cycle, so it never depends on the bus's ready in the same
cycle. If the bundle does not commit in the promised cycle, the write asks
again. Control-register reads return through EX3 and EX4 with the load
latency.

5 Verification hooks
====================

``cas_decode`` drives a ``trace_t`` structure that reports each committed or
trapping bundle and every register-file write in the cycle it happens. The
top-level testbench binds its monitor to it. The bound checker modules in
``rtl/chk`` hold the concurrent assertions of each unit.
