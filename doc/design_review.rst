==========================
Cascais-DSP Design Review
==========================

1 Scope
=======

The architecture was reviewed before design work by reviewers who took no part
in it and had only the requirements and the plan. Each finding below came with
a concrete failing case, was checked against the plan, and changed it. A
second review of the amended plan added findings 13 to 17. The last column
names the test or run that covers each finding, or says that none exists yet.

2 Findings
==========

The findings and their dispositions are listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A DTCM refusal in EX3 with a registered stall lets the next committed
       bundle overwrite the refused access. A combinational stall from the
       arbiter to every enable does not fit the cycle.
     - High
     - The refused bundle holds in EX3 on a local enable, a one-bundle skid
       register sits between EX2 and EX3, the global stall is registered, and
       EX4 load data is held.
     - ``top_dtcm_refusal`` (host load on one bank), ``top_dma_load`` (host and
       DMA load)
   * - 2
     - An element-mode loop whose count comes from a register, or from a
       control-register write, gives its first body bundle no tail mask.
     - High
     - Each bundle carries its tail mask, and commit recomputes it from the
       architectural loop state and refetches the bundle on a mismatch.
     - ``top_loops``, ``top_loops_host``, ``fetch_regcount``, ``fetch_mmio``
   * - 3
     - A core write to the MPU, a loop register or the trap vector lands after
       the refetch it triggers, and a loop-register read in a loop-end bundle
       returns the decremented count.
     - High
     - Core control-register accesses are made in EX2, writes at commit, with
       core priority on the register bus, and the synchronizing refetch
       follows the write.
     - ``top_mpu``, ``top_mpu_sync``, ``top_loops``, and ``top_irq_tvec`` and
       ``top_n_irq_tvec`` for a trap-vector write followed at once by an
       interrupt
   * - 4
     - An interrupt service routine captures its own loop into the loop
       buffer, and the interrupted loop then replays it.
     - High
     - The buffer is tagged with start, end, privilege, domain and a complete
       bit, replays only on a tag match, and drops a capture cut by a flush.
     - ``fetch_lbuf_irq``, and ``top_lbuf_tags`` and ``top_n_lbuf_tags`` for a
       tag mismatch on privilege or domain
   * - 5
     - Invalidating the loop buffer on every trap defeats the zero-overhead
       target whenever interrupts occur.
     - Medium
     - Capture resumes at the next loop start, and only ITCM writes inside the
       captured range and MPU writes invalidate.
     - ``fetch_lbuf_irq`` in the fetch bench. At the top level
       ``top_irq_tail_buffer`` and ``top_n_irq_tail_buffer`` interrupt a
       buffered loop and check its state, not its cycle count
   * - 6
     - An MPU write takes effect while DMA bursts checked under the old
       settings still land in the region.
     - High
     - The DMA's TCM side is checked on every 64-bit request, and an MPU write
       waits until every access checked under the old settings is performed.
     - ``sys_mpu_order``, ``lsu_random_m``, ``dma_mpu``, ``dma_n_mpu``,
       ``top_dma_mpu_reprogram``, ``top_n_dma_mpu_reprogram``
   * - 7
     - A masked tail store ending exactly at a region limit faults, because
       the whole 16 bytes are checked.
     - Medium
     - Masked lanes are not accessed, and the MPU checks the first and last
       enabled byte.
     - ``top_mpu``, ``top_mpu_sync``, ``lsu_random_m``
   * - 8
     - The turbo half-iteration needs about 5 load-store operations a bit,
       which exceeds 2.5 cycles a bit.
     - High
     - Pair loads and stores with post-increment, extrinsic results inserted
       into vector lanes, circular post-increment by a register and a
       saturating halfword add and pack bring it to 2.375 cycles a bit before
       stalls (Cascais-DSP Instruction Set, section 10.2).
     - ``turbo_kernel_nominal``, ``turbo_kernel_saturated``
   * - 9
     - Per-channel DMA buffers cap the AXI4 bridge at two reads a channel, so
       8 reads and 8 writes never coexist and weighted shares are missed.
     - High
     - A shared read pool in 8-beat blocks sized for 8 reads, a shared write
       staging pool of the same size, and allotment not limited to an equal
       part.
     - ``dma_outstanding``, ``dma_share``, ``dma_n_share``
   * - 10
     - Two stores of one bundle to the same word are serialized, and the
       second one is aged from its late presentation.
     - High
     - The LSU merges same-bundle requests that share a bank word, and an LS
       wait counts from the bundle's arrival in EX3.
     - ``top_ls_overlap``, ``top_ls_modes``, ``lsu_random_m``, wait-bound proof in ``formal/dtcm`` (without the merge)
   * - 11
     - A 64-bundle inner loop fills the buffer, so the outer back edge runs
       from ITCM with two bubbles.
     - High
     - The line fetcher follows loop-backs from the fetch-side loop state.
     - ``fetch_nest64``, ``top_loop_overhead``
   * - 12
     - Build N's 1024-row DTCM banks have no matching ASAP7 macro.
     - Medium
     - The reference flow uses build M's macros with the top row bit tied.
     - Not run yet (synthesis of build N)
   * - 13
     - A control-register write overtakes an older refused DTCM store, so the
       DMA can read a stale descriptor.
     - High
     - A control-register write holds in EX2 until every older core DTCM store
       has been granted. A store in the same bundle is not ordered before it.
     - ``top_dma_store_order``, ``top_n_dma_store_order``, and the assertion in
       ``cas_lsu_chk`` run by ``lsu_random_m``
   * - 14
     - No rule says when a DMA descriptor completes, so a chained descriptor
       can read a buffer before the previous one has filled it.
     - High
     - A descriptor completes when all its DTCM writes are granted and all its
       system write responses have arrived. Only then does the channel fetch
       the next descriptor or signal done.
     - ``dma_chain``, ``dma_n_chain``, ``top_dma_done_irq``
   * - 15
     - Core priority on the register bus lets a user loop that reads loop
       registers every cycle lock the host out, halt and reset included.
     - High
     - After four consecutive core cycles with the host waiting, the host gets
       the next bus cycle.
     - ``sys_starve``, ``top_regbus_starve``
   * - 16
     - A bundle that writes an MPU register and stores to the affected region
       either deadlocks or performs the store after the region was denied.
     - High
     - Such a bundle raises the precise fault MPU_CONFLICT.
     - ``top_traps``, ``top_mpu_sync``, ``lsu_random_m``
   * - 17
     - After a host ITCM write, lines already in the fetch queue are captured
       into the loop buffer and replayed as old code.
     - High
     - An ITCM write or MPU write that invalidates the buffer also flushes the
       fetch queue and lines in flight, and capture starts only from lines
       read after the write.
     - ``fetch_lbuf_host``

3 Viterbi add-compare-select
============================

The VVACS instruction and its decode kernel (ISA sections 6.6 and 10.3) were
reviewed in the same way before their design, by a reviewer who had only the
requirements and the plan of the change. The findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - V1
     - A clean block of 31 bits decoded over three passes at soft bits of 127
       carries the correct path's metric to 35,433, held as -30,103. A signed
       search for the best state then picks state 0 and the traceback gives 5
       wrong bits, so the CRC fails (3 wrong bits for 45 bits over two
       passes). A model written from the same text agrees bit-exactly.
     - High
     - Every metric comparison outside VVACS is modulo 2^16. The kernel
       subtracts the metric of state 0 from all 64 with wrapping subtraction
       before the signed reductions, and the model follows the same rule.
     - ``viterbi_kernel_clean``, ``viterbi_kernel_n_clean`` (clean blocks at
       full-scale soft bits, 31 bits over three passes and 45 over two, must
       pass their CRC), and the model check run by ``make test``
   * - V2
     - The code bits of a transition depend on old-state bits 4:3, the group.
       With banks v2 to v9 and v10 to v17, a group taken from the register
       number is wrong, every decision comes from the wrong branch metrics,
       and nothing faults.
     - Medium
     - The group is an explicit operand in the ``pred`` field and is never
       derived from a register number.
     - ``top_vvacs_steps``, ``top_n_vvacs_steps`` (banks not aligned to 4),
       ``top_vvacs_random``, ``top_n_vvacs_random``
   * - V3
     - With the step order 0, 2, 1, 3 the next step's group 2 reads the new
       bank's register 6 through the implied ``va + 4`` two bundles after it
       was written. A scoreboard or bypass keyed on the named fields gives
       the stale value, and a decode that treats ``vb`` as a vector source
       stalls on the wrong register.
     - Medium
     - Every register read of VVACS, the implied one included, is a
       scoreboard and bypass source, and forms that run past ``v31`` are
       illegal.
     - ``top_vvacs_hazards``, ``top_n_vvacs_hazards`` (distances 1 to 3 on
       both old registers and the soft bits), ``decode_vvacs``,
       ``decode_n_vvacs``, ``top_vvacs_illegal``, ``top_n_vvacs_illegal``
   * - V4
     - Decision words stored as 16-bit halfwords are partial bank writes that
       hold a bank for two cycles and stall the step.
     - Low
     - The kernel stores each pair of decision words as the two halves of one
       word, written by LS0 and LS1 in one bundle and merged by the
       load-store unit. The ISA schedule shows it.
     - The cycles per trellis step measured by ``viterbi_kernel_mpdcch`` and
       ``viterbi_kernel_n_mpdcch`` in ``make test``

4 Radix-4 FFT butterfly
=======================

VFFT4 and its 128-point kernels (ISA section 6.7) were reviewed in the same
way before their design. The findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - F1
     - A first stage at shift 2 with ``x0 = (32767, 32767)``,
       ``x1 = (-32767, 32767)``, ``x2 = (-32767, -32767)`` and
       ``x3 = (32767, -32767)`` gives ``y1 = (32767, 32767)`` with no clamp,
       but VCMULR by ``W^16 = (23170, -23170)`` gives a real part of 46,339,
       clamped to 32,767, an error of 13,572. The shift bounds each part, not
       the modulus.
     - High
     - Shifts 0 to 3 are all legal. The kernels shift by 3 in the first stage
       and by 2 after it, which keeps the modulus below about 23,200, and the
       ISA states the scaling.
     - ``top_vfft4_worst``, ``top_n_vfft4_worst`` (the vectors above through
       both halves and VCMULR, a clamp at shift 2 and none at shift 3), and the
       kernel tests ``fft_kernel_*``
   * - F2
     - ``VFFT4 v0, v0, v2`` with half 0 writes ``v0`` and ``v1``, and the half 1
       that follows reads the new values as ``x0`` and ``x1``: from ``x0 = 1``
       and the rest zero it gives ``y2 = 0`` and ``y3 = 1 + j`` instead of 1
       and 1. A radix-2 VFFT4 loses its zero partners in the same way.
     - Medium
     - A programming rule in the ISA: the first half writes a pair disjoint
       from the sources of the second, and a radix-2 VFFT4 leaves its zero
       partners intact.
     - ``top_vfft4_halves``, ``top_n_vfft4_halves`` (disjoint and overlapping
       pairs in both orders, the case above, a radix-2 that overwrites its
       zero partner), ``model_selftest``
   * - F3
     - In the first stage of a 128-point transform at ``0x1000`` the quarter
       stride is 128 bytes, so the four loads and four stores of a group, and
       twiddle tables on 64-byte bases, all fall in banks 0 and 1, and a group
       takes about 11 cycles instead of 6.
     - Medium
     - The slot schedule overlaps the loads of a group with the stores of the
       group before, which fall in other banks, and the twiddle tables start
       at different bank offsets.
     - The kernel tests ``fft_kernel_*``, which fail when a transform with no
       other DTCM requester takes more cycles than it has bundles, and report
       the cycles under host load (``fft_kernel_load``).
   * - F4
     - Lesser points: the rounding add needs 19 bits (131,070 + 2 wraps in
       18), it was open whether an output of the other half sets STICKY and
       how 8 predicate bits cover a pair, VCMULR has no conjugating form for
       the inverse, the 4-4-4-2 digit order is not a bit reversal, and it was
       open whether VCMULR takes an odd destination.
     - Low
     - The ISA states the 19-bit add, that only written outputs set STICKY,
       that bit *i* enables lane *i* of both registers and that VCMULR takes
       any destination. The inverse kernel reads a conjugated twiddle table
       and the output order goes through an index table.
     - ``top_vfft4_extremes`` (parts of 131,070, -131,070 and -131,072 at
       every shift), ``top_vfft4_sticky`` (clamps in the other half and on
       disabled lanes), ``top_vfft4_masks`` (predicates and tails),
       ``top_vfft4_hazards`` (VCMULR into odd registers), their build N
       versions, and the inverse kernel tests ``fft_kernel_*`` for the
       conjugated table and the output order

5 Review of the QPP address generator plan
==========================================

The QPP engines, VLDQ, VSTQ and VEXTR in V0 (ISA sections 5.5 and 6.1) were
reviewed in the same way before their design. The findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - Q1
     - With K = 40, f1 = 3, f2 = 10 and Q0 at ``x = 0``, the bundle
       {BNEZ with a not-taken hint, taken; VLDQ ``v1``, Q0} commits and
       mispredicts on one edge. If the flush reloads the working copy from the
       old committed value ``P = 0, 13, 6, ...``, the next VLDQ gathers
       elements 0, 13 and 6 again instead of 24, 37 and 30, and the engine
       stays one access behind with no check firing. An engine setup in a
       RETT bundle, a VLDQ beside a TRAP, a single step and a debug write
       that reaches only the committed copy fail in the same way.
     - High
     - Every flush reloads the working copies from the state the committed
       copies take on that edge, which includes what the flushing bundle
       commits (mispredict, TRAP, RETT, synchronizing write, single step). A
       debug write updates both copies.
     - ``top_qpp_flush_branch``, ``top_qpp_flush_rett``,
       ``top_qpp_flush_trap``, ``top_qpp_step``, ``top_qpp_debug_write`` and
       their build N versions ``top_n_qpp_*``
   * - Q2
     - The ACS takes its systematic-plus-a-priori operand from a scalar
       register, but VLDQ leaves the eight a-priori values in vector lanes.
       With VEXTR only in V1, eight more V1 operations per eight steps give
       24 V1 operations, 3.0 cycles a bit.
     - Medium
     - VEXTR is also legal in V0, which has a scalar write port. The
       interleaved half-iteration issues 16 V1, 16 V0, 8 scalar and 30
       load-store operations in 16 bundles.
     - The whole-decode kernel tests ``turbo_decode_*`` (cycles a bit of each
       half-iteration against 2.5) and ``top_vextr_v0*``
   * - Q3
     - K = 40, 1,024 and 6,144 all give ``E = 128 f2 mod K = 0``, and K = 40
       and 1,024 also give the same H in every lane. A model and a design
       that both update H before P, or both drop E, then agree over whole
       blocks. At K = 1,008 (f1 = 55, f2 = 84, E = 672) the swapped order
       changes P at the second access and a dropped E at the third.
     - Low
     - The whole-decode runs include K = 1,008, and the random bundle
       generator covers E not 0 and H that differs across lanes.
     - ``turbo_decode_k1008`` and the cover points for E not 0 and for
       lane-varying H in the random tests

6 Review of the SECDED plan
===========================

The error correction of the DTCM (Cascais-DSP Interface Specification,
section 9, and Instruction Set, section 9.7) was reviewed in the same way
before its design, against the present bank, arbiter, DMA staging and merge
logic. The findings are listed below. Where the covering tests are not all in
place yet, the column says which are missing.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - E1
     - A load reads half H of word X with one bad bit in cycle T. In T+1 the
       write-back entry is loaded while a store granted in T+1 writes X. A
       cancel that compares writes only with a loaded entry misses it, and
       the write-back in the next idle cycle restores the old word. The
       merge write of a read-modify-write in T+2 escapes a comparison made
       at the grant in the same way.
     - High
     - Every macro write to the row and half of the entry cancels it, from
       the read-data cycle on, and a write in the read-data cycle stops the
       load.
     - ``dtcm_ecc`` (a write to the half one and two cycles after the
       corrected read, from each requester, direct and read-modify-write,
       then a read) and the bank checker ``a_wb_not_stale``, which also runs
       in ``ecc_random``, ``ecc_model`` and ``ecc_dma_load`` under random
       flips. At the top level ``top_ecc_write_after_read`` makes the case
       from LS0 and LS1, one and two cycles after the read, whole and as a
       byte. The host and the DMA make it only on the DTCM bench.
   * - E2
     - User code with IE = 1 runs {LW; TRAP 5} on an uncorrectable half. The
       trap entry clears IE before the error arrives, so a check of the
       current IE stops the core, while the same code without TRAP recovers.
       A restore load in a RETT bundle lands as a recoverable error in the
       interrupted code.
     - Medium
     - Each access carries the STATUS.IE under which its bundle committed.
       A 0 makes the error a double fault, otherwise it waits until IE is 1.
     - ``top_ecc_trap_wfi`` (LW beside TRAP), ``top_ecc_rett_fault`` (before
       a precise fault, and in a RETT bundle), ``top_ecc_pending`` (pending
       when an interrupt becomes eligible) and ``top_ecc_core`` (load with IE
       at 0).
   * - E3
     - An uncorrectable LW in bundle n commits n with the stored bits, and
       n+1 and n+2 commit before the trap, which breaks exceptions precise
       per bundle.
     - Medium
     - DATA_ERROR is an asynchronous machine-check event outside the
       per-bundle rule, taken as an interrupt is, with at most B + 2 younger
       bundles committed first.
     - ``top_ecc_core`` and ``top_ecc_qpp`` count the committed bundles for
       a load, a partial store, an unaligned vector load, a gather and a
       scatter against the bound, and the scoreboard of ``top_ecc_model``
       holds every DATA_ERROR of random scalar loads, vector loads, partial
       stores, gathers and scatters to it.
   * - E4
     - A VST at bank-word offset 2 writes half 0 partly and half 1 whole.
       Reading every half with an enabled byte reads half 1, and an
       uncorrectable half 1 blocks a store that replaces it.
     - Medium
     - A read-modify-write reads only the halves that keep old bytes and
       those a merged load uses. A half written whole is never read.
     - ``top_ecc_vst`` (unaligned and masked VST over bad whole and partial
       halves), the bank checker ``a_whole_half_unread`` in every DTCM and
       top-level run, and ``dtcm_ecc`` with whole and partial halves over
       uncorrectable ones.
   * - E5
     - An uncorrectable load followed by WFI with IE = 1 sleeps with the
       error pending, and a single step never takes it.
     - Low
     - A pending DATA_ERROR ends WFI, goes ahead of interrupts, and is taken
       by a single step before the step's bundle.
     - ``top_ecc_trap_wfi`` (WFI), ``top_ecc_step`` (single step with IE at 1
       and at 0) and ``top_ecc_pending`` (DATA_ERROR ahead of a pending
       interrupt).
   * - E6
     - A corrected load half of a merged LS0 and LS1 request got no
       write-back, because the merge rewrites only the store halves. A core
       reset cleared a latched ECC interrupt while the log kept its entry.
     - Low
     - Only the halves the merge writes skip the write-back. The ECC source
       is a level of the status bits.
     - ``top_ecc_core`` (a merged LS0 load and LS1 store whose corrected load
       half is written back), ``top_ecc_core_reset`` (the ECC interrupt taken
       after a core reset with a logged error) and ``dtcm_ecc`` (read-write
       requests, the write-backs judged by ``a_wb_corrected_word``).

7 Instruction cache review
==========================

The instruction cache for code in system memory (Cascais-DSP Interface
Specification, section 10) was reviewed in the same way before its design.
The findings are listed below. Where the covering tests are not all in place
yet, the column says which are missing.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - A hardware loop in external code is held in the loop buffer. An ITCM
       handler clears ``ICACHE_CTRL.ENABLE`` and returns with RETT. The
       reloaded loop state matches the buffer's tags, so the buffer replays
       the body, while the model raises FETCH_FAULT on the first body bundle
       after RETT. A host write clearing ENABLE leaves old lines in the queue.
     - High
     - Every write to ``ICACHE_CTRL``, from the core or the host, invalidates
       the loop buffer and flushes the fetch queue, and the core write is
       synchronizing.
     - ``top_icache_disable_handler`` and ``top_n_icache_disable_handler``
       (an ITCM handler clears ENABLE under an external loop held in the loop
       buffer, and the next bundle raises FETCH_FAULT, against the model).
       ``top_icache_disable_host`` and ``top_n_icache_disable_host`` (the host
       clears ENABLE under such a loop, and a bundle of the body faults within
       300 cycles instead of the 16,000 the loop would run). With the flush
       removed in a copy of the RTL, the host test failed and the handler
       test passed, because replay starts only after a fetched bundle whose
       next address is START, and the first bundle fetched after RETT already
       faults. ``top_icache_random_calls``, ``_b`` and
       ``top_n_icache_random_calls`` (random programs that clear ENABLE from
       ITCM code around a jump to external code, and from external code
       itself, against the model).
   * - C2
     - A demand miss on odd line n prefetches line n+1, which no region lets
       execute, so a device is read. A demand waiting for a busy slot keeps a
       grant that a host MPU write then withdraws.
     - High
     - A refill starts only from an execute lookup of its own line in the
       cycle before it enters its slot. A waiting demand is looked up again,
       the prefetch has a lookup of its own, and the MPU drain counts a
       refill from that lookup on.
     - ``icache_mpu`` (unit bench: MPU changes under random fetch, with the
       drain rule, any read of a denied line fails), ``top_icache_region_end``
       and ``top_n_icache_region_end`` (code up to the end of an executable
       region, with a memory model that fails any refill past it),
       ``top_icache_mpu_wait`` and ``top_n_icache_mpu_wait`` (a host MPU write
       that withdraws the awaited line while the demand waits for a slot
       whose prefetch the memory model holds: FETCH_FAULT, and no refill of a
       line outside the region after the write), the random calls tests
       (regions that end inside the code, with the same memory model), and
       the checker ``a_start_allowed``.
   * - C3
     - A miss waits on a slave that takes 15,000 cycles or never answers. The
       pipeline drains and EX2 stays empty, so no interrupt, DATA_ERROR or
       halt is taken.
     - High
     - While EX2 holds no bundle the commit stage is at a boundary in every
       cycle, and the redirect drops the fetcher's wait.
     - ``top_icache_wait`` and ``top_n_icache_wait`` (a refill held for
       4,000 cycles, an interrupt taken in place of the awaited bundle with
       the latency of 8 cycles, and a debug halt during the next wait, against
       the model). The slave of that test never answers the held refill
       before the test ends. ``top_icache_wait_error`` and
       ``top_n_icache_wait_error`` (a DATA_ERROR taken in place of the awaited
       bundle, judged from the trap registers), ``icache_hold`` (unit bench).
   * - C4
     - A miss registers in cycle 0, the request is taken in cycle 2, the
       line buffer fills by L + B + 1, and a macro write, a retry and F2
       follow, so a register stage anywhere misses L + B + 4.
     - Low
     - The lookup in the cycle the slot writes its line takes the line
       buffer directly, under a registered select.
     - ``top_icache_miss``, ``top_n_icache_miss``.
   * - C5
     - Random read errors belong to one transaction, and whether a fetch
       reaches the bus depends on hits and prefetches that the model does not
       see, so the model cannot predict FETCH_ERROR.
     - Low
     - At the top level an error is a fixed property of a code line, and
       transient errors are tested on the unit bench.
     - ``top_icache_errors`` and ``top_n_icache_errors`` (an executed
       erroring line), ``icache_random`` (transient errors on any beat, with
       an early last beat as AHB gives), ``top_icache_fault_order`` and
       ``top_n_icache_fault_order`` (failed and denied lines in both orders),
       and the random calls tests, which jump to failing lines, call a routine
       whose next line fails and is only prefetched, and found a window of two
       failed lines read again and again, because a failed line left its slot
       after one cycle. A failed line now stays in its slot until the slot is
       reused.
   * - C6
     - A core reset lands with a refill outstanding. A slot reset with the
       fetch unit lets a restarted core issue a new ID 4 read in the same
       half, so up to four cache reads are outstanding.
     - Low
     - A slot whose read is on the bus stays busy until that read's last
       beat has been discarded.
     - ``icache_core_reset`` (unit bench: repeated core resets with both
       slots reading, the memory changed under each reset, old data never
       returned, at most two reads outstanding), ``top_icache_core_reset`` and
       ``top_n_icache_core_reset`` (a core reset with refills out behind a
       slow slave, new code at the same address, an immediate restart judged
       by the model), and the checker ``a_two_reads``.
