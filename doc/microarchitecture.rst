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
     - ``cas_operands`` (steering, decode, register files, operand read and
       bypass) and ``cas_pipe`` (scoreboard, pipeline control, EX1 issue,
       ``cas_commit`` with the commit stage and debug run control, register
       write-back, trace)
   * - ``cas_scalar``
     - Scalar ALU, two-stage 32x32 multiply, branch resolution, predicate
       logic
   * - ``cas_v0``
     - V0 slot: ``cas_valu``, ``cas_vmac``, the extrinsic half of the turbo
       butterfly, the Viterbi add-compare-select ``cas_vacs`` and the radix-4
       FFT butterfly ``cas_vfft``
   * - ``cas_v1``
     - V1 slot: ``cas_valu``, ``cas_vperm``, ``cas_vpack`` and the ACS half of
       the turbo butterfly
   * - ``cas_lsu``
     - Two address generators, MPU lookups, control-register access, DTCM
       request formation, EX3 hold and skid, load alignment
   * - ``cas_dtcm``
     - Eight interleaved 64-bit banks with SECDED on each half, their
       write-back entries, the arbiter for LS0, LS1, DMA and host, and the
       error registers and log
   * - ``cas_mpu``
     - 16 regions, five lookup ports, privilege, domain and trap registers,
       and the interrupt controller ``cas_irq``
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
EX3 and its skid register. A bundle issues whole once every source will be
ready when it reaches EX1. Otherwise DE holds and a bubble enters EX1.

Sources wait for slow results in EX1 and for every load still to write back.
Destinations are checked against loads only, and only for results written at
commit (scalar, vector and predicate results and post-incremented bases): such
a result is written at EX2, ahead of an older load that writes back at EX4, so
it waits until that load has written back. A load never waits on the
destination of an older load. Every load, control-register read and QPP
readback passes EX3 and writes back at EX4; a bundle leaves EX3 only when both
of its slots are done; the skid register takes only the bundle that committed
in the cycle of a refusal and hands it to EX3 before any younger one; and a
refused bundle holds EX2 and everything behind it. Loads therefore write back
in bundle order whatever their kind (aligned, unaligned, merged, gather or
post-increment), and a younger load of a register cannot be overwritten by an
older one. The checker ``a_commit_after_older_loads`` fails if a commit write
reaches a register that an older load has still to write.

The load tag of EX4 is left out of the pending set by entry, not by register:
its load writes back at the coming edge, so a bundle in DE that reads or
rewrites the register may issue, while a younger load of the same register in
EX3 or the skid register still counts.

A vector load reads its destination as a source only to keep the lanes its
predicate or tail mask leaves off. Under p0 and a full tail mask it keeps no
lane, so the load-store decoder (``cas_dec_ls``) drops that read, from the
opcode, the predicate field and the registered tail mask of the bundle, and
the load issues behind an older load of the same register without waiting. If commit finds the tail mask wrong
it refetches the bundle, which then reads the register. In a loop of
one-bundle loads to one register the LSU sends a DTCM request in every cycle
(``make test TESTS=top_load_after_load``, figures in the README).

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

2.5 Debug register access
-------------------------

While the core is halted, the DBG page reads and writes the register files
through ``cas_pipe``. The debug read borrows the LS0 vector read port of DE,
and its data is registered before it leaves the unit, so ``dbg_rdata`` holds
the register that was selected in the cycle before. A debug write to a vector
register replaces one 32-bit word. The other words come from a copy of the
selected register that is taken at every edge with the writes of that edge
merged in, so the write does not use the shared read port in its own cycle.
The select must therefore be stable for one cycle before a write, which the
DBG page guarantees because it changes the select only by a ``DBG_REG_SEL``
write.

The QPP engines (CLASS 4) are held in ``cas_lsu``. ``cas_pipe`` passes the
index and the write data to it, with ``dbg_qpp_we`` asserted for a debug write
while the core is halted, and registers the word that ``cas_lsu`` returns into
``dbg_rdata`` as for the other classes. CLASS 5 to 7 read 0 and ignore writes.

2.6 Viterbi add-compare-select
------------------------------

``cas_vacs`` computes VVACS in V0 of both builds, beside the MAC and with its
two-stage latency, and accepts one VVACS every cycle. The result mux of
``cas_v0`` selects it by the unit code registered with the operation.

In EX1 the unit adds the three soft bits under each of the eight sign
patterns, in 10 bits. Each lane then selects its branch metric ``bm(8r + i, 0)``
and the negation of it from these sums by the group ``r`` taken from the pred
field, because the code bits of a lane are fixed for each group. Both end taps
of every generator are set, so the other three branch metrics of a butterfly
are the same two values, and the 32 candidate sums are 16-bit additions of
``va`` and ``va + 4`` lanes with ``+bm`` or ``-bm``. The 32 sums are
registered. In EX2 the unit subtracts the lower candidate from the upper one
for each of the 16 new states, takes the decision from the sign and the zero
test of the 16-bit difference, and selects the survivor. The unit has no
normalization and no saturation, and it reads neither the lane mask nor
``vd``.

Synthesized alone at the slow corner with 40 percent of the period taken by
the port budgets (``make synth FLOW_TOP=cas_vacs FLOW_BUILD=m``), the first
stage meets the 3.255 ns clock with 244 ps to spare and the second with
756 ps, by the estimate of the layout.

The slot ports carry VVACS as listed below.

==================  ============================================================
Port                Use
==================  ============================================================
``issue.va``        Read port 0, register ``va`` (old states ``8r`` to ``8r + 7``)
``issue.vb``        Read port 1, register ``va + 4`` (old states ``8r + 32`` up)
``issue.rs``        Scalar read port, register ``vb`` (soft bits)
``issue.op[1:0]``   Group ``r``
``result.vd``       New states ``16r`` to ``16r + 7``, written to ``vd``
``result.vd1``      New states ``16r + 8`` to ``16r + 15``, written to ``vd + 1``
``result.rd``       Decisions in bits 15:0, zero above, written to ``r(16 + f4)``
==================  ============================================================

Decode gives VVACS a record with two vector reads (``va`` on port 0 and
``va + 4`` on port 1), one scalar read (``vb``), no predicate read, a vector
pair write at ``vd`` and a scalar write at ``r(16 + f4)``. The scoreboard,
the bypass, the bundle write rule and the write ports read only these record
fields, so the implied register is a source like any other, and a VVACS
result can be used by a bundle issued two cycles later. The pair goes out on
the two V0 vector write ports and the decisions on the V0 scalar write port,
all at the commit edge, so a fault or an interrupt in EX2 drops the three
writes together. A VVACS with an odd ``vd``, a ``va`` of 28 or more, or bit 2
of the pred field set makes its bundle illegal.

2.7 VFFT4 operands and kept lanes
---------------------------------

Decode gives VFFT4 four vector reads, one predicate read and a vector pair
write at ``vd``, and marks it as a STICKY writer. The four sources take every
V0 read port in the order below, and the slot finds them in the ``issue``
fields that the table names.

======  ============  =======  ===============
Port    Register      Input    Issue field
======  ============  =======  ===============
0       ``va``        x0       ``issue.va``
1       ``vb``        x2       ``issue.vb``
2       ``va + 1``    x1       ``issue.vd``
3       ``vb + 1``    x3       ``issue.vd1``
======  ============  =======  ===============

All four are sources for the scoreboard and the bypass like those of any
other syllable, so a VFFT4 issues two cycles after a vector producer of one of
them and four cycles after a load. An odd ``vd``, ``va`` or ``vb`` makes the
bundle illegal.

The unit returns every lane of both outputs, and because no V0 read port is
left for the old destination, the pipe keeps the disabled lanes of ``vd`` and
``vd + 1`` itself. Two more read ports of the vector register file, which now
has 11, are addressed from the destination of the V0 syllable in EX1. They
read the register file as it stands in the last cycle of EX1, which holds
every write made before the op leaves EX1, so these reads need no bypass and
the destination pair is not a source for the scoreboard. The write made at
the edge where the op leaves EX1 is taken from the write ports in place of
the read, by the compare that serves the merge operations of section 2.3 and
a second compare for ``vd + 1``. Both values and the lane mask sent to the
unit are registered with the op, and at commit the disabled lanes of the two
writes take the registered values. A load in flight to ``vd`` or ``vd + 1``
holds the VFFT4 in DE through the check of destinations against pending
loads, as for every vector write.

The kept lanes are exact in the cases below.

* When the bundle just before writes ``vd`` or ``vd + 1`` in any slot, that
  write lands at the edge where the VFFT4 leaves EX1 and is taken from the
  write port. The VFFT4 issues in the next cycle after the writer.
* A write made while the VFFT4 waits in DE or EX1 is in the register file
  when EX1 reads it.
* A load write-back to the pair lands, at the latest, at the edge where the
  VFFT4 enters EX1.
* The mask is the predicate ANDed with the tail mask of the bundle, as sent to
  the unit, so a VFFT4 on p0 in a masked loop trip keeps the lanes past the
  tail.
* A destination that overlaps the sources is read before the op's own
  commit, so every read precedes the writes.

The changes leave the DE paths as they were. The scoreboard and the operand
bypass see VFFT4 only through the read and write fields that every syllable
has, and no compare was added to them. EX1 gains the two register file read
multiplexers, addressed from the EX1 record, and five address compares for
``vd + 1``. The keep reads and the writes of the edge are registered apart,
and the value kept for each register is chosen in EX2 between these flops.
The path from a slot result through a write port into a keep register
therefore has no new select, and the lane select between the V0 result and
the kept value keeps its select lines and its kept input on flops. The
``vd + 1`` write gains the same lane select that the ``vd`` write already
has.

Synthesized alone (``make synth FLOW_TOP=cas_decode FLOW_BUILD=m``), the
decode unit of build M is estimated to miss the 3.255 ns clock by 87 ps, on a
path from the scalar result port to the loop count port that these changes
do not touch. Built the same way without VFFT4, it misses by 90 ps on a path
from EX2 to the loop commit port. VFFT4 adds 7 percent to the area and 397
registers. Before repair the run with VFFT4 puts the V0 result into the
vector register file 177 ps late, against 85 ps without VFFT4, because the
lane select picked there drives all 38 loads of the write data.

2.8 Radix-4 FFT butterfly
-------------------------

``cas_vfft`` computes VFFT4 in V0 of both builds, beside the MAC and VVACS
and with the same two-stage latency, and accepts one VFFT4 every cycle. The
V0 unit code is three bits wide, and the butterfly is unit 4 of the result
mux.

In EX1 the unit forms ``a0``, ``a1``, ``b0`` and ``b1`` of every lane as exact
17-bit sums and differences. The rotation ``R`` swaps the two lanes of an
element, which is wiring, and negates one part. Both outputs of a half are
then a sum or a difference of two terms, so the term to be subtracted is
inverted in EX1 and its increment is registered as a carry. The carry is the
half bit for ``vd`` and ``half ^ inverse ^ i[0]`` for lane ``i`` of
``vd + 1``. In EX2 only the two outputs of the selected half are formed. The
two terms, the carry and the rounding bias ``2^(s-1)`` are added in one
19-bit carry chain, so the output add and the rounding add are not in series.
The sum is shifted right arithmetically by ``s`` and saturated to 16 bits.

The widths of the datapath are listed below.

=====  =================================================  ======
Stage  Work                                               Bits
=====  =================================================  ======
EX1    ``a0``, ``a1``, ``b0``, ``b1`` of every lane       17
EX1    Rotation swap and inversion of the subtrahend      17
EX2    Output add with carry and rounding bias            19
EX2    Arithmetic shift by ``s`` and saturation           16
=====  =================================================  ======

The unit returns every lane of both destinations, and the pipe keeps their
disabled lanes (section 2.7, which also gives the order of the four read
ports). The saturation of the two written parts of a lane is masked by its
enable bit before it sets STICKY.VALU, and the outputs of the other half are
never formed.

In the whole build M (``make synth FLOW_BUILD=m``), which meets the 3.255 ns
clock with 101 ps to spare by the estimate of the layout, no register of the
butterfly is among the 2,000 worst endpoints, the last of which has a slack
of -28 ps before repair, and none of their worst paths starts in it.

2.9 QPP syllables and VEXTR in V0
---------------------------------

Both load-store decoders take the QPP syllables of the Q format. None of them
writes a base register, and each uses the fields of the decode record that
the loads and stores already have, so the scoreboard, the bypass and the load
tags handle them with no change. The reads and writes of each syllable are
listed below. The load-latency destinations return through the load
write-back at EX4.

============  ==============================  ===============  =======================
Syllable      Scalar reads                    Vector read      Destination
============  ==============================  ===============  =======================
VLDQ          None                            ``vt``           ``vt``, load latency
VSTQ          None                            ``vt``           None
QSETB         ``rs1`` (port 0), ``rs2`` (1)   None             None
QSETP, QSETH  None                            ``vs``           None
QGETB         None                            None             ``rd``, ``rd + 1``
QGETP, QGETH  None                            None             ``vt``, load latency
============  ==============================  ===============  =======================

VLDQ reads ``vt`` because the LSU takes the disabled lanes from it, as it does
for VLD. A VLDQ therefore waits for a vector ALU result in ``vt`` as any
reader does. In EX1 ``ls_issue_t`` carries ``rs1`` in ``base``, ``rs2`` in
``desc`` and the vector in ``vdata``. Its ``mask`` is the predicate and tail
mask for VLDQ and VSTQ and all ones for the setups and readbacks, and the LSU
decodes the opcode and the engine bit from ``op``.

Bundle rules 7 and 8 are checked in ``cas_steer`` from the opcode and engine
bits of the two steered load-store syllables, in parallel with the slot
decoders, and add one term to the OR that forms ILLEGAL. The commit fault
merge ranks QPP_FAULT after MISALIGNED and before LOAD_FAULT.

VEXTR in V0 (OP 0x19) goes to the vector ALU, which forms
``sext(va[f4[2:0]])`` beside its reductions. The result is written through the
V0 scalar port at the commit edge, as for VVACS, and the write is dropped when
lane ``f4[2:0]`` is disabled.
``cas_decode_chk`` takes the mask bit of that lane from the predicate operand
and the tail mask as the syllable leaves EX1, and asserts at commit that the
scalar is written exactly when the bit is set.

3 Fetch
=======

The ITCM holds 2048 lines of 256 bits in eight macros, with even and odd lines
in separate halves, so a redirect reads a two-line window in one cycle. The
aligner delivers one bundle a cycle, including bundles that span two lines.
Unconditional direct branches and conditional branches with the taken hint are
redirected from the align stage. The line fetcher follows loop-backs from its
copy of the loop state, so a loop runs from the ITCM without a bubble.

F1 requests the ITCM on terms it holds in registers: it is active, the queue
has room, no window is being retried and no pending count is awaited. A
restart, park or redirect arrives late in the cycle from the align stage or
commit, so it does not withdraw the request. It drops the read at F2 instead,
and a host access that wanted the port in that cycle waits for the next. The
align stage emits while a one-bundle skid entry beside its output register is
free. The ready from decode only moves bundles between the two registers, so
it never reaches the decisions of the align stage, and the rate stays at one
bundle a cycle.

The line fetcher learns of a loop setup when the align stage emits it, and may
have read past END by then. The align stage therefore looks for the line that
holds the last body syllable among the queued lines and the lines arriving
from F2. If it is there, the queue is cut after it and the line fetcher
restarts at the loop start with the first loop-back already taken. When F1
reads the window that holds END in the same cycle, the setup is applied to
that window one cycle later, which keeps the align stage off the paths into F1.
F2 cuts the window at END, the read issued behind it is dropped, and F1 reads
the loop start with the first loop-back taken.

A loop of no trips goes straight to END. The align stage skips to an END that
is already queued by dropping the lines before it. F2 also predecodes every
arriving window for a LOOPI of count 0 whose bundle starts and stops in the
stream and whose END lies past the window. It then sends F1 to END at once,
drops the read F1 issued in that cycle and tells the align stage, which drops
the rest of the queue when it emits that setup instead of restarting the line
fetcher. The bundle boundaries for this predecode follow the stop bits from a
known bundle start, carried from one window to the next. Each syllable finds
its own last stop before and first stop after in parallel, so the predecode
adds no chain through the window to the path from the ITCM data. Both loop copies keep
a loop of no trips as a skip from its START to its END, which the line fetcher
takes like a loop-back, so the next run of the same setup costs nothing either.
When such a setup shares its END with the loop set up just before it, the cut
made for that loop has left END in a queued line, and the align stage restores
that line and restarts the line fetcher after it.

The align stage reads the count register of a LOOPR through a read port of
the scalar register file as it emits the setup. The register number is taken
from the first scalar syllable of the aligned window, before the stop bits
have marked the bundle, because the value returns through decode in the same
cycle. Decode marks the value final when no bundle in DE, EX1 or EX2 and no
load in flight writes that register, and the loop is then set up exactly as a
LOOPI is. Otherwise fetch marks the loop pending in both of its loop copies
and counts the loop-backs it takes meanwhile. Decode forwards the count from
the EX1 operand as the LOOPR enters EX2, and fetch subtracts the loop-backs
already taken, so the exit and the tail mask are predicted exactly from then
on. The line fetcher goes round a pending loop at most three times before it
waits for the count.

The paths from the queue head and from the arriving ITCM data through the
align stage into the loop registers, the line fetcher's ``pc`` and the queue
entries are the longest of the core, and the align stage is arranged for
them. The queue keeps its head as a one-hot select, and the selects of the two
head views (a queued entry or a line arriving from F2) are registered from
the next count and head, so no pointer decode or count compare precedes the
wide view multiplexers. A flush empties the queue through its count alone.
The first scalar syllable of the window is picked before the stop bits are
known, and the bundle length only decides whether it belongs to the bundle.
The fall-through and setup END addresses are carry-select sums, whose upper
parts are incremented beside the stop-bit scan, and the loop-back and exit
evaluations compare every END with the address after every bundle length, so
that the stop bits only select a result. None of this changes a cycle count.

The loop buffer holds 64 bundles in one 64x256 macro. Each entry holds the
syllables, the syllable count and a last-entry bit. The first bundle of the
loop is kept in a head register, so the first loop-back never waits for the
macro, which then holds entries 1 to 63. Capture starts at the START of an
active loop whose tags are not held, and the inner loop wins when both loops
start together. A capture is abandoned, and the loop remembered in a one-entry
reject tag, when the body holds a predicted-taken transfer, a loop setup or a
fetch fault, runs past END, or exceeds 64 bundles. While the buffer replays,
the line fetcher is parked, and it fetches the exit path during the
second-to-last bundle of the final iteration. Replay is not entered from the
fetched stream for a final pass, because the line fetcher already holds the
exit path then. The buffer captures a loop nest from a loop start, is tagged
with the start and end addresses, privilege, domain and a complete bit, and
replays only on a tag match. In the cycle a capture starts, the tags still
hold the previous nest, so whether the bundle at START also closes the nest
is taken from the END of the starting loop's registers. A capture cut by a
flush is dropped. An ITCM write inside the captured range or an MPU write
invalidates the buffer and also flushes the fetch queue, so old code is never
captured or replayed after a write.

3.1 Instruction cache
---------------------

``cas_icache`` sits beside the ITCM in ``cas_fetch`` and serves lines outside
the block window while ``ICACHE_CTRL.ENABLE`` is 1. Each half (address bit 5)
has two data macros of 64x256, one a way, with the tags, valid bits and LRU
bits in flops. F1 looks up both halves from the line fetcher's registered
``pc``, as the ITCM does, reads the tags of both ways at the set of each line,
compares them and reads both way macros of a half that it needs, so the
compare never reaches a macro enable. The hit way, the forward select and the
miss are registered for F2, which selects the line from registers only, beside
the ITCM's macro select in ``cas_fetch``. A hit therefore reaches F2 in the
cycle an ITCM line would, and the fetch queue, the align stage and the loop
buffer see no difference.

A hit never depends on F1's grant. F1 reads external code on the same terms as
ITCM code, and a needed line that F2 finds missing makes F2 retry the window,
as a window denied by the MPU does, with the same window and loop state. The
cache then holds F1 (``hold``, from registers only) while the slot of a half
that missed is busy and not yet full, and F1 looks the window up again in the
cycle the slot has its line. In that cycle the slot writes the line into its
way and the lookup takes the line buffer directly, so the fetcher never waits
for a second read of the macro.

The refill slots live in ``cas_icache_refill``. A slot steps through CHECK
(one cycle after its lookup, dropped by a core reset or an MPU write that took
effect in the lookup cycle), REQ (on the bus until taken), DATA and FULL.
CHECK, REQ and DATA form the cache's MPU ``pending``, so an MPU write waits
for a refill until its last beat, and no slot is started while the register
bus drains for an MPU write, so a promised MPU write never finds a refill
pending. The request port keeps the slot that it showed until the
bridge takes it. A two-entry order queue records which slot each read belongs
to, because both use ID 4 and the data returns in request order. A slot
dropped by an invalidation or a core reset runs to FULL and then installs
nothing. A good line spends one cycle in FULL, in which it is installed. A
failed line is never installed, so its slot stays in FULL, answering lookups
of the line with the error, until the slot starts another refill or an
invalidation or a core reset drops it. Without this, a window whose two lines
both fail would never find both in their slots in one cycle, and the fetcher
would read them again and again.

A demand refill of a single line also registers its next line. In the next
cycle F1 is held, the next line takes its half's tag read, and the line
fetcher's MPU port is switched to it, so the prefetch is checked by a lookup
of its own.

``cas_sysbus_merge`` in ``cas_dsp`` joins the cache's read port to the DMA's
system-bus port. It passes the DMA's writes and routes read data by ID. A
refill goes ahead of a DMA read that the bridge has not yet been shown. The
AHB bridge runs an ID 4 read as an INCR8 burst and takes it before the next
DMA burst.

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
commit. The EX2 hold is formed from the registered answer and the arbiter's
promise flop, which reaches the LSU as ``promise`` on the register bus, so it
never depends on the bus's ready in the same cycle. If the bundle does not commit in the promised cycle, the write asks
again. Control-register reads return through EX3 and EX4 with the load
latency.

The DMA shares one MPU lookup port among read bursts, write bursts and DTCM
words, in that order of priority, and asks about one access a cycle. Unlike
the fetch, load-store and host lookups, which are answered in the cycle they
are asked, the DMA lookup is answered from a register in ``cas_mpu`` in the
next cycle, so no path runs from a DMA register through the region compare
and back into the DMA. A system burst is asked in the cycle after it is
loaded, and offered on the bus in the cycle after its answer. A DTCM word
passes through a pick stage, a lookup stage, a check stage that takes the
answer, and a request stage that holds it until granted. Each stage moves one
word a cycle. A word allowed while the request stage is full keeps its answer
in the check stage, and a word that the check stage cannot take asks again.
Every access from its lookup to its grant counts in the DMA's ``pending``,
and every system burst from its lookup to its last beat or its response: the
read side compares each channel's issue and receive pointers of the pool, and
the write side counts the bursts awaiting a response. The write side's
staging pool hands out one block a cycle and keeps a list of its blocks for
each channel, in which a block is filled, then requested on the bus. A fill
return is written only into a block that its own channel is filling, because
a block given up by a stopped channel can be taken by another channel while
the stopped channel's reads are still in the DTCM pipeline. Only the bursts that
wait for their address handshake (``waiting``) decide when the joint pick of
build N loads the next burst. The engine's only hold is the register bus's
``drain``: while an MPU write waits, no new access starts, and at any other
time the channels go on however long the slave takes. A channel that meets a bad row in its CHECK state waits in
RANGE, with the cause already set and nothing issued for the row, until its
earlier transfers are quiet, and then stops. The weighted round-robin pick of
the DTCM arbiter cuts a credit left from a larger weight to the present
weight; as every weight is at least 1, the cut changes neither the end of a
round nor which requester is eligible, only the count.

Every weighted pick of the DMA, the DTCM pick, the read and write burst picks
of build M and the joint pick of build N, is one ``cas_dma_fair``. It holds a
16-bit virtual time for each channel and compares each pair of times once,
from the registers, so a request reaches the pick through a few gates of the
pairwise order and the one-hot pick does not wait for a compare. The busy
channel furthest ahead is found from the same order. After a pick the
channel's time grows by 720 over its weight, from a table of 15 steps, and
any channel further behind that lead than its lag (32 turns of weight 1 for
a busy channel in the DTCM pick, 8 in the others, and 8 for an idle one) is
brought up to it. Once every time has its top bit set, the bit is dropped from
all of them; the lags keep the times less than half the range apart, so the
order never wraps. Both next values of each time, with and without a pick,
are formed from registers alone, so the take, which in the DTCM pick waits
for the DTCM grant through the request, check and lookup stages, only
selects between them. The DTCM pick puts a channel in the middle of draining a
read pool block before all others, from the block's beat in the channel's
offer. The read
side registers each channel's share of the pool from the block count, the
weights and the running channels, one cycle behind. That is exact at every
load, because a load fills the request register and no load follows one in
the next cycle.

4.1 Error correction in the banks
---------------------------------

Each bank half has an encoder after the bank's write-data select and a
decoder at its macro output. A request names the halves it reads (``rd`` of
``cas_dtcm_if``, two bits a bank), so a half that no enabled byte uses is not
read. In the read-data cycle (EX4 for the load-store slots) the decoder gives
the corrected half, its syndrome and a status, and the crossbar returns the
corrected half when CHECK was 1 at the grant. The decoder is a tree of about
four XOR levels and a 7-bit compare for each data bit, in front of the
existing load alignment.

The second cycle of a read-modify-write merges the new bytes into the
decoded half and encodes the result, so decoder, merge and encoder are in
series from the macro output to its input. An uncorrectable half that keeps
old bytes is not written. A direct write encodes the write data selected by
the grant, and an armed injection XORs its mask behind the encoder, where the
late grant gates only one AND and one XOR level.

Each macro has a write-back entry of a row and a 39-bit word. The corrected
word comes from the decoder, which inverts the check bit named by a syndrome
of weight one, so no second encoder is needed. The entry writes when the
bank is idle, which ``cas_dtcm`` forms from the requesters' presented
requests and bank masks, not from the grant, so the write-back stays off the
arbitration path. The cancel takes the presented requests too: each
requester's row for the bank is compared with the entry's row, and in the
loading cycle with the row being loaded, for every half it writes. A write
that is presented and not yet granted therefore also cancels, which costs
only the write-back. A first version compared the macro writes after the
grant, and synthesis of build N put that compare 61.8 ps short of the clock
behind the host request and the arbiter (ideal clocks, before repair).

The log takes the half outcomes of all 16 halves from a register stage, so
its priority select, the count adder and the status update run in the cycle
after the read-data cycle and add nothing behind the decoders. The uncorrectable
flags of each requester's banks go back on its port in the read-data cycle.
The LSU registers them with the row of each granted bank and the STATUS.IE
that the EX3 entry carries from its commit, and passes the first error, with
the failing half's address, to the commit stage one cycle later. The commit
stage holds a pending or a stopping DATA_ERROR and takes it at a commit point
like an interrupt, ahead of any interrupt. The DMA drops an uncorrectable
word at its read return and raises the channel error there, and the host
port holds a partial write's response for the cycle in which the old half is
checked.

4.2 QPP address engines
-----------------------

``cas_qpp`` in the LSU holds the two QPP engines. Each engine has a working
copy, which the QPP syllables read and update in EX1 in program order, and a
committed copy, which changes only at commit and is the architectural state.
Both copies hold the fields below.

=====  ======  ===========================================================
Field  Bits    Content
=====  ======  ===========================================================
BASE   32      Byte address of element 0
LAST   33      Last byte of the window, BASE + 8K - 7, never wrapped
K      13      Block size
E      13      Step of H
P      8 x 13  Lane indices
H      8 x 13  Lane increments
=====  ======  ===========================================================

LAST is not architectural. QSETB computes it in EX1 from its operands, and a
debug write of BASE or of K and E computes it again, so that no access needs
an adder for the window end. Reset clears both copies of both engines.

The stages do the following work for the QPP syllables.

=====  ======================================================================
Stage  Work
=====  ======================================================================
EX1    Read of the working copy of the named engine. Lane advance, lane
       addresses, lane checks and the address of the lowest offending lane
       of a VLDQ or VSTQ. LAST of a QSETB. Working copy update as the bundle
       leaves EX1.
EX2    MISALIGNED, QPP_FAULT, window range and MPU window lookup, in that
       order. DTCM request with one bank per enabled lane. Readback values.
       Committed copy update at commit.
EX3    Arbitration, refusal hold and skid, as for VLD and VST
EX4    Halfword select of each lane, merge of the disabled lanes of a VLDQ,
       write-back of VLDQ and the readbacks
=====  ======================================================================

The lane advance adds P[j] and H[j] in 14 bits and subtracts K once when the
sum reaches it, and does the same for H[j] and E. P takes the old H. A bundle
holds one VLDQ or VSTQ at most, so a single set of eight lane units serves
both engines behind a multiplexer on the engine field. The lane address
BASE + 8 P[j] needs only a 16-bit add. Each lane adds 8 P[j] to BASE[15:0],
and the carry selects BASE[31:16] or its increment, which all lanes share. A
lane offends when it is enabled and P[j] is not below K, or when a lower
enabled lane has the same P[j] mod 8. The address of the lowest offending lane
is the TVAL of QPP_FAULT.

The advanced P and H, the bank and row of each lane, the result of the lane
checks with its TVAL, and the K and E of a QSETB in either slot are
registered in ``cas_qpp`` for EX2. BASE and LAST of a QPP syllable are loaded
into the LSU's EX2 range registers, which feed the MPU lookup of every other
access too, so EX2 has no new multiplexer in front of the lookup. A QSETB
takes its BASE and LAST from these registers at commit.

In EX2 each enabled lane is placed on the bank given by bits 5:3 of its
address, with the row above them. The lane checks leave at most one lane on a
bank, so the lanes are ORed onto the banks. A VSTQ writes two bytes at
BASE[2:1] of each bank word, and the arbiter makes each of these banks a
read-modify-write. An access with no enabled lane makes no request and still
advances its engine. The bank of each lane travels to EX4 in the load record,
where each lane takes the halfword at BASE[2:1] of its bank's word.

A readback reads the committed copy in EX2. All older bundles have committed
by then, and the bundle rules keep every other QPP syllable of the bundle off
its engine, so the committed copy equals the working copy that EX1 saw. The
value travels to EX4 in the load record without a DTCM request and is written
back with the load latency. Setups write no register.

4.2.1 Flush reload
~~~~~~~~~~~~~~~~~~

A flush loads both working copies from the committed copies' next value, the
value that the committed copies take at the same edge. When the bundle in EX2
commits on the flush edge, its setups and advances are part of that value. A
debug write takes the same path, since the pipeline is empty while the core is
halted. The flush causes of ``cas_commit`` are listed below with whether the
bundle in EX2 commits on the flush edge.

==============================================================  ======
Flush cause                                                      Commit
==============================================================  ======
Next address differs from the one fetch gave (branch, loop)      yes
TRAP, RETT                                                       yes
Core write to the LOOP, MPU or TRAP page                         yes
WFI that enters the wait                                         yes
Fault, interrupt                                                 no
Tail-mask refetch                                                no
Host write to the LOOP page                                      no
Debug halt, breakpoint, halt after a single step                 no
Resume, step, start after reset, wake from WFI, halt in WFI      no
==============================================================  ======

The halt after a single step is a flush of its own in a later cycle, after the
stepped bundle has committed without a flush unless it redirects.

4.2.2 Debug access and checks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The debug path reaches the committed copies through the LSU ports below.

=================  =====  =====  ===============================================
Port               Dir    Bits   Function
=================  =====  =====  ===============================================
``dbg_qpp_we``     in     1      Write of the selected word, core halted
``dbg_qpp_idx``    in     5      Engine in bit 4, word in bits 3:0
``dbg_qpp_wdata``  in     32     Write data
``dbg_qpp_rdata``  out    32     Selected word of the committed copy
=================  =====  =====  ===============================================

``dbg_qpp_rdata`` is combinational from the index. ``cas_lsu_chk`` asserts
that no committed bundle holds two QPP accesses, that the banks of a QPP
request are distinct, and that the working copies equal the committed copies
whenever no QPP syllable is in EX1 or EX2 and no flush is asserted. It also
judges each VLDQ, VSTQ and readback in EX2 against the committed copy of its
engine, which is exact there. The checks cover the window lookup and its form,
the bank, row and byte enables of each lane, the access with no enabled lane
and the value each readback writes back. They are listed in the Cascais-DSP
Top-Level Verification, section 1.6.1.

4.2.3 Timing and state
~~~~~~~~~~~~~~~~~~~~~~

Every QPP step starts from registers. The EX1 lane units read the working
copy and the syllable bits of the EX1 register, and the EX2 checks and the
bank placement read the lane results registered at the end of EX1. The only
add behind the operand bypass is the 33-bit window end of a QSETB, and the
other setups pass their operands through the update multiplexers. The LSU of
build M alone meets the 3.255 ns clock by the layout estimate of
``make synth FLOW_TOP=cas_lsu FLOW_BUILD=m``, with 1 ps to spare on the
post-increment path of the address generator. The latest QPP paths there
start at the debug ports, which the unit constraints let arrive as late as the
operands, although in the core the index comes from a register and
``cas_pipe`` registers the read data.

The QPP state is 1,196 engine registers, 415 EX2 registers in build M (407 in
build N), two range bits and 26 bits in each of the six load records of EX3,
the skid register and EX4. The same synthesis counts 6,118 registers in the
LSU of build M.

4.3 MPU window lookup
---------------------

The two load-store lookup ports of ``cas_mpu`` take ``window`` from the
requester. With ``window`` low, a lookup is allowed when its first and its
last byte each lie in an enabled region that grants the access. This covers
the bytes between them because an ordinary access spans at most two granules.
A QPP window can span many granules, so with ``window`` high the lookup is
allowed only when one enabled region holds both ends and grants the access. A
window split over two granting regions is refused. The compares of both ends
with every region exist for the ordinary form, so the window form adds an AND
for each region and a multiplexer before the final OR. The fetch, DMA and host
requesters drive ``window`` low, and their lookups ignore it. The two-granule
assertion of ``cas_mpu_chk`` leaves window lookups out.

5 Interrupt controller
======================

``cas_irq`` is placed in ``cas_mpu`` beside the trap registers and answers the
IRQ page through the MPU slave of the register bus. The block reset and the
core reset both reset it. The 16 interrupt lines pass through a two-flop
``cas_sync`` in ``cas_dsp``, and the synchronizer output is the pending bit of
each external source. The DMA done and error pulses and the doorbell pulse of
``SYS_DOORBELL_C`` set latched pending bits. A write of 1 to ``IRQ_PENDING``
clears a latched bit unless an event of the same source arrives in that
cycle.

5.1 Selection
-------------

A comparator tree over the 25 sources, padded to 32 leaves, keeps at each
node the enabled pending source of higher priority, and the lower-numbered
source on a tie. Only the winner is compared with the interrupt level, so the
level enters at the end of the path. The winner, its priority and the result
of the comparison are registered once a cycle. The registered offer is
withheld in the cycle after an IRQ page write or an interrupt entry, because
it was selected from the state before them. The core sees the offer as
``trap_sts.irq_valid`` and ``trap_sts.irq_source``, both taken from flops.

5.2 Priority stack
------------------

Every entry raises the level, so the stack is kept as a bitmap of the active
priorities 1 to 15 (``IRQ_ACTIVE``) rather than as an ordered list. An entry
sets the bit of the priority registered with the winner, and a RETT with
``TRAP_CAUSE.INTERRUPT`` set clears the highest bit. The level register is
loaded with the highest bit of the next bitmap, so the selection compares
against a flop. DEPTH is the number of set bits and is formed only for the
register read. ``trap_sts.nest_empty`` is 1 while the bitmap is empty.

The pop and NEST_FAULT both use ``TRAP_CAUSE.INTERRUPT`` as it stood before
the RETT bundle, which ``cas_mpu`` exports from its register as
``trap_sts.cause_int``. A ``TRAP_CAUSE`` write in the same bundle therefore
takes effect after the return, and no path runs from the register bus into
the commit decision.

5.3 Taking an interrupt
-----------------------

``cas_commit`` takes an interrupt when ``irq_valid`` and STATUS.IE are 1, no
single step is in progress and the core is running or waiting. At the EX2
resolve point the order is: debug halt or breakpoint, synchronizing or
tail-mask refetch, interrupt, fault, commit. The interrupt uses the flush and
the redirect to ``TRAP_TVEC`` that a fault uses. ``EPC`` and ``TVAL`` are the
address of the bundle in EX2, or the architectural next address when EX2 is
empty. ``cas_mpu`` enters the trap as for a fault, with ``TRAP_CAUSE`` set to
bit 31 plus the source number, and ``cas_irq`` sets the active bit in the same
cycle. The decision uses only flops of the controller and STATUS.IE, so it
adds one gate level in front of the flush.

The cycles below are numbered from the edge that first samples ``irq[n]``
high, so cycle 1 follows that edge. The source is eligible, STATUS.IE is set
and there is no hold or stall.

=====  ==============================================================
Cycle  Event
=====  ==============================================================
1      Line held in the first synchronizer flop
2      Pending bit valid, selection tree evaluated
3      Offer registered, interrupt taken in EX2, redirect to TVEC
8      Handler's first bundle in EX2
=====  ==============================================================

An event of an internal source is latched at the edge that ends its pulse
and enters the table at cycle 2, so its handler reaches EX2 in the seventh
cycle after that edge. ``make test`` measures the external figure in the test
``top_irq_latency``.

5.4 Wait for interrupt
----------------------

A committed WFI puts the run control in a wait state and redirects fetch with
the halt flag, so fetch stops as it does for a halt, and EX1 and EX2 are
empty during the wait. An offer ends the wait. With STATUS.IE set the
interrupt is taken with ``EPC`` equal to the next address of the WFI bundle,
and otherwise fetch restarts at that address. A halt request during the wait
halts the core with that address as its halt address. In a single step WFI
commits and the core halts without waiting. CYCLE keeps counting during the
wait.

6 Verification hooks
====================

``cas_decode`` drives a ``trace_t`` structure that reports each committed or
trapping bundle and every register-file write in the cycle it happens. The
top-level testbench binds its monitor to it. The bound checker modules in
``rtl/chk`` hold the concurrent assertions of each unit.
