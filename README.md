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
              |   |       |     cas_scalar   | cas_v0 MAC, ALU, extrinsic  |   |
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
  M only).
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

`make lint` runs Verilator and slang on both builds, `make test` runs the
turbo model checks and every unit and top-level test in `dv/tests.list`,
`make elab` checks both builds for latches, loops and undriven or multiply
driven nets, `make formal` runs the proofs in `formal/`, and `make mutants-ci`
runs the live rows of `mutants/table.tsv`, and `make coverage` measures the
RTL's line and branch coverage and the cover bins over every test. `.ci/run`
installs what is missing and runs these targets. `make synth` and `make pnr`
run outside CI. The tools behind each target are listed in
`tools/README.rst`.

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
| Fixed-point turbo loss at FER 0.01, rate 1/3, 8 half-iterations | within 0.3 dB | below 0.3 dB at 90 percent confidence (reduced run) | `test` (`dv/turbo/model/check_model.py`) |

The full FER sweep (`dv/turbo/model/turbo_float.py --full`, outside CI, 10,000
frames a point) put the fixed-point decoder 0.166 dB behind the floating-point
one at FER 0.01.

`make formal` proves the DTCM wait bound (k-induction), MPU containment and
the loop-counter sequencing, 18 of 18 checks. `make mutants-ci` kills all 40
rows of `mutants/table.tsv`. `make test` passed 217 tests, with the 8 known
failures listed in `dv/known_failures.txt`. `make coverage` measured 99.3
percent of the RTL's lines and 98.3 percent of its branches against a 90
percent target, and hit all 288 cover bins.

`make synth` maps build M with the DMA to 218,075 cells (107,145 um2 with the
SRAM macros) and build N to 215,081 cells (106,509 um2) at the slow corner.
Timed with ideal clocks and wires by fan-out, before any buffering, the worst
setup slack is -548 ps in build M and -400 ps in build N, on paths from the
fetch queue's count and head to the fetch line's loop registers. The
synthesis estimate of the layout (wires, clock tree and port buffers) puts
the same netlists at +113 ps and +96 ps. Only a routed layout is sign-off.

`make gate-test` runs the top-level test `smoke` on each build's synthesized
netlist, and `make gate-reset` finds `host_irq`, `halted`, `fault`,
`fault_addr`, `fault_synd` and every valid and ready of the host port and the
system master known after a reset from X. Both pass in both builds.

Past 40,000 cells the design is laid out unit by unit (`make pnr-units`),
from one flow configuration and one SDC, with the parameters of build M. The
port delays of a unit are the SDC's budgets (40 percent of the period for
the maximum, 5 percent for the minimum), counted from the clock at a register
of median latency once the clock tree is built. The results of each unit are
listed below. A passed layout routed every net with no DRC violation, gave
every port but the clock a minimum and a maximum delay, and met setup and
hold at both corners. Equivalence is that of the routed netlist with the RTL
(`make equiv`).

| Unit | Cells after routing | Area (um2) | Setup WC (ps) | Hold WC (ps) | Setup BC (ps) | Hold BC (ps) | Layout | Equivalence |
|---|---|---|---|---|---|---|---|---|
| `cas_dtcm` (with its SRAM macros) | 15,763 | 55,742 | +68.0 | +85.5 | +335.4 | +25.6 | passed | proved |
| `cas_v0` | 25,964 | 3,165 | +60.7 | +115.3 | +1002.9 | +28.6 | passed | proved |
| `cas_v1` | 16,687 | 1,923 | +175.9 | +117.6 | +1061.8 | +28.5 | passed | proved |
| `cas_scalar` | 5,029 | 613 | +101.8 | +117.0 | +1021.3 | +28.0 | passed | proved |
| `cas_dma` | 40,317 | 5,177 | +135.5 | +86.8 | +373.1 | +25.7 | passed | proved |
| `cas_lsu` | 38,813 | 4,508 | +68.3 | +109.9 | +341.4 | +24.7 | passed | proved |
| `cas_sys` | 8,701 | 923 | +35.9 | +114.3 | +324.4 | +28.4 | passed | proved |
| `cas_mpu` | 23,403 | 2,899 | -114.8 | +118.8 | +241.1 | +29.1 | failed (setup) | proved |
| `cas_fetch` (with its SRAM macros) | 32,799 | 27,789 | -97.3 | +49.9 | +267.1 | +25.0 | failed (setup) | proved |
| `cas_decode` | 104,786 | 13,241 | -761.5 | +112.0 | -84.2 | +26.3 | failed (setup) | proved |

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
- Layout at 307.2 MHz is not signed off for the whole design. `cas_mpu`
  misses setup by 114.8 ps on its combinational lookup from
  `dma.addr_first` to `dma.allow`, and `cas_fetch` by 97.3 ps from
  `loop_commit` to `loop_eval`, because a path from an input port to an
  output port gets only the 20 percent of the period that the port budgets
  leave. `cas_decode` misses setup by 761.5 ps at the slow corner and
  84.2 ps at the fast corner, on the input-to-output path from `fb` to
  `dbg_rdata`. The glue in `cas_core`, `cas_dsp` and the tops, the system
  bus bridges and the units with the parameters of build N have not been
  laid out either. A unit-by-unit layout does not time the paths between
  units.
- At synthesis the paths from the fetch queue's count and head to the fetch
  line's loop registers miss the clock by up to 548 ps with ideal clocks and
  wires by fan-out, although the layout estimate meets it. The loop fetch
  added a register-file read for a LOOPR count that runs from the align stage
  through decode and back within one cycle, and it has not been timed at the
  top level. The layout figures above were taken before the decode unit was
  split and before the last loop fetch and load-store changes.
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
- Two debug rules of the interface specification are not tested at the top
  level: the cause DEBUG when a halt request and a breakpoint stop the core at
  the same bundle, and the cause kept across a `DBG_PC` write.
