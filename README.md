# Cascais-DSP

Cascais-DSP is a five-slot VLIW vector DSP core for LTE-M and NB-IoT
user-equipment basebands. A bundle of one to five 32-bit syllables issues each
cycle to a scalar slot, two load-store slots and two 128-bit vector slots. The
core has its own instruction and data TCMs, an MPU and a host port, and runs
at a target clock of 307.2 MHz.

This is release 1.0. The features below work in both builds unless a build is
named, every figure under "Measured results" names the make target that
measured it, and what is missed or untested is listed under "Known issues".
Build M has a 128 KiB DTCM, the turbo instructions and an AXI4 system master.
Build N has a 64 KiB DTCM and an AHB5 master, and takes the turbo instructions
as illegal.

## Block diagram

```
              +---------------------------------------------------------------+
  s_axi_* <-->| cas_sys: AXI4 slave, register bus, SYS and DBG registers      |
              |    | host DTCM      | host ITCM        | register bus         |
              |    v                v                  v                      |
              | cas_dtcm  <---- cas_core ---------------------------------+   |
              | 8 banks   |     cas_fetch  ITCM, align, loops, loop buffer |   |
              | arbiter   |     cas_decode steer, scoreboard, bypass,      |   |
              |   ^       |                commit, register files          |   |
              |   |       |     cas_scalar   | cas_v0 MAC, ALU, ext, VVACS |   |
              |   |       |     cas_lsu x2   | cas_v1 ALU, permute, pack,  |   |
              |   |       |                  |        ACS                  |   |
              |   |       +------------------------------------------------+   |
              |   +------ cas_dma: 4 channels, read pool, write staging --+--> |--> m_axi_* (M)
              | cas_mpu: 16 regions, 5 lookup ports, traps, interrupts    |    |--> m_ahb_* (N)
              +---------------------------------------------------------------+
  irq[15:0] -->  synchronizer --> cas_mpu interrupt controller
```

## Features that work now

- Bundles of one to five syllables, steered to the scalar, LS0, LS1, V0 and
  V1 slots, with the bundle rules and illegal-instruction trap of the ISA.
- Fully interlocked in-order pipeline (F1, F2, AL, DE, EX1 to EX4) with a
  scoreboard, operand bypass from every result stage, precise per-bundle
  traps, privilege, domains and double-fault stop.
- Scalar ALU, two-stage 32x32 multiply, branches with static hints, loop
  setup, CSRs and predicate logic.
- V0: eight real or four complex 16x16 MACs a cycle into 32-bit accumulator
  pairs, rounding shifts with saturation, vector ALU, turbo extrinsic (build
  M only), and the Viterbi add-compare-select VVACS for the tail-biting
  convolutional code of rate 1/3 and constraint length 7, one a cycle.
- V1: vector ALU, shuffles, soft-bit pack to 8, 6 and 4 bits and unpack,
  turbo forward and backward ACS (build M only).
- Two address generators with post-increment, circular and bit-reversed
  modes, unaligned 128-bit accesses over two or three banks, predicated
  stores, merging of same-bundle accesses, MPU checks on the first and last
  enabled byte.
- Eight-bank DTCM with a weighted round-robin arbiter, urgency and per
  requester wait bounds.
- ITCM fetch with alignment across lines, two nested hardware loops with
  element-mode tail masks, and a 64-bundle loop buffer.
- MPU with 16 regions, supervisor and per-domain user permissions, lock, and
  ordering of MPU writes against accesses in flight.
- Interrupt controller with 16 synchronized lines, DMA done and error events
  and a core doorbell, 4-bit priorities, nesting on a priority stack, and WFI.
- Host AXI4 slave with INCR, WRAP and FIXED bursts and narrow transfers, the
  control register bus with a bounded host wait, debug halt, resume, step,
  breakpoints and register access.
- Four-channel DMA engine with descriptor chains, 2-D strides, a domain and a
  weight per channel, abort and error recovery, a shared read pool and write
  staging, and an AXI4 master (8 reads and 8 writes outstanding, build M) or
  an AHB5 master (build N).

## Documents

| Document | Contents |
|---|---|
| `doc/isa.rst` | Instruction set, encodings, semantics, turbo kernel schedule |
| `doc/interface.rst` | Ports, address map, registers, host port, resets, ordering |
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
bench once with coverage instrumentation and runs the turbo and Viterbi model
checks and every unit and top-level test in `dv/tests.list`, longest first by
`dv/test_times.tsv` where it lists them. `make elab` checks both builds, and
each laid-out unit alone with its build's parameters, for latches, loops,
undriven or multiply driven nets and undriven output bits. `make formal` runs
the proofs in `formal/`, and `make mutants-ci` runs the live rows of
`mutants/table.tsv`, taking each row's run on the unchanged design from
`make test`. `make coverage` reports the RTL's line and branch coverage and
the cover bins of that run, and runs the tests itself only when the sources
changed after it. `make test-times` records the run times of the last
`make test`. `.ci/run` installs what is missing, runs these targets and prints
each one's verdict and wall time. `make synth` and `make pnr` run outside CI.
The tools behind each target are listed in `tools/README.rst`.

## Measured results

The figures below were measured by the make target named with each, against
the customer's targets.

| Figure | Target | Measured | Make target (test) |
|---|---|---|---|
| Turbo half-iteration, K = 1,024 | at most 2.5 cycles a bit | 2.473 cycles a bit, extrinsics bit-exact with the fixed-point model | `test` (`turbo_kernel_nominal`, `turbo_kernel_saturated`) |
| Loop overhead, nested inner loops of 1, 8 and 64 bundles with a masked tail | 0 cycles | 0, 0 and 0 cycles | `test` (`top_loop_overhead`) |
| Loop overhead, LOOPI with 0 to 300 trips and bodies of 1 to 64 bundles, single and nested, plain, element and tail, two runs each | 0 cycles | 0 in 1,438 of 1,440 runs, 1 in 2 (both builds) | `test` (`top_loop_sweep_strict`, `top_n_loop_sweep_strict`) |
| Loop overhead, LOOPR whose count is written at or beyond the distance of ISA section 7.1 | 0 cycles | 0, except 1 cycle on the first run of a count of 0 whose END is a line away (9 of 1,152 runs) | `test` (`top_loop_sweep_strict`, `top_n_loop_sweep_strict`) |
| Interrupt latency, line sampled high to the handler's first bundle in EX2 | none given (ISA section 9.5 states 8) | 8 cycles, and 7 from a doorbell write (both builds) | `test` (`top_irq_latency`, `top_irq_latency_internal`) |
| Longest DTCM wait, both load-store slots, the host and all four DMA channels loading the TCM | at most 8 cycles | LS0 3, LS1 5, DMA 5, host 6 (build M), LS0 3, LS1 4, DMA 4, host 6 (build N) | `test` (`top_dma_load`, `top_n_dma_load`) |
| Longest DTCM wait, both load-store slots and the host saturating the TCM | at most 8 cycles | LS0 2, LS1 3, host 4 (build M) | `test` (`top_dtcm_load`) |
| Longest DTCM wait, four random requesters at full load, unit bench | at most 8 cycles | 7 | `test` (`dtcm_stress`, `dtcm_bounds`) |
| DMA channel share of DMA bank cycles over 10,000 cycles | within 10 percent | worst 0.5 percent (M), 1.1 percent (N) | `test` (`dma_share`, `dma_n_share`) |
| DMA channel share of DMA bank cycles under full TCM load over 10,000 cycles | within 10 percent | worst 7.0 percent (M), 1.3 percent (N) | `test` (`top_dma_load`, `top_n_dma_load`) |
| DMA AXI4 transactions outstanding | 8 reads and 8 writes | 8 and 8 | `test` (`dma_outstanding`) |
| Viterbi decode kernel, tail-biting code of rate 1/3, K = 7, ACS loop | none given (ISA section 10.3 states four cycles a trellis step) | 4.000 cycles a step in both builds, decisions and decoded bits bit-exact with the fixed-point model, every clean full-scale block passing its CRC; 4.102 cycles a step under host load on the DTCM | `test` (`viterbi_kernel_mpdcch`, `viterbi_kernel_npdcch`, `viterbi_kernel_clean`, `viterbi_kernel_load` and their `_n_` versions) |
| Viterbi decode of one control block (passes, best state, traceback) | none given | 18.8 to 23.6 cycles a decoded bit (K = 45 over two passes to K = 31 over three) | `test` (same tests) |
| VVACS back to back in the kernel's slot schedule | none given (ISA section 10.3 states one a cycle) | 8 steps in 33 bundles and 33 cycles (both builds) | `test` (`top_vvacs_timing`, `top_n_vvacs_timing`) |
| Fixed-point turbo loss at FER 0.01, rate 1/3, 8 half-iterations | within 0.3 dB | below 0.3 dB at 90 percent confidence (reduced run) | `test` (`dv/turbo/model/check_model.py`) |

The full FER sweep (`dv/turbo/model/turbo_float.py --full`, outside CI, 10,000
frames a point) put the fixed-point decoder 0.166 dB behind the floating-point
one at FER 0.01.

`make formal` proves the DTCM wait bound (k-induction), MPU containment, the
MPU's registered answer to the DMA and the loop-counter sequencing, 18 of 18
checks. `make mutants-ci` kills all 40 rows of `mutants/table.tsv`. In the
last full run of `.ci/run`, `make test` passed 222 tests, with the 7 known
failures listed in `dv/known_failures.txt`, and `make coverage` measured
99.4 percent of the RTL's lines and 98.3 percent of its branches against a
90 percent target, with all 288 cover bins hit. The bound checkers of
`rtl/chk` run in every top-level test. The two tests added after that run,
`top_debug_edges` and `top_n_debug_edges`, pass when run on their own.

`make synth` maps build M with the DMA to 227,159 cells (107,843 um2 with the
SRAM macros) and build N to 219,051 cells (106,887 um2) at the slow corner.
Timed with ideal clocks and wires by fan-out, before any buffering, the worst
setup slack is -444 ps in build M, from the ITCM's odd-macro select to the
fetch line's loop registers, and -535 ps in build N, from the fetch line's
`f2_pc` to the fetch queue's entries. The synthesis estimate of the layout
(wires, clock tree and port buffers) puts the same netlists at +22 ps and
+6 ps, on a path from the decode unit's operand registers to the fetch
line's loop registers. Only a routed layout is sign-off. `make synth-glue`
synthesizes each build with every unit of `make pnr-units` as a black box
and leaves one cell, the inverter of `rst_n` at the top. `make equiv-synth`
proved the synthesized netlist of each build equal to its RTL, in 2,288 s
(build M) and 2,901 s (build N).

`make gate-test` runs the top-level test `smoke` on each build's synthesized
netlist, once for each SRAM fill seed of `GATE_SEEDS` (1, 2 and 3 by
default), and `make gate-reset` finds `host_irq`, `halted`, `fault`,
`fault_addr`, `fault_synd` and every valid and ready of the host port and the
system master known after a reset from X. Both pass in both builds, `make gate-test` with all three
fill seeds (netlists of the RTL before VVACS). In `make gate-test` the SRAM
models start with random words, as SRAM does at power-up, because the fetch
unit scans a whole two-line ITCM window for a loop of no trips, and unwritten
words past the program carried X into the fetch PC in the gate-level run.
`make gate-reset` starts them at X. The top-level random tests fill the ITCM
beyond the program and the DTCM the program leaves unused with random words
and compare the whole DTCM with the model, and no effect of a word that is
never committed has been seen.

Past 40,000 cells the design is laid out unit by unit (`make pnr-units` with
`FLOW_BUILD=m` or `FLOW_BUILD=n`), from one flow configuration and one SDC,
each unit with the parameters of its build. The units hold every cell of
both builds but the inverter of `rst_n` at each top, and all 27 SRAM macros
(16 in `cas_dtcm`, the 8 ITCM macros and the loop buffer in `cas_fetch`, 2
pool macros in `cas_dma`). `cas_scalar`, `cas_mpu` and the interrupt
synchronizer `cas_sync` take no build parameter, so one layout serves both
builds. `cas_fetch` declares the build parameter but does not use it, and
its two layouts are the same. The port delays of a unit are the SDC's
budgets (40 percent of the period for the maximum, 5 percent for the
minimum), counted from the clock at a register of median latency once the
clock tree is built, or from the clock port in a unit without registers
(`cas_dma_axi`). The results of each unit are listed below. A passed layout
routed every net with no DRC violation, gave every port but the clock a
minimum and a maximum delay, and met setup and hold at both corners.
Equivalence is that of the routed netlist with the RTL (`make equiv`).

| Unit | Build | Cells after routing | Area (um2) | Setup WC (ps) | Hold WC (ps) | Setup BC (ps) | Hold BC (ps) | Layout | Equivalence |
|---|---|---|---|---|---|---|---|---|---|
| `cas_dtcm` (with its SRAM macros) | M | 13,677 | 55,574 | +53.8 | +108.2 | +333.6 | +23.0 | passed | proved |
| `cas_dtcm` (with its SRAM macros) | N | 17,471 | 55,903 | +63.0 | +113.9 | +336.2 | +28.4 | passed | proved |
| `cas_v0` | M | 25,841 | 3,165 | +57.1 | +119.1 | +999.7 | +28.6 | passed | proved |
| `cas_v0` | N | 23,171 | 2,823 | +46.0 | +111.3 | +999.7 | +27.7 | passed | proved |
| `cas_v1` | M | 16,699 | 1,926 | +140.2 | +117.6 | +1047.0 | +28.0 | passed | proved |
| `cas_v1` | N | 13,281 | 1,482 | +179.0 | +114.6 | +1064.4 | +29.7 | passed | proved |
| `cas_scalar` | M and N | 5,008 | 612 | +99.7 | +118.9 | +1020.8 | +27.9 | passed | proved |
| `cas_sync` | M and N | 163 | 20 | +1660.8 | +131.1 | +1792.3 | +32.1 | passed | proved |
| `cas_dma_axi` | M | 57 | 3 | +435.5 | +303.6 | +524.4 | +289.1 | passed | proved |
| `cas_dma_ahb` | N | 948 | 97 | +290.9 | +122.2 | +452.2 | +30.6 | passed | proved |
| `cas_fetch` (with the ITCM and loop buffer macros) | M | 40,225 | 28,618 | +52.7 | +84.4 | +336.7 | +24.8 | passed | not finished |
| `cas_fetch` (with the ITCM and loop buffer macros) | N | 40,225 | 28,618 | +52.7 | +84.4 | +336.7 | +24.8 | passed | not finished |
| `cas_decode` | M | 104,450 | 12,942 | -650.9 | +107.1 | -18.5 | +27.6 | failed (setup) | proved |
| `cas_decode` | N | 104,193 | 12,785 | -716.7 | +100.8 | -43.7 | +28.5 | failed (setup) | proved |
| `cas_lsu` | M | 38,889 | 4,526 | +50.8 | +104.3 | +340.2 | +25.2 | passed | proved |
| `cas_lsu` | N | 38,538 | 4,470 | +23.4 | +106.8 | +337.9 | +24.2 | passed | proved |
| `cas_mpu` | M and N | 23,687 | 2,938 | -69.5 | +118.4 | +261.7 | +29.1 | failed (setup) | proved |
| `cas_dma` (with its pool macros) | M | 40,650 | 5,216 | +118.8 | +88.7 | +371.5 | +26.2 | passed | not proved (no answer) |
| `cas_dma` (with its pool macros) | N | 40,938 | 5,268 | +146.0 | +87.8 | +379.2 | +22.8 | passed | not proved (no answer) |
| `cas_sys` | M | 8,596 | 937 | +42.7 | +115.4 | +327.2 | +27.4 | passed | proved |
| `cas_sys` | N | 8,520 | 933 | +40.4 | +109.4 | +323.5 | +28.7 | passed | proved |

## Known issues

The known issues are listed below, one line each with its reason.

- At the top level the channel of a DMA grant is not a port of the DTCM
  interface. The full-load share is taken from the DTCM address each channel
  owns and compared with an internal register of the DMA request stage.
- A register-count loop whose count register is written closer to the setup
  than ISA section 7.1 allows costs up to 5 cycles when it has three trips or
  fewer. A loop of no trips costs one cycle in the three cases listed in ISA
  section 10.1: a LOOPR whose END is not yet fetched, on its first run, a
  LOOPI whose setup reaches the align stage in the cycle its line is read,
  and a LOOPI sharing a line-aligned END with the loop set up just before it.
- A system slave that never accepts a request keeps the DMA's `pending`
  high. An MPU write then waits, and only a block reset releases the channel,
  as the interface specification (section 4.7) states.
- Layout at 307.2 MHz is not signed off for the whole design. `cas_decode`
  misses setup by 650.9 ps (build M) and 716.7 ps (build N) at the slow
  corner and by 18.5 ps and 43.7 ps at the fast corner, on the path from its
  input `fb` to its output `fb_ready`, and `cas_mpu` missed setup by 69.5 ps
  on its lookup from `host.addr_first` to `host.allow`. A path from an input
  port to an output port gets only the 20 percent of the period that the
  port budgets leave, and the registered paths of both units meet the clock.
  A unit-by-unit layout does not time the paths between units, and the
  synthesis estimate puts the latest path of both builds from the decode
  unit's operand registers to the fetch line's loop registers.
- The `cas_mpu` layout figures were taken before the register bus gained its
  `promise` output, which `cas_mpu`, `cas_dma` and `cas_fetch` leave
  undriven on their slave ports. The layout of `cas_mpu` on the present RTL,
  synthesized at high effort, had not finished.
- The routed `cas_dma` of neither build is proved equal to its RTL. From any
  power-up state the proof gave no answer (1,711 s in build M, 2,034 s in
  build N), and the proof from its reset had not finished after 2,700 s and
  1,500 s. The proofs of the routed `cas_fetch` had not finished after
  2,400 s (build M) and 2,100 s (build N) either.
- At synthesis the fetch unit's paths to its loop registers and its queue
  entries miss the clock by up to 444 ps (build M) and 535 ps (build N) with
  ideal clocks and wires by fan-out, although the layout estimate meets it.
- The loop overhead target is missed by one cycle in the first-run cases of
  a count of 0 listed above, so `top_loop_sweep_strict` and
  `top_n_loop_sweep_strict` and five grid tests of the fetch bench are known
  failures. Two attempts were made at each.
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
- The mutant row M049 (VMUL marked as a sticky writer) survives and is waived
  with its reason in `mutants/README.rst`.
