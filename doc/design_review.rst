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
     - A shared read pool in 8-beat blocks sized for 8 reads, a write staging
       block per channel, and allotment not limited to an equal part.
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
