# Cascais-DSP

Cascais-DSP is a five-slot VLIW vector DSP core for LTE-M and NB-IoT
user-equipment basebands. A bundle of one to five 32-bit syllables issues each
cycle to a scalar slot, two load-store slots and two 128-bit vector slots. The
core has its own instruction and data TCMs, an MPU and a host port, and runs
at a target clock of 307.2 MHz.

This is release 1.0 with three items of later work, the Viterbi
add-compare-select VVACS, the radix-4 FFT butterfly VFFT4 and the QPP address
generator of the load-store unit with its gather VLDQ and scatter VSTQ, and
two more, SECDED on the data TCM and an instruction cache for code in system
memory, whose verification is not complete (see Known issues). The features
below work in both builds unless a build is named, every figure under
"Measured results" names the make target that measured it, and what is missed
or untested is listed under "Known issues". Build M has a 128 KiB DTCM, the
turbo instructions and an AXI4 system master. Build N has a 64 KiB DTCM and an
AHB5 master, and takes the turbo instructions as illegal.

## Block diagram

```
              +--------------------------------------------------------------------+
  s_axi_* <-->| cas_sys: AXI4 slave, register bus, SYS and DBG registers           |
              |    | host DTCM      | host ITCM        | register bus              |
              |    v                v                  v                           |
              | cas_dtcm  <---- cas_core -------------------------------------+    |
              | 8 banks   |     cas_fetch  ITCM, align, loops, loop buffer,   |    |
              | arbiter   |                cas_icache 8 KiB, 2 refill slots --+--+ |
              | SECDED,   |     cas_decode steer, scoreboard, bypass,         |  | |
              | error log |                commit, register files             |  | |
              |   ^       |     cas_scalar   | cas_v0 MAC, ALU, ext, VVACS,   |  | |
              |   |       |     cas_lsu, QPP |        VFFT4, VEXTR            |  | |
              |   |       |                  | cas_v1 ALU, permute, pack, ACS |  | |
              |   |       +---------------------------------------------------+  | |
              |   +------ cas_dma: 4 channels, read pool, write staging ---+     | |
              |                                                           v     v  |
              |      cas_sysbus_merge: refills ahead of DMA reads, by ID ----------|--> m_axi_* (M)
              | cas_mpu: 16 regions, 5 lookup ports, traps, interrupts             |--> m_ahb_* (N)
              +--------------------------------------------------------------------+
  irq[15:0] -->  synchronizer --> cas_mpu interrupt controller
```

## Features that work now

- Bundles of one to five syllables, steered to the scalar, LS0, LS1, V0 and
  V1 slots, with the bundle rules and illegal-instruction trap of the ISA.
- Fully interlocked in-order pipeline (F1, F2, AL, DE, EX1 to EX4) with a
  scoreboard, operand bypass from every result stage, precise per-bundle
  traps, privilege, domains and double-fault stop. Loads write back in
  order, so a load issues behind an older load of the same destination
  without waiting; only results written at commit wait for it.
- Scalar ALU, two-stage 32x32 multiply, branches with static hints, loop
  setup, CSRs and predicate logic.
- V0: eight real or four complex 16x16 MACs a cycle into 32-bit accumulator
  pairs, rounding shifts with saturation, vector ALU, turbo extrinsic (build
  M only), the Viterbi add-compare-select VVACS for the tail-biting
  convolutional code of rate 1/3 and constraint length 7, one a cycle, and
  VEXTR, the lane-to-scalar move, through V0's scalar write port.
- VFFT4 in V0: four radix-4 decimation-in-frequency butterflies a cycle on
  complex lane pairs, forward or inverse, with a rounding shift of 0 to 3 and
  saturation, writing two of the four outputs to a register pair. The
  128-point forward and inverse FFT kernels of ISA section 10.4 run on it with
  VCMULR twiddles and V1 interleaves.
- V1: vector ALU, shuffles, soft-bit pack to 8, 6 and 4 bits and unpack,
  turbo forward and backward ACS (build M only).
- Two address generators with post-increment, circular and bit-reversed
  modes, unaligned 128-bit accesses over two or three banks, predicated
  stores, merging of same-bundle accesses, MPU checks on the first and last
  enabled byte.
- Two QPP engines in the load-store unit (ISA section 5.5), each holding a
  base, a block size and eight lane indices and increments, with setup and
  readback syllables. VLDQ gathers and VSTQ scatters eight halfwords of a
  quadratic permutation interleaver in one DTCM request of one bank a lane,
  with the lane checks, the window check against the DTCM and one MPU region,
  the QPP_FAULT cause, and working copies that a flush reloads from the
  committed state. The engines are read and written by the debugger.
- The whole turbo decode of ISA section 10.5 (build M), eight half-iterations
  with the a-priori gather and extrinsic scatter through the QPP engines,
  bit-exact with the fixed-point model at K = 40, 1,008, 1,024 and 6,144.
- Eight-bank DTCM with a weighted round-robin arbiter, urgency and per
  requester wait bounds.
- SECDED on the DTCM in both builds (Interface Specification, section 9): a
  (39,32) Hsiao code on each bank half, correction on every read while
  ``SYS_ECC_CTRL.CHECK`` is 1, reads of only the halves an access uses,
  a write-back entry per macro that repairs a corrected half in an idle bank
  cycle and is cancelled by any newer write, a status, count and error log on
  the SYS page, an injection register, the ECC core interrupt source and two
  host interrupt bits. An uncorrectable half gives the core DATA_ERROR, an
  asynchronous machine-check trap (Instruction Set, section 9.7), stops a DMA
  channel with cause DATA_ERROR, and answers the host with SLVERR.
- ITCM fetch with alignment across lines, two nested hardware loops with
  element-mode tail masks, and a 64-bundle loop buffer.
- An 8 KiB two-way instruction cache for code outside the block window
  (Interface Specification, section 10), enabled by `ICACHE_CTRL`. It is
  split into even and odd halves like the ITCM, looked up in F1 from the
  fetch line's registered address and selected in F2 from registers, so a
  warm cache runs code in the cycles of the ITCM, loops and the loop buffer
  included. Two refill slots, one a half, with next-line prefetch; each
  refill starts only from an execute lookup of its own line. Invalidation of
  all lines or of one line from the core or the host, with the loop buffer
  and fetch queue flushed, FETCH_ERROR for a bundle that takes a syllable
  from a line whose refill failed (the failed line stays in its slot until
  the slot is reused), hit and miss counters, and a commit point while fetch
  waits on the bus.
  Refills use ID 4 on the system master beside the DMA, marked as
  instruction reads in `m_axi_arprot` or `HPROT`.
- MPU with 16 regions, supervisor and per-domain user permissions, lock, and
  ordering of MPU writes against accesses in flight.
- Interrupt controller with 16 synchronized lines, DMA done and error events
  and a core doorbell, 4-bit priorities, nesting on a priority stack, and WFI.
- Host AXI4 slave with INCR, WRAP and FIXED bursts and narrow transfers, the
  control register bus with a bounded host wait, debug halt, resume, step,
  breakpoints and register access.
- Four-channel DMA engine with descriptor chains, 2-D strides, a domain and a
  weight per channel, abort and error recovery (a RANGE error on a later row
  after the earlier rows are moved), shared read and write staging pools,
  weighted fair picks of DTCM words and system bursts that keep the turns a
  busy channel misses while it briefly has no work, a read pool shared by
  weight, and an AXI4 master (8 reads and 8 writes outstanding, build M, with up to
  two cache reads beside them) or an AHB5 master (build N). A system burst
  stays pending for the MPU until its last read beat or its write response,
  and a new weight counts from the next pick.

## Instruction cache registers

The cache registers sit on the SYS page (Cascais-DSP Interface Specification,
sections 4.1 and 10). Core accesses need supervisor mode, and a core write to
the first three synchronizes fetch.

| Offset | Register | Access | Use |
|---|---|---|---|
| 0x100 | `ICACHE_CTRL` | RW | Bit 0 ENABLE, reset 0. Every write flushes the loop buffer and fetch queue |
| 0x104 | `ICACHE_INV` | W1S | Bit 0 invalidates every line |
| 0x108 | `ICACHE_INV_ADDR` | WO | Invalidates the line holding the written address |
| 0x10C | `ICACHE_HITS` | WC | Saturating count of lines found valid by fetch reads |
| 0x110 | `ICACHE_MISSES` | WC | Saturating count of refills started |

## Documents

| Document | Contents |
|---|---|
| `doc/isa.rst` | Instruction set, encodings, semantics, turbo kernel schedule |
| `doc/interface.rst` | Ports, address map, registers, host port, resets, ordering, DTCM error correction |
| `doc/microarchitecture.rst` | Units, pipeline, stalls and commit |
| `doc/design_review.rst` | Review findings, fixes and the tests that cover them |
| `doc/verification.rst` | Testbench, tests, cover points and results |
| `doc/formal.rst` | Proved properties, depths, assumptions and results |
| `mutants/README.rst` | The table of deliberate test bugs and how it is run |
| `include/cas_regs.h` | Register header for software |
| `tools/README.rst` | Which tool runs each step, and tool versions |

## Building and testing

The test command is:

```
make lint test elab formal mutants-ci coverage
```

`make lint` runs Verilator and slang on both builds. `make test` builds every
bench once with coverage instrumentation, through a compiler cache in the
build folder, and runs the turbo, Viterbi and FFT model checks and every unit
and top-level test in `dv/tests.list`, longest first by `dv/test_times.tsv`. `make elab` checks both builds, and
each unit alone with its build's parameters, for latches, loops,
undriven or multiply driven nets and undriven output bits. `make formal` runs
the proofs in `formal/`, and `make mutants-ci` runs the live rows of
`mutants/table.tsv`, taking each row's run on the unchanged design from
`make test`. `make coverage` reports the RTL's line and branch coverage and
the cover bins of that run, and runs the tests itself only when the sources
changed after it. `make test-times` records the run times of the last
`make test`. The benches' models are compiled at `-O1`, and the two DMA
benches, whose testbench is one large function, without optimization.
`.ci/run` installs what is missing, runs `make lint`, `make elab` and `make
formal` beside `make test`, and `make coverage` beside `make mutants-ci`, each
into its own log, and prints each one's verdict, wall time and CPU seconds.
`make synth` and `make pnr` run outside CI.
The tools behind each target are listed in `tools/README.rst`.

## Measured results

The figures below were measured by the make target named with each, against
the customer's targets.

| Figure | Target | Measured | Make target (test) |
|---|---|---|---|
| Turbo half-iteration, K = 1,024 | at most 2.5 cycles a bit | 2.473 cycles a bit, extrinsics bit-exact with the fixed-point model | `test` (`turbo_kernel_nominal`, `turbo_kernel_saturated`) |
| Whole turbo decode, 8 half-iterations with the QPP gather and scatter (build M) | at most 2.5 cycles a bit in each half-iteration | at most 2.278 (K = 1,008), 2.272 (K = 1,024) and 2.202 (K = 6,144) cycles a bit in any half-iteration; 3.075 in the first half-iteration at K = 40 and 2.575 to 2.600 in the others (missed, see Known issues); every extrinsic and decoded bit bit-exact with the fixed-point model, clean blocks decoded to their sent bits | `test` (`turbo_decode_k40`, `turbo_decode_k1008`, `turbo_decode_k1024`, `turbo_decode_k6144`) |
| Whole turbo decode under host load on the DTCM, K = 1,024 | at most 2.5 cycles a bit | 2.716 to 2.733 cycles a bit over the eight half-iterations (missed, see Known issues), every wait within 2 cycles | `test` (`turbo_decode_load`) |
| Loop overhead, nested inner loops of 1, 8 and 64 bundles with a masked tail | 0 cycles | 0, 0 and 0 cycles | `test` (`top_loop_overhead`) |
| Loop overhead, LOOPI with 0 to 300 trips and bodies of 1 to 64 bundles, single and nested, plain, element and tail, two runs each | 0 cycles | 0 in 1,438 of 1,440 runs, 1 in 2 (both builds) | `test` (`top_loop_sweep_strict`, `top_n_loop_sweep_strict`) |
| Loop overhead, LOOPR whose count is written at or beyond the distance of ISA section 7.1 | 0 cycles | 0, except 1 cycle on the first run of a count of 0 whose END is a line away (9 of 1,152 runs) | `test` (`top_loop_sweep_strict`, `top_n_loop_sweep_strict`) |
| Interrupt latency, line sampled high to the handler's first bundle in EX2 | none given (ISA section 9.5 states 8) | 8 cycles, and 7 from a doorbell write (both builds) | `test` (`top_irq_latency`, `top_irq_latency_internal`) |
| Longest DTCM wait, both load-store slots (with QPP gathers and scatters), the host and all four DMA channels loading the TCM | at most 8 cycles | LS0 3, LS1 4, DMA 5, host 5 (build M), LS0 3, LS1 5, DMA 5, host 5 (build N) | `test` (`top_dma_load`, `top_n_dma_load`) |
| Longest DTCM wait, both load-store slots and the host saturating the TCM | at most 8 cycles | LS0 2, LS1 3, host 4 (build M) | `test` (`top_dtcm_load`) |
| Longest DTCM wait, four random requesters at full load, unit bench | at most 8 cycles | 7 | `test` (`dtcm_stress`, `dtcm_bounds`) |
| DMA channel share of DMA bank cycles over 10,000 cycles | within 10 percent | worst 0.6 percent (M), 3.7 percent (N) | `test` (`dma_share`, `dma_n_share`) |
| DMA channel share over the 10,000 cycles after new weights are written to four busy channels | within 10 percent | worst 0.8 percent (M), 8.1 percent (N) | `test` (`dma_share_change`, `dma_n_share_change`) |
| DMA channel share over 10,000 cycles with one channel that moves data to system memory at weight 15, against channels at 1 to 10 of both directions, against three more to system memory, and with a slave of 40 to 44 cycles | within 10 percent | worst 0.5 percent (M), 6.2 percent (N) | `test` (`dma_share_skewed`, `dma_n_share_skewed`) |
| DMA channel share of DMA bank cycles under full TCM load over 10,000 cycles | within 10 percent | worst 0.8 percent (M), 0.5 percent (N) | `test` (`top_dma_load`, `top_n_dma_load`) |
| DMA channel share under that load with the weight of 15 on each channel in turn, two that move data to system memory and two into the DTCM, and 1 on the others, self-linked descriptors of 16 KiB or 2 KiB | within 10 percent | worst 1.9 percent (M) and 3.8 percent (N) with 16 KiB, 2.4 percent (M) and 5.3 percent (N) with 2 KiB; every channel at 15 within 0.4 percent (M) and 1.0 percent (N) of its share | `test` (`top_dma_share_skewed`, `top_n_dma_share_skewed`, `top_dma_share_skewed_short`, `top_n_dma_share_skewed_short`) |
| Longest DTCM wait under the same full load with the check on and random single-bit flips | at most 8 cycles | LS0 4, LS1 5, DMA 5, host 5 (build M), LS0 3, LS1 5, DMA 5, host 5 (build N), no half uncorrectable | `test` (`top_ecc_dma_load`, `top_n_ecc_dma_load`) |
| DMA channel share under that load over 10,000 cycles | within 10 percent | worst 0.3 percent (M), 0.6 percent (N) | `test` (`top_ecc_dma_load`, `top_n_ecc_dma_load`) |
| Younger bundles committed before DATA_ERROR is taken | none given (ISA section 9.7 states at most B + 2, 10 with the reset bounds) | 2 for a load, a partial store, an unaligned vector load, a VLDQ and a VSTQ with no wait | `test` (`top_ecc_core`, `top_n_ecc_core`, `top_ecc_qpp`, `top_n_ecc_qpp`) |
| DATA_ERROR entries of random programs with flips of weight 1 and 2, judged by the ISA model | none given | 184 entries over six runs, each within the bound of 10 younger bundles and with its TVAL, from 27 scalar loads, 121 VLD, 3 VLDQ, 31 partial stores and 4 VSTQ; 64 host accesses refused with SLVERR and 14 of 49 DMA rows stopped with DATA_ERROR as the model expected; every stored code word equal to the model's | `test` (`top_ecc_model`, `_b`, `_c`, `_d`, `top_n_ecc_model`, `_b`) |
| DMA AXI4 transactions outstanding | 8 reads and 8 writes | 8 and 8 | `test` (`dma_outstanding`) |
| DMA reads in flight, four channels streaming from a slave whose first beat comes 100, 110, 150 or 200 cycles after the address (build M) | 8 reads outstanding | at least 6 in every cycle, 7.14 to 7.52 on average; 5,320, 4,920, 3,776 and 2,920 words in 10,000 cycles (build N, one burst at a time: 676, 624, 480 and 368 words, a burst on the bus in 98.3 to 99.1 percent of the cycles) | `test` (`dma_stream_latency`, `dma_n_stream_latency`) |
| Viterbi decode kernel, tail-biting code of rate 1/3, K = 7, ACS loop | none given (ISA section 10.3 states four cycles a trellis step) | 4.000 cycles a step in both builds, decisions and decoded bits bit-exact with the fixed-point model, every clean full-scale block passing its CRC; 4.102 cycles a step under host load on the DTCM | `test` (`viterbi_kernel_mpdcch`, `viterbi_kernel_npdcch`, `viterbi_kernel_clean`, `viterbi_kernel_load` and their `_n_` versions) |
| Viterbi decode of one control block (passes, best state, traceback) | none given | 18.8 to 23.6 cycles a decoded bit (K = 45 over two passes to K = 31 over three) | `test` (same tests) |
| VVACS back to back in the kernel's slot schedule | none given (ISA section 10.3 states one a cycle) | 8 steps in 33 bundles and 33 cycles (both builds) | `test` (`top_vvacs_timing`, `top_n_vvacs_timing`) |
| FFT kernel, 128 points, forward and inverse | none given (ISA section 10.4 states 200 bundles with no stall) | 200 cycles a transform in both builds and both directions, and 216 to 224 under host load on the DTCM; every output bit-exact with the fixed-point model, within 7.1 LSB of a floating-point FFT at the kernel's scaling (worst 2.069 LSB) and STICKY clear | `test` (`fft_kernel_random`, `fft_kernel_tone`, `fft_kernel_full_scale`, `fft_kernel_round_trip`, `fft_kernel_load` and their `_n_` versions) |
| FFT round trip, inverse of the forward transform | none given (ISA section 10.4.7 bounds it by 10.7 LSB of the input divided by 512) | worst 1.327 LSB | `test` (`fft_kernel_round_trip`, `fft_kernel_n_round_trip`) |
| Code from a warm instruction cache against the same code in the ITCM at the same offset within 64 bytes (loops, nested loops, a masked tail, a 64-bundle body in the loop buffer) | exactly the same cycle count | 388 cycles for 331 bundles from both, every commit in the same cycle, in both builds (cold: 388 in M, 396 in N) | `test` (`top_icache_timing`, `top_n_icache_timing`) |
| Demand miss over a hit, fixed-latency slave, idle master | at most L + B + 4 cycles | worst 16 (M, L = 13 measured on the bus, B = 4, limit 21) and 12 (N, L = 1 measured on the bus, B = 8, limit 13) | `test` (`top_icache_miss`, `top_n_icache_miss`) |
| Demand miss behind a prefetch of another line in its half, over a hit, same slave and master | at most 2 (L + B) + 4 cycles (ISA section 10.1) | 18 (M, limit 38) and 17 (N, limit 22) | `test` (`top_icache_miss_prefetch`, `top_n_icache_miss_prefetch`) |
| DTCM requests of one-bundle and two-bundle loops of loads to one or two destination registers, 64 trips, no bank conflict | none given (Microarchitecture section 2.1 states one a load slot and cycle) | a request in every cycle (64 bundles in 64 cycles, 128 in 128) in all eight loops, in both builds; under host load only refused cycles are added | `test` (`top_load_after_load`, `top_n_load_after_load`) |
| Interrupt latency while fetch waits 4,000 cycles on a held refill | none given (ISA section 9.5 states 8) | 8 cycles, the interrupt taken in place of the awaited bundle (both builds) | `test` (`top_icache_wait`, `top_n_icache_wait`) |
| Longest DTCM wait under the full load of `top_dma_load` with the core's program in system memory and its refills on the system master | at most 8 cycles | LS0 4, LS1 5, DMA 6, host 6 (M), LS0 3, LS1 4, DMA 5, host 5 (N) | `test` (`top_icache_dma`, `top_n_icache_dma`) |
| DMA channel share under that load over 10,000 cycles | within 10 percent | worst 0.5 percent (M), 0.6 percent (N) | `test` (`top_icache_dma`, `top_n_icache_dma`) |
| DMA reads outstanding beside cache refills, build M | 8 reads | 8 DMA reads and 2 refills outstanding | `test` (`top_icache_random_dma`) |
| Fixed-point turbo loss at FER 0.01, rate 1/3, 8 half-iterations | within 0.3 dB | below 0.3 dB at 90 percent confidence (reduced run) | `test` (`dv/turbo/model/check_model.py`) |

The full FER sweep (`dv/turbo/model/turbo_float.py --full`, outside CI, 10,000
frames a point) put the fixed-point decoder 0.166 dB behind the floating-point
one at FER 0.01.

`make formal` proves the DTCM wait bound (k-induction, with eight-bank
requests and read-modify-write holds among its assumptions), MPU containment,
the window form of the MPU lookup, the MPU's registered answer to the DMA,
the loop-counter sequencing, and the single-bit correction and double-bit
detection of the DTCM code for every data word, and checks the instruction
cache's line contents against its refills to depth 20, with covers of hits
in both ways of each half, a forward and invalidations beside a valid way and
during a read reached within depth 18, and its LRU victim to depth 27, 31 of
31 checks. In the last full run of `.ci/run` (on a clean clone with an empty
`HOME`), `make test` passed 482 tests, with the 9 known failures listed in
`dv/known_failures.txt`, each failing only on its listed miss, and the
turbo, turbo decode, Viterbi and FFT model checks. `make mutants-ci` killed
all 92 of its live rows, and `make coverage` reported 99.2 percent of the
RTL's lines and 98.2 percent of its branches against a 90 percent target,
with all 472 cover bins hit. The bound checkers of `rtl/chk` run in every
top-level test.

That run took 1,312 s on this machine's 8 cores, beside the layouts of both
builds (four jobs each): `make test` 631 s (3,962 CPU seconds), with `make
lint` (81 s), `make elab` (12 s) and `make formal` (194 s) beside it, and
`make mutants-ci` 677 s (4,306 CPU seconds), with `make coverage` (122 s)
beside it. The machine ran faster than in the run before, which took 2,083 s
with nothing beside it: the same two tests, `top_ecc_model` and
`top_dma_load`, took 22.2 CPU seconds in this run against 41.5 in that one.

The host port model ends a test after 100,000 cycles without a handshake,
which kills M076 in 13 s, where it once reached the 300 s wall limit of a
mutant test. Compiling the models at
`-O1` cut the build of a top-level bench from about 790 to 470 CPU seconds
and made its tests 7 to 17 percent slower, and the DMA benches build in about
100 CPU seconds unoptimized against 300 before. The loop-counter and MPU
register proofs run on bitwuzla, which took a sixth of the CPU time of yices
at the same depths. Each bench has its own Verilator prefix, because ccache
keeps one of two precompiled headers written at once under one key, and every
build joins one make jobserver, so a mutant copy reuses the objects of `make
test` and compiles its own units on every free slot.

`make synth` maps build M to 305,389 cells (124,782 um2 with the SRAM
macros) and build N to 302,365 cells (124,221 um2) at the slow corner. Timed
with ideal clocks and wires by fan-out, before any buffering, the worst setup
slack is -480.5 ps in build M and -729.0 ps in build N, both from the line
fetcher's F2 PC to its loop state; 245 of build M's 2,000 worst endpoints
and 52 of build N's are in the DMA channels, and none in the DMA's picks or
pools. The synthesis estimate of the layout (wires, clock tree and port
buffers) puts the same netlists at +14 ps and +18 ps. Synthesis of one RTL
with one job count gives the same netlist every time (three and four jobs
gave the same netlists of the present RTL), but small unrelated RTL changes
move these figures, by up to about 350 ps at the ideal-clock figure, and
change which start is worst. Each layout below meets setup at both corners.

`make equiv-synth` proves the synthesized netlist of each build equal to the
RTL from any power-up state: build M in 261 s and build N in 254 s of the
equivalence checker (about 315 s and 304 s of wall time with the synthesis,
three jobs each, partly at the same time), on the present RTL.

`make gate-test` runs the top-level test `smoke` on each build's synthesized
netlist, once for each SRAM fill seed of `GATE_SEEDS` (1, 2 and 3 by
default), and `make gate-reset` finds `host_irq`, `halted`, `fault`,
`fault_addr`, `fault_synd` and every valid and ready of the host port and the
system master known after a reset from X. Both passed in both builds on
the synthesized netlists from which the layouts below were made, `make
gate-test` with all three fill seeds. In
`make gate-test` the SRAM models start with random words, as SRAM does at
power-up, because the fetch unit scans a whole two-line ITCM window for a
loop of no trips, and unwritten words past the program carried X into the
fetch PC in the gate-level run. `make gate-reset` starts them at X. The
top-level random tests fill the ITCM beyond the program and the DTCM the
program leaves unused with random words and compare the whole DTCM with the
model, and no effect of a word that is never committed has been seen.

Each build is laid out whole, with all 31 SRAM macros, by `make pnr
FLOW_BUILD=m` or `make pnr FLOW_BUILD=n`, from one flow configuration
(`syn/config.mk`) and one SDC (`syn/cas_top.sdc`). Every port but the clock
takes 40 percent of the period as its maximum delay and 5 percent as its
minimum. Once the clock tree is built, the delays count from the clock at a
register of median latency (`syn/time_ports.tcl`). The macros are placed by
`syn/macros.tcl`, the ITCM and the loop buffer on the west edge beside fetch,
the four instruction cache macros in a third column east of them, the DTCM
banks in two rows on the east edge around the arbiter and the load-store
path, and the DMA pools on the south edge between them. The macros of each
ITCM column stand 12 um apart, so that the wires of the outer column can also
pass between those of the inner one. Setup is repaired to 150 ps above zero
after the clock tree and after global routing, and hold to 80 ps. Slew and
load are repaired to 10 percent inside their limits, and once more on the
global routes after the setup and hold repair there, in up to six passes
until no pin is past a limit (`syn/route_repair.tcl`). A layout passes when
every net is routed, no DRC violation is left after routing, every port but
the clock has a minimum and a maximum delay, setup and hold are met at both
corners (WC and BC), and no pin is past its maximum slew, capacitance or
fan-out at either corner unless `syn/limit_waivers.txt` waives it with a
reason. The limits are the libraries' own (a slew of 320 ps at the standard
cells and 227 ps at the SRAM macros), and no library sets a fan-out limit. No
violation is waived. `make equiv` proves the routed netlist equal to the RTL
from any power-up state. The results on the present RTL are listed below.
Both builds were laid out from commit 4a7ff38, whose RTL is the present RTL
(the later commits change the documents and the run records only), at the
same time, four jobs each, beside a run of `.ci/run`: `make pnr` took 1,686 s
of wall time for build M and 1,646 s for build N, synthesis included. Both
routed netlists were then proved at the same time, three jobs each, beside
the gate-level runs.

| Build | Cells after routing | Area (um2) | Setup WC (ps) | Hold WC (ps) | Setup BC (ps) | Hold BC (ps) | Slew, capacitance and fan-out pins | Unrouted nets | DRC violations | Layout | Equivalence |
|---|---|---|---|---|---|---|---|---|---|---|---|
| M | 518,273 | 143,614 | +188.1 | +88.3 | +390.1 | +14.8 | 0 | 0 | 0 | passed | proved (714 s) |
| N | 511,551 | 142,762 | +202.7 | +70.5 | +495.8 | +16.2 | 0 | 0 | 0 | passed | proved (611 s) |

Cells after routing count the hold and port buffers but no filler or tap
cells, and the area includes the SRAM macros. Against layouts of the same
RTL with a hold repair margin of 50 ps, the margin of 80 ps added 54,103
cells to build M and 52,196 to build N. The worst setup path of build M runs from the line fetcher's F2 PC
to its loop state, and build N's from a multiply register of the scalar
slot to the AGU pointer of EX2. The worst hold path of build M ends at an
instruction cache macro, from the refill buffer, and build N's at a held
operand register of the decode stage, both at BC.
No script or patch of an ECO or a metal change exists; every layout is a
whole run of `make pnr`. Excerpts of the logs of these runs, the synthesis,
the layout, both proofs and the gate-level runs of each build, are kept in
`tools/runs/`.

## Known issues

The known issues are listed below, one line each with its reason.

- The verification of the instruction cache has gaps. The random programs
  that call between the ITCM and external code (`top_icache_random_calls`
  and its `_dma` and `_irq` versions) run under host invalidations, ENABLE
  changes from the core, single steps, denied, region-crossing and failing
  lines, DMA traffic or interrupts, but with MPU regions that stay as the
  prologue set them; random MPU writes under cached fetch run only on the
  unit bench (`icache_mpu`), and the host clears ENABLE only in the directed
  `top_icache_disable_host`. No random run combines DMA traffic and
  interrupts with the calls.
- The bounded proof of the cache (`formal/icache`) runs at two sets, 16
  external lines and four free bits a beat, to depth 20, and its covers
  reach a hit in each way of a set of each half within depth 18. It is not
  an unbounded proof: a case that needs more than about two refills and
  their hits in one set before the failing lookup is outside it. The LRU
  check runs to depth 27 without line data.
- The saturation of `ICACHE_HITS` and `ICACHE_MISSES` is not tested, because
  it takes 2^32 events.
- `top_icache_disable_handler` also passes with the flush on a cache setting
  removed, because the first bundle fetched after RETT already faults before
  the loop buffer could replay. Only `top_icache_disable_host` shows that
  flush.

- The verification of SECDED on the DTCM is not finished. The random
  programs of `top_ecc_model` run with flips of weight 1 and 2 and are
  judged by the ISA model, DATA_ERROR entries, their TVAL and the bound on
  younger bundles included, but they produced no failing merged request and
  no failing access with IE at 0. There CHECK changes only while the core
  is halted, because the model does not know the grant cycle of an access
  in flight. `top_ecc_check_toggle` changes it while the core runs and
  judges only the DATA_ERROR entries. The model judges host reads and
  writes, the injection for the host and DMA rows from the DTCM at halts,
  but does not follow the injection for the core and the DMA, DMA
  descriptor reads and writes into the DTCM, the count or the log, which the
  directed tests and the DTCM bench check.
- The ECC interrupt source is taken only by the directed tests
  `top_ecc_core_reset` and `top_irq_sources`. In the second the bench sets
  the model's ECC level once the host read that raises it has returned, and
  treats the source as armed while the read is out. No random top-level
  test takes it, because the model does not follow `ECC_STATUS` itself.
- The decode bench ties the DATA_ERROR input of the commit stage to 0, so
  the take and stop paths of DATA_ERROR are checked only by the top-level
  ECC tests.

- At the top level the channel of a DMA grant is not a port of the DTCM
  interface. The full-load share is taken from the DTCM address each channel
  owns and compared with an internal register of the DMA request stage.
- A register-count loop whose count register is written closer to the setup
  than ISA section 7.1 allows costs up to 5 cycles when it has three trips or
  fewer. A loop of no trips costs one cycle in the three cases listed in ISA
  section 10.1: a LOOPR whose END is not yet fetched, on its first run, a
  LOOPI whose setup reaches the align stage in the cycle its line is read,
  and a LOOPI sharing a line-aligned END with the loop set up just before it.
- A system slave that never accepts a burst, or never completes one it
  accepted, keeps the DMA's `pending` (and, for a refill, the cache's) high.
  An MPU write then waits, and while it waits no DMA channel starts an
  access; only a block reset releases the channels without the slave, as the
  interface specification (section 4.7) states. Without a waiting MPU write
  the engine goes on, however slowly the slave answers.
- The weight-change test of the DTCM arbiter (`dtcm_wrr_change`) allows a
  requester, in one wait that spans a change, its credit left from before the
  change (at most the smaller of its old and new weight) beside a round of its
  new weight. That bound was reasoned from the credit cut and not proved. In
  its 16 phases such waits reached up to four grants above the new weight,
  within the bound; the arbiter without the cut exceeded it.
- At synthesis of the present RTL, timed with ideal clocks and wires by
  fan-out, the line fetcher's loop state misses the clock by up to 480.5 ps
  in build M and 729.0 ps in build N (both from its F2 PC), and its PC by
  401.1 ps (M) and 521.7 ps (N); the AGU pointer of EX2 by 317.7 ps (M) and
  232.7 ps (N); and the DMA channels' row registers by 182.5 ps (M) and
  75.5 ps (N), an address from a channel's descriptor register (section
  "Measured results"). The layouts of both builds meet the clock after
  repair. A further restructuring of the fetch decisions (worked out for
  both values of a pending loop count, or a registered reload select in the
  line fetcher) and a registered joint pick in the DMA of build N were not
  tried.
- Both layouts meet hold at the BC corner by only 14.8 ps (M) and 16.2 ps
  (N), after a hold repair margin of 80 ps, because detailed routing takes
  hold slack after the repair, and the repair at the clock tree stops at its
  buffer limit. With a margin of 50 ps a layout of build M missed hold by
  7.0 ps at a register of the vector register file that feeds itself back,
  and with 30 ps by 1.5 ps at the write data of a DTCM macro.
- The loop overhead target is missed by one cycle in the first-run cases of
  a count of 0 listed above, so `top_loop_sweep_strict` and
  `top_n_loop_sweep_strict` and five grid tests of the fetch bench are known
  failures, each allowed to fail only on the listed cases. Two attempts were
  made at each.
- The top-level scoreboard checks an interrupt entry against the exact cycle
  in which the controller offers it, but it falls back to an 8-cycle window
  for bundles with a control-register access, for cycles with no bundle in
  EX2, for armed DMA and doorbell events, and for the cycles around a host
  write to the IRQ page. An entry one cycle early or late is caught by
  `top_irq_latency` and `top_irq_lines`, not always by the random tests.
- In `top_debug_break_halt` a halt request that arrives while the HALT write
  is still on the register bus can stop the core before or after the
  breakpoint, which the ports cannot tell apart, so those stops are checked
  to read DEBUG or BREAK only.
- The Viterbi kernel is built for each block with its size and pass count as
  constants, and runs with no interrupt, DMA transfer or debug halt in its
  loop. The kernel's NumPy model and the VVACS of the ISA model are written
  from the same specification section, so a misreading shared by both is
  caught only by the CRC of the clean blocks.
- The FFT kernels, their NumPy model, the VFFT4 of the ISA model and the
  RTL are all written from ISA section 6.7, so a misreading shared by all is
  caught only by the comparison with the floating-point FFT. The error bound
  of ISA section 10.4.7 (7.1 LSB) is loose against the 2 LSB seen, the round
  trip keeps only about 7 bits of each input part, and the kernels are
  straight-line code for one DTCM layout that runs with no interrupt, DMA
  transfer or debug halt.
- The Viterbi and FFT kernel tests run without the turbo kernel's check that
  the host port refuses transfers during reset.
- The DMA testbench compiles into one C++ function of about 78,000 lines, so
  the two DMA benches are built without optimization, and their tests take
  about 4.6 times the CPU time they took at `-Os`.
- The mutant row M049 (VMUL marked as a sticky writer) survives and is
  waived with its reason in `mutants/README.rst`. It was not proved
  equivalent by a formal tool. The waived row M058 left the table, because
  its line is gone: a DTCM request now names the halves it reads.
- The mutant row M061 (the predicate of every QPP syllable read) survives
  every test, so it stays out of `make mutants-ci`. `mutants/prove.py M061`
  proves it equivalent to the design with eqy, for `cas_decode` of both
  builds (32 min for build M and 52 min for build N), and no make target or
  CI step runs that proof. The Instruction Set gives no issue cycle for an
  illegal bundle, and the design issues one without waiting for any operand.
- The whole turbo decode misses the 2.5 cycles a bit at K = 40 (3.075 in the
  first half-iteration, which waits for its own setup, and up to 2.600 in the
  others, because five windows of eight steps run in six phases of a 17-bundle
  pass), and under the saturating host load at K = 1,024 (up to 2.733),
  because nearly every bundle of a pass accesses the DTCM and the gather and
  scatter take all eight banks. `turbo_decode_k40` and `turbo_decode_load`
  are known failures, after two attempts at each; each fails `make test` on
  any error line other than its cycles a bit, so their data, wait and state
  checks must pass. The pass takes 17 bundles
  for eight steps against the 16 of the plan, because the bundle after the
  scatter cannot take its two accesses while the scatter holds all eight
  banks (ISA section 10.5.4).
- The decode kernel's program builder works only with the first timetable
  its search returns, and the host-load layout was chosen by a bank-sharing
  score of which only the chosen and the previous layout were run under load.
- The decode kernel runs with no interrupt, DMA transfer or debug halt, under
  host load only at K = 1,024, with the channel values of the second decoder
  laid out in interleaved order beforehand, so it gathers only a-priori
  values. Its NumPy model, the QPP engines of the ISA model and the RTL are
  written from the same ISA sections, so a misreading shared by all is
  caught only by the clean blocks decoding to their sent bits.
- QPP work is in the default random mix of both builds, in branch shadows
  and hardware loop bodies too, but after a branch label or a loop body the
  generator places no faulting access on an engine until its next setup, and
  no loop body holds a setup. `host_traffic` and `reset_block_traffic` make
  no QPP access, and no QPP access runs in user mode or is halted by the
  debugger in a random test.
