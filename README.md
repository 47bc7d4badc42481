# Cascais-DSP

Cascais-DSP is a five-slot VLIW vector DSP core for LTE-M and NB-IoT
user-equipment basebands. A bundle of one to five 32-bit syllables issues each
cycle to a scalar slot, two load-store slots and two 128-bit vector slots. The
core has its own instruction and data TCMs, an MPU and a host port, and runs
at a target clock of 307.2 MHz.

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
              | cas_mpu: 16 regions, 5 lookup ports, privilege, traps     |    |--> m_ahb_* (N)
              +---------------------------------------------------------------+
  irq[15:0] -->  (not read in this release)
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
  pairs, rounding shifts with saturation, vector ALU, turbo extrinsic.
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
| Longest DTCM wait, both load-store slots, the host and all four DMA channels loading the TCM | at most 8 cycles | LS0 4, LS1 5, DMA 5, host 6 (build M) | `test` (`top_dma_load`) |
| Longest DTCM wait, both load-store slots and the host saturating the TCM | at most 8 cycles | LS0 2, LS1 3, host 3 (build M) | `test` (`top_dtcm_load`) |
| Longest DTCM wait, four random requesters at full load, unit bench | at most 8 cycles | 7 | `test` (`dtcm_stress`, `dtcm_bounds`) |
| DMA channel share of DMA bank cycles over 10,000 cycles | within 10 percent | worst 0.7 percent (M), 2.4 percent (N) | `test` (`dma_share`, `dma_n_share`) |
| DMA channel share under full TCM load, as bytes moved over 10,000 cycles | within 10 percent | worst 4.9 percent (M), 1.0 percent (N) | `test` (`top_dma_load`, `top_n_dma_load`) |
| DMA AXI4 transactions outstanding | 8 reads and 8 writes | 8 and 8 | `test` (`dma_outstanding`) |
| Fixed-point turbo loss at FER 0.01, rate 1/3, 8 half-iterations | within 0.3 dB | below 0.3 dB at 90 percent confidence (reduced run) | `test` (`dv/turbo/model/check_model.py`) |

The full FER sweep (`dv/turbo/model/turbo_float.py --full`, outside CI, 10,000
frames a point) put the fixed-point decoder 0.166 dB behind the floating-point
one at FER 0.01.

`make formal` proves the DTCM wait bound (k-induction), MPU containment and
the loop-counter sequencing, 18 of 18 checks. `make mutants-ci` kills all 30
rows of `mutants/table.tsv`. `make coverage` measured 99.4 percent of the
RTL's lines and 98.1 percent of its branches against a 90 percent target, and
hit all 251 cover bins.

`make synth` maps build M with the DMA to 221,532 cells (107,405 um2 with the
SRAM macros). A layout of build M without the DMA (`make pnr`, informative,
above the 40,000-cell size the flow is meant for) routed with no DRC or
antenna violation and met setup at both corners (+189 ps at the slow corner)
and hold at the slow corner, but missed hold at the fast corner by 6.3 ps on
two DTCM macro inputs. The V1 slot alone routed clean and met both corners.
The synthesized netlists of both builds are proved equal to the RTL.

## Known issues

The known issues are listed below, one line each with its reason.

- The interrupt controller is not part of this release: the interrupt lines
  are not read, the IRQ page is unmapped and `SYS_DOORBELL_C` has no effect.
- At the top level the channel of a DMA grant is not observable, so the
  DMA share under full load is measured as bytes moved per channel. The share
  of bank cycles is measured in the DMA unit bench.
- Register-count loops whose tail or exit falls within the first two bundles
  after the setup get a stale tail mask or a misprediction, corrected at
  commit at a cost of cycles. Loops of three trips or fewer with short bodies
  exit with up to 2 bubbles, and a first loop-back whose end line is not yet
  queued costs up to 2 bubbles.
- The loop buffer's privilege and domain tags are never mismatched by a test.
- A system slave that never accepts or completes a DMA burst keeps `pending`
  high, so an MPU write waits for it, and an abort of that channel completes
  only once the slave answers. Only a block reset releases it without the
  slave (Cascais-DSP Interface Specification, section 4.7).
- Layout at 307.2 MHz is not signed off: build M misses hold at the fast
  corner by 6.3 ps, build N and the design with the DMA have not been laid
  out, and the routed netlist has not been checked for equivalence. The
  reduced-size or unit-by-unit layout that the release flow asks for past
  40,000 cells has been run for the V1 slot only.
