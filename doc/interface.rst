=====================================
Cascais-DSP Interface Specification
=====================================

1. Overview
===========

Cascais-DSP is a VLIW vector DSP block with its own instruction TCM (ITCM),
data TCM (DTCM), DMA engine, MPU and host port. Every port runs on one clock
(``clk``) and one block reset (``rst_n``). The host reaches both TCMs and the
control registers through a 32-bit AXI4 slave. The DMA moves data between
the DTCM and system memory through an AXI4 master in build M and an AHB5
master in build N. The two builds differ only in their DMA master and the
DTCM size.

The ports of the block are shown below.

.. code-block:: text

                  +-----------------------------------------------------+
    clk, rst_n -->|                cas_top_m / cas_top_n                |
                  |                                                     |
    s_axi_* <---->|-- cas_sys --+--> DTCM <------- core (LSU)           |
                  |   host port +--> ITCM <------- core (fetch)         |
                  |             +--> register bus <-- core              |
                  |                  SYS DBG LOOP MPU TRAP IRQ DMA      |
                  |                                                     |
                  |             DTCM <--> cas_dma <-------------------->|<--> m_axi_* (M)
                  |                                                     |<--> m_ahb_* (N)
    irq[15:0] --->|-- cas_sync --> interrupt controller (cas_mpu)       |
                  |                                                     |
                  |   cas_sys ----------------------------------------->|--> host_irq, halted,
                  |                                                     |    fault, fault_addr,
                  +-----------------------------------------------------+    fault_synd

2. Ports
========

2.1 Clock, reset and interrupts
-------------------------------

The following ports are common to both builds.

==============  =====  =====  ================================================
Name            Dir    Width  Description
==============  =====  =====  ================================================
``clk``         in     1      Block clock, 307.2 MHz
``rst_n``       in     1      Block reset, synchronous, active low
``irq``         in     16     Level-sensitive interrupt lines, asynchronous,
                              synchronized inside the block
``host_irq``    out    1      Host interrupt, see ``SYS_HIRQ_STATUS``
``halted``      out    1      Core halted (``SYS_STATUS.HALTED``)
``fault``       out    1      Core stopped on a double fault
``fault_addr``  out    32     Value of ``SYS_FAULT_ADDR``, valid from the cycle
                              after ``fault`` rises
``fault_synd``  out    32     Value of ``SYS_FAULT_SYND``, valid from the cycle
                              after ``fault`` rises
==============  =====  =====  ================================================

2.2 Host AXI4 slave
-------------------

The host port is an AXI4 slave with 32-bit data and a 4-bit ID. It is the
same in both builds.

==================  =====  =====  ============================================
Name                Dir    Width  Description
==================  =====  =====  ============================================
``s_axi_awid``      in     4      Write address ID
``s_axi_awaddr``    in     32     Write address, bits 19:0 decoded
``s_axi_awlen``     in     8      Burst length minus one
``s_axi_awsize``    in     3      Beat size, 0 to 2
``s_axi_awburst``   in     2      FIXED, INCR or WRAP
``s_axi_awvalid``   in     1      Write address valid
``s_axi_awready``   out    1      Write address ready
``s_axi_wdata``     in     32     Write data
``s_axi_wstrb``     in     4      Write byte strobes
``s_axi_wlast``     in     1      Last write beat
``s_axi_wvalid``    in     1      Write data valid
``s_axi_wready``    out    1      Write data ready
``s_axi_bid``       out    4      Write response ID
``s_axi_bresp``     out    2      Write response
``s_axi_bvalid``    out    1      Write response valid
``s_axi_bready``    in     1      Write response ready
``s_axi_arid``      in     4      Read address ID
``s_axi_araddr``    in     32     Read address, bits 19:0 decoded
``s_axi_arlen``     in     8      Burst length minus one
``s_axi_arsize``    in     3      Beat size, 0 to 2
``s_axi_arburst``   in     2      FIXED, INCR or WRAP
``s_axi_arvalid``   in     1      Read address valid
``s_axi_arready``   out    1      Read address ready
``s_axi_rid``       out    4      Read data ID
``s_axi_rdata``     out    32     Read data
``s_axi_rresp``     out    2      Read response
``s_axi_rlast``     out    1      Last read beat
``s_axi_rvalid``    out    1      Read data valid
``s_axi_rready``    in     1      Read data ready
==================  =====  =====  ============================================

2.3 Build M system master (AXI4)
--------------------------------

Build M has a 64-bit AXI4 master shared by the DMA and the instruction cache
(section 10.5). The ID carries the DMA channel number (0 to 3) or 4 for a
cache refill, and writes use IDs 0 to 3 only.

==================  =====  =====  ============================================
Name                Dir    Width  Description
==================  =====  =====  ============================================
``m_axi_awid``      out    3      Write address ID (channel)
``m_axi_awaddr``    out    32     Write address
``m_axi_awlen``     out    8      Burst length minus one
``m_axi_awsize``    out    3      Beat size
``m_axi_awburst``   out    2      Burst type
``m_axi_awprot``    out    3      Protection, always 0b000 (data, unprivileged)
``m_axi_awvalid``   out    1      Write address valid
``m_axi_awready``   in     1      Write address ready
``m_axi_wdata``     out    64     Write data
``m_axi_wstrb``     out    8      Write byte strobes
``m_axi_wlast``     out    1      Last write beat
``m_axi_wvalid``    out    1      Write data valid
``m_axi_wready``    in     1      Write data ready
``m_axi_bid``       in     3      Write response ID
``m_axi_bresp``     in     2      Write response
``m_axi_bvalid``    in     1      Write response valid
``m_axi_bready``    out    1      Write response ready
``m_axi_arid``      out    3      Read address ID (channel or 4)
``m_axi_araddr``    out    32     Read address
``m_axi_arlen``     out    8      Burst length minus one
``m_axi_arsize``    out    3      Beat size
``m_axi_arburst``   out    2      Burst type
``m_axi_arprot``    out    3      Protection: 0b000 for the DMA, 0b10p for a refill
                                  with p the privilege of the fetch
``m_axi_arvalid``   out    1      Read address valid
``m_axi_arready``   in     1      Read address ready
``m_axi_rid``       in     3      Read data ID
``m_axi_rdata``     in     64     Read data
``m_axi_rresp``     in     2      Read response
``m_axi_rlast``     in     1      Last read beat
``m_axi_rvalid``    in     1      Read data valid
``m_axi_rready``    out    1      Read data ready
==================  =====  =====  ============================================

2.4 Build N system master (AHB5)
--------------------------------

Build N has a 32-bit AHB5 master in place of the AXI4 master, shared in the
same way. A DMA burst is an INCR burst with ``HPROT`` 0b0001. A cache refill
is an INCR8 burst of one aligned line with ``HPROT`` 0b00p0, where p is the
privilege of the fetch, so ``HPROT[0]`` tells an opcode fetch from data.

==================  =====  =====  ============================================
Name                Dir    Width  Description
==================  =====  =====  ============================================
``m_ahb_haddr``     out    32     Address
``m_ahb_htrans``    out    2      Transfer type
``m_ahb_hwrite``    out    1      Write
``m_ahb_hsize``     out    3      Transfer size
``m_ahb_hburst``    out    3      Burst type
``m_ahb_hprot``     out    4      Protection control
``m_ahb_hwdata``    out    32     Write data
``m_ahb_hrdata``    in     32     Read data
``m_ahb_hready``    in     1      Transfer done
``m_ahb_hresp``     in     1      Transfer error
==================  =====  =====  ============================================

3. Address map
==============

All requesters share one 32-bit physical map, so an MPU region means the same
to the core, the DMA and the host. The block occupies a 1 MiB window at
address 0. The host port decodes address bits 19:0 and ignores bits 31:20.
Addresses at or above ``0x0010_0000`` are system memory and are reached only
by the DMA.

The window holds the regions below. Every address in the window outside them
is unmapped.

==================  ===============  ===========  ===========
Region              Base             Size (M)     Size (N)
==================  ===============  ===========  ===========
DTCM                ``0x0000_0000``  128 KiB      64 KiB
ITCM                ``0x0004_0000``  64 KiB       64 KiB
Control registers   ``0x000F_0000``  64 KiB       64 KiB
==================  ===============  ===========  ===========

The control region is divided into 4 KiB pages. A page not listed in the
following table is unmapped.

======  ======================  ========  ======================================
Page    Base                    Name      Core access
======  ======================  ========  ======================================
0x0     ``0x000F_0000``         SYS       Supervisor only
0x1     ``0x000F_1000``         DBG       None (host only)
0x3     ``0x000F_3000``         LOOP      User and supervisor
0x4     ``0x000F_4000``         MPU       Supervisor only
0x5     ``0x000F_5000``         TRAP      Supervisor only
0x6     ``0x000F_6000``         IRQ       Supervisor only
0x8     ``0x000F_8000``         DMA       Supervisor only
======  ======================  ========  ======================================

Every control register is 32 bits wide and word aligned. An offset inside a
mapped page that holds no register is refused (SLVERR for the host, a precise
fault for the core). Reserved bits read as zero and ignore writes.

4. Registers
============

The access types used in the tables are listed below.

======  ================================================================
Type    Behaviour
======  ================================================================
RW      Read and write
RO      Read only, a write is refused
W1C     A 1 written to a bit clears it, a 0 leaves it unchanged
W1S     A 1 written to a bit sets it or starts its action, reads as 0
WO      Write only, the write starts its action and reads return 0
WC      A write of any value clears the register
======  ================================================================

4.1 SYS page
------------

The system page holds identification, core reset, run status, the host
interrupt, the DTCM arbiter settings, the DTCM error registers (section 9) and
the instruction cache registers (section 10). Core accesses need supervisor
mode. ``ICACHE_INV_ADDR`` is write-only and reads as 0.

=========  =====================  ======  ===============  =================================
Offset     Name                   Access  Reset            Fields
=========  =====================  ======  ===============  =================================
0x000      ``SYS_ID``             RO      ``0xCA5D_0100``  31:0 block identification
0x004      ``SYS_CTRL``           RW      0                0 CORE_RESET
0x008      ``SYS_STATUS``         RO      0x0000_0001      0 HALTED, 1 FAULT,
                                                           2 CORE_IN_RESET, 5:4 HALT_CAUSE
0x00C      ``SYS_START_PC``       RW      ``0x0004_0000``  31:2 start address, 1:0 zero
0x010      ``SYS_HIRQ_STATUS``    W1C     0                0 FAULT, 1 DOORBELL, 2 HALTED,
                                                           7:4 DMA_DONE, 11:8 DMA_ERR,
                                                           12 ECC_CORRECTED,
                                                           13 ECC_UNCORRECTABLE
0x014      ``SYS_HIRQ_ENABLE``    RW      0                Same bits as SYS_HIRQ_STATUS
0x018      ``SYS_DOORBELL_H``     W1S     0                0 DOORBELL
0x01C      ``SYS_DOORBELL_C``     W1S     0                0 DOORBELL
0x020      ``SYS_FAULT_ADDR``     RO      0                31:0 address of the second fault
0x024      ``SYS_FAULT_SYND``     RO      0                31 VALID, 12:8 FIRST_CAUSE,
                                                           4:0 SECOND_CAUSE
0x028      ``SYS_HOST_DOMAIN``    RW      0                2:0 host MPU domain
0x040+4r   ``SYS_ARB_WEIGHT[r]``  RW      1                3:0 weight of requester r
0x050+4r   ``SYS_ARB_BOUND[r]``   RW      8                5:0 wait bound of requester r
0x080      ``SYS_ECC_CTRL``       RW      0                0 CHECK
0x084      ``SYS_ECC_STATUS``     W1C     0                0 CORRECTED, 1 UNCORRECTABLE
0x088      ``SYS_ECC_COUNT``      WC      0                15:0 corrected half reads
0x08C      ``SYS_ECC_ADDR``       RO      0                31:0 byte address of the logged half
0x090      ``SYS_ECC_INFO``       RO      0                6:0 SYNDROME, 9:8 REQUESTER,
                                                           16 UNCORRECTABLE
0x094      ``SYS_ECC_INJ_DATA``   RW      0                31:0 flips of data bits 31:0
0x098      ``SYS_ECC_INJ_CTRL``   RW      0                6:0 flips of check bits 6:0,
                                                           9:8 REQUESTER, 16 ARM
0x100      ``ICACHE_CTRL``        RW      0                0 ENABLE
0x104      ``ICACHE_INV``         W1S     0                0 invalidate every line
0x108      ``ICACHE_INV_ADDR``    WO      0                31:0 invalidate the line holding
                                                           this address
0x10C      ``ICACHE_HITS``        WC      0                31:0 line lookups that hit
0x110      ``ICACHE_MISSES``      WC      0                31:0 refills started
=========  =====================  ======  ===============  =================================

While ``SYS_CTRL.CORE_RESET`` is 1 the core is held in reset. The core reset
clears the pipeline, the loop registers, the trap registers, the QPP engines
and the privilege state. It leaves the TCM contents, the MPU, the DMA and the host port alone.
The core enters reset two cycles after the cycle of the write and leaves it
two cycles after ``CORE_RESET`` is written back to 0.

``SYS_STATUS`` shows the state of the core. HALTED is also 1 while the core is
in reset and in the fault state. HALT_CAUSE uses the encoding of
``DBG_STATUS``.

``SYS_START_PC`` is the address at which the core starts on its first resume
after a block reset or a core reset. A write to ``DBG_PC`` before that resume
overrides it.

``SYS_HIRQ_STATUS`` collects the host interrupt sources, and ``host_irq`` is
the OR of every status bit ANDed with its enable. FAULT is set when the core
enters the fault state. DOORBELL is set when 1 is written to
``SYS_DOORBELL_H``, normally by the core. HALTED is set when
``SYS_STATUS.HALTED`` changes from 0 to 1, so a block reset or a core reset
does not set it. DMA_DONE(n) is set when channel n completes
a descriptor whose IRQ bit is set, and DMA_ERR(n) when the channel stops with
an error or an abort (section 4.7). ECC_CORRECTED and ECC_UNCORRECTABLE are set
in the cycle after the DTCM error log sees a corrected or an uncorrectable
half (section 9). A source that is set in the same cycle as a W1C clears it
stays set.

``SYS_DOORBELL_C`` raises the DOORBELL source of the core interrupt
controller (section 4.6). It is meant for the host, and the core may write it
too.

``SYS_FAULT_ADDR`` and ``SYS_FAULT_SYND`` are latched when the core enters the
fault state and keep their values until the next double fault or a block
reset. SECOND_CAUSE is the cause of the fault that could not be taken and
FIRST_CAUSE is the cause that ``TRAP_CAUSE`` already held. The cause codes are
those of the Cascais-DSP Instruction Set (section 9.2, Causes).

``SYS_HOST_DOMAIN`` is the MPU domain of every host access. It is frozen when
``MPU_CTRL.LOCK`` is 1, and a host write then gets SLVERR and changes nothing.

The arbiter settings are indexed by requester r, which is 0 for LS0, 1 for
LS1, 2 for the DMA and 3 for the host. A weight written as 0 is stored as 1.
A bound below the minimum of 7 is stored as 7. A new weight applies from the
next grant: credit that a requester has left from a larger weight is cut to
the new weight.

4.2 DBG page
------------

The debug page controls the core and reads and writes its registers. Only the
host reaches it. A core access is refused and the core takes a precise fault.

=========  ===================  ======  ===========  ====================================
Offset     Name                 Access  Reset        Fields
=========  ===================  ======  ===========  ====================================
0x000      ``DBG_CTRL``         W1S     0            0 HALT, 1 RESUME, 2 STEP
0x004      ``DBG_STATUS``       RO      0x0000_0001  0 HALTED, 2:1 CAUSE
0x008      ``DBG_PC``           RW      see text     31:2 next bundle address, 1:0 zero
0x010+8i   ``DBG_BP_ADDR[i]``   RW      0            31:2 bundle address, 1:0 zero
0x014+8i   ``DBG_BP_CTRL[i]``   RW      0            0 ENABLE
0x040      ``DBG_REG_SEL``      RW      0            2:0 CLASS, 8:4 INDEX, 13:12 WORD
0x044      ``DBG_REG_DATA``     RW      n/a          31:0 selected register
=========  ===================  ======  ===========  ====================================

The halt causes in ``DBG_STATUS.CAUSE`` are encoded as follows.

=====  ==========  ==================================================
Code   Name        Meaning
=====  ==========  ==================================================
0      RESET       Halted since a block reset or core reset
1      DEBUG       Halted by ``DBG_CTRL.HALT`` or in the fault state
2      STEP        Halted after a single step
3      BREAK       Halted before a bundle that matched a breakpoint
=====  ==========  ==================================================

A write to ``DBG_CTRL`` with HALT set stops the core at the next bundle
boundary. RESUME restarts a halted core at ``DBG_PC``. STEP runs exactly one
bundle from ``DBG_PC`` and halts again. If several bits are written at once,
only the first of HALT, STEP and RESUME in that order is taken. A request that does not fit
the state (HALT while halted, RESUME or STEP while running) has no effect.
The first bundle that RESUME or STEP executes is never stopped by a
breakpoint, whatever the cause of the halt, so the core can leave a
breakpoint address by either request.

``DBG_PC`` reads the address of the next bundle to execute. Until the first
resume after a reset, and unless it has been written, that is
``SYS_START_PC``. A write while the core is halted sets the address at which the core continues. A write while
the core runs or is in reset gets SLVERR and changes nothing.

The four breakpoints compare bundle addresses. The core halts with cause
BREAK before executing a bundle whose address equals an enabled
``DBG_BP_ADDR``. A halt request that stops the core at the same bundle as a
breakpoint is reported as DEBUG. A write to ``DBG_PC`` leaves
``DBG_STATUS.CAUSE`` as it was.

``DBG_REG_SEL`` picks the register that ``DBG_REG_DATA`` reads and writes. The
classes are listed below.

=====  ==========  ===========  ==================================================
CLASS  Name        INDEX        Contents of DBG_REG_DATA
=====  ==========  ===========  ==================================================
0      SCALAR      0 to 31      Scalar register
1      VECTOR      0 to 31      32-bit word WORD of the vector register
2      PRED        0 to 7       Predicate register in bits 7:0
3      CSR         CSR number   Control and status register of the ISA
4      QPP         0 to 31      Word of a QPP engine, see below
=====  ==========  ===========  ==================================================

CLASS 5 to 7 select no register. ``DBG_REG_DATA`` then reads 0, and a write
is accepted and changes nothing.

For CLASS 4, INDEX bit 4 selects the engine (0 for Q0, 1 for Q1) and INDEX
bits 3:0 select the word as listed below. WORD is not used. The fields are
those of the Cascais-DSP Instruction Set, section 5.5. Bits of a word outside
its fields read 0 and ignore writes.

===========  ==========================================
INDEX[3:0]   Contents of DBG_REG_DATA
===========  ==========================================
0            BASE
1            E in bits 28:16, K in bits 12:0
2 to 5       ``P[2i+1]`` in bits 28:16, ``P[2i]`` in bits 12:0,
             for i = INDEX[3:0] - 2
6 to 9       ``H[2i+1]`` in bits 28:16, ``H[2i]`` in bits 12:0,
             for i = INDEX[3:0] - 6
10 to 15     None, reads 0 and ignores writes
===========  ==========================================

A debug read returns the engine state of the last committed bundle, and a
debug write sets the state that the first bundle after the resume or step
uses.

``DBG_REG_DATA`` is accessible only while the core is halted, which includes
the fault state. An access while the core runs or is in reset gets SLVERR, and
a refused write changes nothing.

A read of ``DBG_REG_DATA`` takes one cycle more than other register reads. The
page holds ``ready`` low in the first cycle of the access, in which the core
registers the selected register, and returns it in the next (Appendix A). A
write of ``DBG_REG_DATA`` holds the page busy for one cycle after it.

4.3 LOOP page
-------------

The loop page holds the two hardware loops. Loop 1 nests inside loop 0. The
registers of loop n are placed at 0x010 times n, and both user and supervisor
code can access them.

=============  ==================  ======  =====  ================================
Offset         Name                Access  Reset  Fields
=============  ==================  ======  =====  ================================
0x000+0x10n    ``LOOPn_START``     RW      0      31:2 first body bundle, 1:0 zero
0x004+0x10n    ``LOOPn_END``       RW      0      31:2 first bundle after body, 1:0 zero
0x008+0x10n    ``LOOPn_COUNT``     RW      0      31:0 remaining count
0x00C+0x10n    ``LOOPn_MODE``      RW      0      0 ACTIVE, 1 ELEMENT
=============  ==================  ======  =====  ================================

START is the byte address of the first bundle of the body and END is the byte
address of the first bundle after the body. COUNT holds the remaining iterations,
including the one in progress. In element mode (ELEMENT = 1) it holds the
remaining elements, and the step is 8. Otherwise the step is 1.

When a bundle whose fall-through address equals END commits while ACTIVE is 1,
the loop goes back to START if COUNT is greater than the step and then
subtracts the step from COUNT. Otherwise execution falls through, COUNT becomes
0 and ACTIVE clears. The full rules, including nesting, are in the Cascais-DSP
Instruction Set, section 7. In
element mode the iteration in which COUNT is less than 8 is the tail, and its
lane mask is (1 << COUNT) - 1. Every other iteration runs all 8 lanes.

A host or core write to any loop register is a synchronizing write. The core
refetches every bundle after the one that made the write.

4.4 MPU page
------------

The MPU page holds the control register and 16 regions. Region i is placed at
0x100 + 0x10 times i. Core accesses need supervisor mode.

=============  =======================  ======  =====  ===================================
Offset         Name                     Access  Reset  Fields
=============  =======================  ======  =====  ===================================
0x000          ``MPU_CTRL``             RW      0      0 ENABLE, 1 LOCK (set only)
0x100+0x10i    ``MPU_RGN_BASE[i]``      RW      0      31:6 first granule, 0 RGN_ENABLE
0x104+0x10i    ``MPU_RGN_LIMIT[i]``     RW      0      31:6 last granule (inclusive)
0x108+0x10i    ``MPU_RGN_SUP[i]``       RW      0      2 X, 1 W, 0 R (supervisor)
0x10C+0x10i    ``MPU_RGN_USER[i]``      RW      0      3d+2 X, 3d+1 W, 3d R for domain d
=============  =======================  ======  =====  ===================================

A granule is 64 bytes. An access is granted if every byte of it lies in an
enabled region that grants the access type to the requester. Where regions
overlap, a byte is allowed if any enabled region covering it allows it. While
``MPU_CTRL.ENABLE`` is 0 every access is granted, which is the reset state.
The core uses its current privilege and domain. The host and each DMA channel
use their own domain with user permissions.

A QPP gather or scatter (VLDQ or VSTQ, Cascais-DSP Instruction Set, section
5.5) is checked as one window, from BASE to ``BASE + 8K - 7``. It is granted
only if one enabled region holds the whole window and grants the access, read
for a gather and write for a scatter. A window split over two regions that
both grant the access is refused. While ``MPU_CTRL.ENABLE`` is 0 the window is
granted.

LOCK can only be set. It is cleared by a block reset and by nothing else.
While LOCK is 1 a host write to any MPU register, to ``SYS_HOST_DOMAIN`` or to
a DMA channel domain gets SLVERR and changes nothing. Core writes are not
affected.

An MPU register write is a synchronizing write for the core. It takes effect
only after every access that was checked under the old settings has been
performed.

4.5 TRAP page
-------------

The trap page holds the trap and privilege state of the core. Core accesses
need supervisor mode, and the host can read and write every register.

=========  ==================  ======  ===========  ===========================================
Offset     Name                Access  Reset        Fields
=========  ==================  ======  ===========  ===========================================
0x000      ``TRAP_EPC``        RW      0            31:2 return address, 1:0 zero
0x004      ``TRAP_CAUSE``      RW      0            31 INTERRUPT, 4:0 CAUSE
0x008      ``TRAP_TVAL``       RW      0            31:0 faulting address or value
0x00C      ``TRAP_STATUS``     RW      0x0000_0004  0 IE, 1 PIE, 2 PRIV (RO), 3 PPRIV,
                                                    10:8 PDOMAIN
0x010      ``TRAP_TVEC``       RW      0            31:2 trap vector, 1:0 zero
0x014      ``TRAP_DOMAIN``     RW      0            2:0 current domain
0x018      ``TRAP_SCRATCH``    RW      0            31:0 scratch
=========  ==================  ======  ===========  ===========================================

PRIV is 1 in supervisor mode, and the core leaves either reset in supervisor
mode. The cause codes are defined in the Cascais-DSP Instruction Set (section
9.2, Causes). Writes to ``TRAP_STATUS``, ``TRAP_TVEC`` and ``TRAP_DOMAIN`` are
synchronizing writes.

4.6 IRQ page
------------

The IRQ page holds the core interrupt controller. Its 26 sources, the rules
for eligibility and priority, and the priority stack are defined in the
Cascais-DSP Instruction Set (sections 9.4 and 9.5). Source s has bit s in
``IRQ_PENDING`` and ``IRQ_ENABLE`` and a 4-bit priority in ``IRQ_PRIO[s / 8]``
at bits ``4 * (s % 8) + 3`` to ``4 * (s % 8)``.

===========  ==================  ======  =====  =================================================
Offset       Name                Access  Reset  Fields
===========  ==================  ======  =====  =================================================
0x000        ``IRQ_PENDING``     RO/W1C  0      15:0 EXT (RO), 19:16 DMA_DONE, 23:20 DMA_ERR,
                                                24 DOORBELL (W1C), 25 ECC (RO)
0x004        ``IRQ_ENABLE``      RW      0      25:0 enable of each source
0x008        ``IRQ_LEVEL``       RO      0      3:0 LEVEL, 11:8 DEPTH of the priority stack
0x00C        ``IRQ_ACTIVE``      RO      0      15:1 bit p set while an interrupt of priority p
                                                is being served
0x010+4n     ``IRQ_PRIO[n]``     RW      0      Eight 4-bit priorities, sources 8n to 8n+7
===========  ==================  ======  =====  =================================================

``IRQ_PRIO[3]`` holds only sources 24 and 25 in bits 7:0, and its other bits
read as zero. Writes to the EXT and ECC bits of ``IRQ_PENDING`` are ignored. ``IRQ_ACTIVE``
shows the saved levels of the priority stack together with the current
level, because every entry raises the level. LEVEL is its highest set bit and
DEPTH its number of set bits.

The host can read every IRQ register and write ``IRQ_PENDING``,
``IRQ_ENABLE`` and ``IRQ_PRIO``. While ``MPU_CTRL.LOCK`` is 1 a host write to
the IRQ page gets SLVERR and changes nothing, because the firmware owns the
interrupt set-up once the MPU is locked. IRQ page writes are not synchronizing
writes, and each takes effect for the interrupt selection as stated in the
Cascais-DSP Instruction Set (section 9.5).

4.7 DMA page
------------

The DMA engine has four channels. Each channel walks a chain of descriptors
in the DTCM and moves two-dimensional blocks between the DTCM and system
memory, which is every address at or above ``0x0010_0000``. Channel n has its
registers at 0x40 times n. Core accesses need supervisor mode.

The registers of one channel are listed below.

===========  ===================  ======  =====  ==========================================
Offset       Name                 Access  Reset  Fields
===========  ===================  ======  =====  ==========================================
0x000+0x40n  ``DMAn_CTRL``        W1S     0      0 START, 1 ABORT
0x004+0x40n  ``DMAn_STATUS``      RO      0      0 BUSY, 1 DONE, 2 ERROR, 11:8 CAUSE
0x008+0x40n  ``DMAn_DESC_PTR``    RW      0      31:0 address of the first descriptor
0x00C+0x40n  ``DMAn_CUR_DESC``    RO      0      31:0 address of the current descriptor
0x010+0x40n  ``DMAn_ERR_ADDR``    RO      0      31:0 address of the error
0x014+0x40n  ``DMAn_DOMAIN``      RW      0      2:0 MPU domain of the channel
0x018+0x40n  ``DMAn_WEIGHT``      RW      1      3:0 weight of the channel
===========  ===================  ======  =====  ==========================================

START begins the chain at ``DMAn_DESC_PTR`` and clears DONE, ERROR and CAUSE.
A START while BUSY is 1 is ignored. ABORT stops a busy channel and is ignored
by an idle one. BUSY is 1 from the START until the channel has stopped. DONE
is set when the descriptor marked LAST completes, and ERROR when the channel
stops with an error or an abort. CAUSE is set when the channel meets the
error or the abort, and ERROR when it stops.

A host write to ``DMAn_DOMAIN`` while ``MPU_CTRL.LOCK`` is 1 gets SLVERR and
changes nothing. Core writes are not affected. A weight written as 0 is stored
as 1. A new domain applies from the next MPU lookup and a new weight from the
next pick, as the step that the pick adds to the channel's virtual time (see
Transfers).

Descriptors
~~~~~~~~~~~

A descriptor is four 64-bit words (32 bytes) at an 8-byte aligned DTCM
address. Its fields are listed below. Word w is at byte offset 8w, and bit 0
of a word is bit 0 of its lowest byte.

======  ======  ===============  ==============================================
Word    Bits    Name             Meaning
======  ======  ===============  ==============================================
0       31:0    ``SRC``          Source address of the first row
0       63:32   ``DST``          Destination address of the first row
1       31:0    ``ROW_LEN``      Bytes in a row, not 0
1       47:32   ``ROW_COUNT``    Rows, not 0
1       63:48   (reserved)       Ignored
2       31:0    ``SRC_STRIDE``   Added to the source address from row to row
2       63:32   ``DST_STRIDE``   Added to the destination address from row to row
3       0       ``DIR``          0 moves DTCM to system memory, 1 moves system
                                 memory to the DTCM
3       1       ``IRQ``          Pulse ``done`` when the descriptor completes
3       2       ``LAST``         End of the chain
3       63:32   ``NEXT``         Address of the next descriptor
======  ======  ===============  ==============================================

Row r moves ``ROW_LEN`` bytes from ``SRC + r * SRC_STRIDE`` to
``DST + r * DST_STRIDE``, with addresses taken modulo 2^32. The side of
``DIR`` that names the DTCM is a DTCM address. Addresses, lengths and
strides are multiples of 8 bytes. Rows may overlap on the source side. Where
they overlap on the destination side, or where a descriptor reads what it
writes, the outcome is undefined.

A descriptor completes when every DTCM write it made has been granted and
every system write response has been received. Only then does the channel
fetch ``NEXT`` or stop with DONE, so a descriptor may read what the one
before it wrote.

Errors
~~~~~~

A channel that meets an error stops issuing, waits for every transfer it has
outstanding, discards their data and stops with ERROR set. Read data still
arriving is dropped and reaches no DTCM word. In build M a write burst already
issued on the bus runs to its end, because its address has been taken, and its
response is awaited. In build N a burst ends at its ERROR response, as stated
under System buses. The first error is kept. The other channels are not
affected. The causes are listed below.

=====  ===================  ==========================================  ==========================
Cause  Name                 Condition                                   ``DMAn_ERR_ADDR``
=====  ===================  ==========================================  ==========================
1      ABORT                ABORT written                               Current descriptor
2      DESC_PTR             Descriptor address not 8-byte aligned, or   Descriptor address
                            descriptor not wholly in the DTCM
3      FORMAT               ``SRC``, ``DST``, a stride or ``ROW_LEN``   Descriptor address
                            not a multiple of 8, or ``ROW_LEN`` or
                            ``ROW_COUNT`` zero
4      RANGE                A DTCM row not wholly in the DTCM, or a     First address of the row
                            system row that starts in the block window
                            or passes 0xFFFF_FFFF
5      MPU_DTCM             A DTCM access denied by the MPU             Address of the 64-bit word
6      MPU_SYSTEM           A system burst denied by the MPU            First address of the burst
7      BUS_READ             Error response to a read burst              First address of the burst
8      BUS_WRITE            Error response to a write burst             First address of the burst
9      DATA_ERROR           An uncorrectable half in a DTCM read        Address of the 64-bit word
                            (section 9)
=====  ===================  ==========================================  ==========================

The range is checked row by row as the channel reaches each row, so rows
before the first bad one are moved: the channel issues nothing for the bad
row, lets every transfer of the earlier rows finish, and then stops with
ERROR set. An error or ABORT met while it waits discards those transfers as
above, and the cause stays RANGE. A denied access is not performed.
``DMAn_CUR_DESC`` holds the address of the descriptor being fetched or run,
after a DESC_PTR error the bad pointer.

Transfers
~~~~~~~~~

System bursts never cross a 64-byte boundary. A row is cut into bursts at
every 64-byte boundary of its system address, so a burst has 1 to 8 words of
64 bits. Every burst is checked by the MPU with the channel domain and user
permissions before it is issued, from its first to its last byte. Every
64-bit DTCM access, descriptor reads included, is checked the same way before
it is requested.

The DTCM side is one requester of the DTCM arbiter (requester 2), which the
channels share by a weighted fair pick on ``DMAn_WEIGHT``. Each request is
one 64-bit word of one bank, with all byte enables set for a write. Each
channel has a virtual time, to which every pick of the channel adds 720
divided by its weight, rounded to an integer, and the pick serves the channel
with DTCM work whose time is least, the lower channel first on a tie. When
every channel has DTCM work, channel n therefore gets ``DMAn_WEIGHT`` divided
by the sum of the weights of the DMA bank cycles.

A busy channel has no DTCM work for short spells: at each descriptor end,
where it waits for its transfers and reads its next descriptor, and while the
data of its next read burst is on its way. Its time stands still while the
others' times go on, so it keeps the turns it misses and takes them when it
has work again. A busy channel keeps at most 32 turns of weight 1 (a time of
23,040) behind the busy channel furthest ahead, and an idle one is brought to
8 turns (5,760) behind, so a channel that starts gets a bounded run of turns.
A channel that has begun to drain a block of the read pool (below) into the
DTCM finishes it before another channel is served, so the block is free for
the next read as soon as it can be. Those words count in the channel's time
like any other.

Bursts on the system bus are ordered by the same weights, with picks of the
same kind that keep up to 8 turns of weight 1 of a busy channel that briefly
has no burst ready. In build M, read bursts and write bursts each have a pick
of their own. In build N, where the bus carries one burst at a time, one pick
orders both.

The engine buffers data in two arrays of 64 words of 64 bits:

- A read pool of eight blocks of eight words. A read burst is issued only
  when a block is held for all its beats, so read data is never stalled, and
  eight blocks allow eight reads in flight. Blocks are taken in the order of
  the weighted picks. A channel's share of the pool is the eight blocks times
  its weight over the weights of the busy channels that move data into the
  DTCM, rounded up. A channel that holds its share or more takes another
  block only while every busy channel under its share that moves data into
  the DTCM has a burst to offer, so a slow channel does not fill the pool
  while a faster one is between descriptors and then hold it for as long as
  its own DTCM turns take to drain it.
- A staging pool of eight blocks of eight words. A channel takes a block
  for each write burst, one channel a cycle in rotating order. It holds at
  most two blocks not yet requested on the bus in build M, the second taken
  only when the first has at most two words left to read from the DTCM, and
  one in build N. A write burst is issued only when all its words are in its
  block, and the block is freed as its last word leaves on the bus, so eight
  writes can wait for their responses while the blocks fill again.

With 60 to 80 cycles of memory latency, 8 reads and 8 writes are outstanding
at once in build M (``make test``, test ``dma_outstanding``). The shares of DMA
bank cycles over 10,000 cycles, with every channel busy and LS0 loading the
DTCM, are listed below (``make test``, tests ``dma_share`` and
``dma_n_share``). The limit is 10 percent of each share. The deviation in the
table is the largest of the four channels, as a part of the channel's share.

================  ===========  ==============  ================  ==========  ==========
Case              Weights      Directions      Memory latency    Dev. (M)    Dev. (N)
================  ===========  ==============  ================  ==========  ==========
``to_dtcm``       1, 2, 3, 4   All to DTCM     2 to 6 cycles     0.6 %       2.1 %
``to_system``     3, 1, 4, 2   All to system   2 to 6 cycles     0.0 %       0.7 %
``long_latency``  1, 2, 3, 4   All to DTCM     40 to 44 cycles   0.3 %       1.7 %
``mixed``         4, 1, 2, 8   Two each way    2 to 6 cycles     0.2 %       3.7 %
================  ===========  ==============  ================  ==========  ==========

The DMA took 7,894 to 8,656 of the 10,000 bank cycles in build M and 2,175
to 2,360 in build N, where the 32-bit bus is the limit.
With weights 1, 9, 4 and 14 changed to 5, 14, 13 and 1 while two channels
move data each way, the shares of the 10,000 cycles after the change deviate
by at most 0.8 % (M) and 8.1 % (N) from the new weights (``make test``, tests
``dma_share_change`` and ``dma_n_share_change``). With one channel at weight
15 that moves data to system memory, against three channels at 1 of either
direction or against 1, 3 and 1, and at weights 2, 10, 15 and 5 and with a
slave of 40 to 44 cycles, the shares deviate by at most 0.5 % (M) and 6.2 %
(N) (``make test``, tests ``dma_share_skewed`` and ``dma_n_share_skewed``).

Under full load, with both load-store slots streaming vector accesses, the
host sending single words and all four channels busy on self-linked
descriptors, two moving data to system memory and two into the DTCM, the
weight of 15 was put on each channel in turn with 1 on the others, and each
setting was judged over 10,000 cycles (``make test``, tests
``top_dma_share_skewed``, ``top_n_dma_share_skewed``,
``top_dma_share_skewed_short`` and ``top_n_dma_share_skewed_short``). The
results are listed below. The deviation is the largest of the four channels
over the four settings, and the bank cycles are those the DMA took.

============  =====  ==========  =====================  ==========  =====================
Descriptors   Build  Dev.        Dev. of the channel    DMA bank    Longest wait (LS0,
                                 at 15                  cycles      LS1, DMA, host)
============  =====  ==========  =====================  ==========  =====================
16 KiB        M      1.9 %       0.4 %                  6,779 to    3, 4, 5, 5
                                                        6,875
16 KiB        N      3.8 %       0.3 %                  3,136 to    3, 5, 5, 6
                                                        3,487
2 KiB         M      2.4 %       0.3 %                  6,270 to    3, 4, 5, 5
                                                        6,324
2 KiB         N      5.3 %       1.0 %                  3,193 to    3, 5, 5, 6
                                                        3,505
============  =====  ==========  =====================  ==========  =====================

No requester waited more than 8 cycles and no data was wrong.

The MPU holds a register write while ``pending`` is high. The engine raises it
while a DTCM request or a system burst waits for its MPU check, or has been
checked and not yet performed. A read burst is performed at its last beat and
a write burst at its response, in both builds. The MPU answers a check in the cycle after it
is asked, so no register write can take effect between a check and its
answer. While ``drain`` is high, from the cycle after an MPU page write
reaches the register bus (Appendix A), the engine starts no new access, so
the write waits only for the accesses already checked. At any other time the
engine goes on starting accesses while ``pending`` is high, however long the
slave takes to answer.

The events to the system unit are one-cycle pulses. ``done[n]`` is a pulse
when a descriptor of channel n with IRQ set completes, and ``err[n]`` when
channel n stops with an error or an abort.

System buses
~~~~~~~~~~~~

In build M every burst on the AXI4 master is INCR with 8-byte beats, all
write strobes set, and the channel number as ID. Up to 8 reads and 8 writes
are outstanding. Read data of different channels may be interleaved, and
``m_axi_rready`` and ``m_axi_bready`` are always 1 outside reset. SLVERR and
DECERR are both errors.

In build N each burst is one INCR burst of 32-bit transfers on the AHB5
master, two for each 64-bit word, with ``m_ahb_hprot`` set to a data access
in user mode. One burst is on the bus at a time, in the order of the joint
pick. A write burst starts once its first word is ready. A burst counts as
checked and not yet performed until its last transfer, so ``pending`` stays
high while it is on the bus.

An ERROR response ends the burst. The master drives IDLE in the second cycle
of the two-cycle response, which cancels the transfer already in its address
phase, and no further transfer of the burst is sent. Transfers completed
before the ERROR response have taken effect at the slave. The outcome for the
rest of the burst is as follows:

- Read. The words already received and the failed word are dropped with the
  burst, so no read data of the failed burst reaches the DTCM.
- Write. The words not yet sent are taken from the staging block and
  discarded, and their system addresses are not written.

The channel then stops with cause BUS_READ or BUS_WRITE, and
``DMAn_ERR_ADDR`` holds the first address of the burst, not that of the
failing transfer. ``pending`` stays high until the second cycle of the ERROR
response, and for a write until the last word has been discarded.

Meetings and resets
~~~~~~~~~~~~~~~~~~~

The outcome where the DMA meets other requests is listed below.

=====================================  ===========================================
Meeting                                Outcome
=====================================  ===========================================
Two channels on one DTCM word          The order of the grants decides
DMA and core or host on one DTCM word  The order of the DTCM grants decides
Write to a descriptor being fetched    Free, the channel may read either value
MPU write and DMA accesses in flight   The write takes effect only after every
                                       access checked under the old settings
                                       has been performed
ABORT and an error of the same         The error is reported
channel in one cycle
=====================================  ===========================================

A system burst that the slave never accepts, or never completes, keeps
``pending`` high. This is the behaviour of the system, not a fault of the
block. An MPU register write waits for that burst, from the core in EX2 and
from the host on the register bus, with the other channels held by the rule
on ``drain`` above (``make test``, tests ``dma_held`` and ``dma_n_held``). An ABORT does not
withdraw a burst that the MPU has already checked, whether it is on the bus,
where a request cannot be taken back, or still waits for the bus. The aborted
channel stops issuing and stays BUSY with ERROR clear until the slave
answers. The channel then discards the data of the burst and stops with
cause ABORT. Only a block reset releases such a channel without the slave
(``make test``, tests ``dma_stuck_abort``, ``dma_n_stuck_abort``,
``dma_stuck_reset`` and ``dma_n_stuck_reset``).

A block reset stops every channel at once. Transfers in flight are dropped
without a response, so the system slave must be reset with the block. While
reset is high, no DMA burst, beat or DTCM request is offered and
``m_axi_rready`` and ``m_axi_bready`` are 0. A register access in the first
cycle after reset is served normally. The core reset does not affect the DMA.

5. Host port
============

5.1 Transfers
-------------

The host port accepts one write burst and one read burst at a time. A new
write address is accepted once the response of the previous write has been
taken. A new read address is accepted once every beat of the previous read
has entered the block, so read bursts can overlap on the R channel.
``s_axi_bid`` and ``s_axi_rid`` return the ID of the burst.

The port supports the burst types below. A burst outside these rules is
answered with SLVERR on every beat and writes nothing.

======  ==================  ============================================
Burst   Beats               Rule
======  ==================  ============================================
FIXED   1 to 16             Every beat uses the same address
INCR    1 to 256            Beats step by the beat size
WRAP    2, 4, 8 or 16       Address aligned to the beat size
======  ==================  ============================================

The beat size can be 1, 2 or 4 bytes, and a size above 4 bytes is refused with
SLVERR. A narrow or unaligned beat uses only the byte lanes that AXI4 assigns
to it, and the write strobes select the bytes written within them. A write
beat with no strobe set accesses nothing and counts as OKAY.

Read and write beats are merged into one stream, alternating when both are
waiting, and every beat is performed in the order of that stream. A DTCM beat
is one request of the host requester for one 64-bit bank word, with the byte
enables of the beat. An ITCM beat is one 32-bit access to the ITCM host port.
A control register beat is one access of the control register bus.

Control registers take only 32-bit writes. A write beat to a control register
whose strobes are not all set is refused with SLVERR. A read of any size
returns the register on the lanes of the beat.

With the DTCM granting at once and no backpressure, write beats are performed
at one a cycle and read beats at one every two cycles (``make test``, test
``sys_throughput``).

5.2 Responses
-------------

Each beat gets one of the responses below. A refused beat changes nothing,
and the other beats of the burst proceed.

=========  ================================================================
Response   Cause
=========  ================================================================
OKAY       Beat performed
SLVERR     Denied by the MPU, uncorrectable DTCM half (section 9), locked
           register, write to a read-only
           register, unmapped offset inside a page, ``DBG_PC`` written or
           ``DBG_REG_DATA`` accessed while the core is not halted,
           partial write to a control register, illegal burst or size
DECERR     Unmapped address in the window or unmapped control page
=========  ================================================================

Every DTCM and ITCM beat is checked by the MPU with the host domain
(``SYS_HOST_DOMAIN``) and user permissions. A read beat is checked from its
first to its last byte lane, and a write beat from its first to its last
strobed byte. A denied beat does not reach the memory. Control register
beats are not checked by the MPU.

A read beat that is refused returns zero data. The write response carries
DECERR if any beat got DECERR, otherwise SLVERR if any beat got SLVERR, and
otherwise OKAY.

5.3 Ordering
------------

The write response is sent only after every beat of the burst has taken
effect. A read accepted after that response, and any core or DMA access
granted after it, sees the data. A read and a write that are in the block at
the same time are performed in their beat order in the merged stream, and the
host must not rely on that order.

6. Resets
=========

The block reset (``rst_n`` low) resets all control state of the block, and
the TCM contents are not reset. While ``rst_n`` is low every ready output of
the host port is low and no transfer is accepted. A burst in progress when
``rst_n`` goes low is dropped without a response, so the host must be reset
with the block. A host access presented in the first cycle after ``rst_n``
goes high is served normally. The core leaves the block reset halted with
cause RESET.

The core reset (``SYS_CTRL.CORE_RESET``) affects transfers in flight as
follows.

=================================  ==================================================
Transfer                           Outcome
=================================  ==================================================
Host transfers                     Proceed
DMA transfers                      Proceed
DTCM and ITCM accesses of others   Proceed
Core store granted by the DTCM     Completes
Core store not yet granted         Dropped
Core load or register access       Abandoned
Cache refill already on the bus    Completes on the bus, line discarded (section 10.8)
Cache refill not yet on the bus    Dropped
=================================  ==================================================

The core leaves the core reset halted with cause RESET and starts at
``SYS_START_PC`` on its first resume.

The core reset also resets the interrupt controller. Every IRQ register
returns to its reset value, the priority stack is emptied and latched events
are cleared. An event that arrives while the core is in reset is lost. While
the core is in reset a host access to the TRAP or IRQ page gets SLVERR. An
interrupt line that is high in the first cycle after the core reset ends is
pending, but no interrupt is taken until the core has been resumed and its
firmware has enabled the source and set STATUS.IE.

7. Meeting points
=================

The outcome where two requests meet on one address or resource is listed
below.

===================================  ===========================================================
Meeting                              Outcome
===================================  ===========================================================
LS0 and LS1 of one bundle on one     Both loads see memory before any store of the bundle.
word                                 Where the stores overlap, the LS1 bytes are written.
Core, DMA and host on one bank       The order of the DTCM grants decides. The requests of
word                                 each requester are granted in their own order.
Host and fetch on the ITCM           Round-robin. Fetch sees a host ITCM write for every
                                     bundle fetched after the write response. A host write
                                     inside the range held by the loop buffer invalidates
                                     the buffer and flushes lines already fetched.
Core and host on the control         The core goes first. After 4 consecutive cycles in
register bus                         which the core holds the bus while the host waits, the
                                     host gets the next cycle and keeps the bus until its
                                     access is done.
MPU write and accesses in flight     The write takes effect only after every access checked
                                     under the old settings has been performed.
MPU or ``SYS_HOST_DOMAIN`` write     The write waits on the register bus until every host
and host beats                       beat already checked by the MPU has been performed, and
                                     no host beat is checked while it waits.
Core control register write and      The write waits in EX2 until every older DTCM store of
older DTCM stores                    the core has been granted, and commits in the cycle
                                     after the bus accepts it (Appendix A).
MPU register write and DTCM access   Precise fault of the bundle (Cascais-DSP Instruction
in one bundle                        Set, section 9.2, Causes).
Host write and host read             Free. See section 5.3.
Core and host on one IRQ register    The register bus passes one access at a time, so the two
                                     never meet in one cycle. The bus order decides.
``IRQ_PENDING`` clear and a new      The bit stays set.
event of the same source
DMA event or doorbell while the      The event is lost, because the controller is in reset.
core is in reset
Corrected read and a write to the    The write wins. The write-back entry is cancelled, or not
same half                            loaded when the write is in the read-data cycle (section 9.3).
``SYS_ECC_CTRL`` write and DTCM      Accesses granted in the cycle of the write use the old
accesses                             CHECK, later ones the new.
``SYS_ECC_INJ_CTRL`` write and a     The grant takes the old mask and ARM, and ARM then takes the
write grant of the selected          written value.
requester
``SYS_ECC_STATUS`` clear and a new   The bit stays set, and the log takes the new error as if the
error                                status were clear.
Cache refill and DMA on the system   See section 10.5.
master
Invalidation and a refill of the     The refill completes on the bus and its line stays invalid
same line in flight                  (section 10.3).
``ICACHE_CTRL`` write and fetch      Fetch reads after the write use the new ENABLE, and the
                                     loop buffer and fetch queue are flushed (section 10.3).
===================================  ===========================================================

8. DTCM arbitration
===================

The DTCM has eight interleaved 64-bit banks, and address bits 5:3 select the
bank. Four requesters share them, numbered as in ``SYS_ARB_WEIGHT``. Each
requester presents at most one request a cycle, for one to eight banks, and
all banks of a request are granted in the same cycle. A request that merges
the two load-store accesses of one bundle (section 7) is presented by LS0 and
covers the banks of both accesses. A write of less than a
32-bit half of a bank word is a read-modify-write and holds its bank for two
cycles.

A QPP gather or scatter is one request on the port of its slot, with one bank
for each enabled lane and its own row in each bank. Its lanes always fall in
different banks. A scatter writes a halfword to each bank, so every bank of a
scatter is a read-modify-write held for two cycles. A gather or scatter with
no enabled lane makes no request.

Each cycle the arbiter serves urgent requesters first, oldest first, and the
others by weighted round-robin on ``SYS_ARB_WEIGHT``. A requester becomes
urgent when its wait reaches its bound (``SYS_ARB_BOUND``) less 6 cycles. An urgent requester that is blocked reserves its banks,
so no later requester takes them. Every request is granted within its bound
as long as every bound is at least 7, which is the smallest legal bound.
With the reset settings no requester waits more than 8 cycles. The wait of an
LS request is counted from the cycle its bundle enters EX3. These bounds hold
for gather and scatter requests as for any other. A write-back of a corrected
half (section 9.3) uses a bank only in a cycle in which no requester presents
it, so it changes no grant and no wait.

9. DTCM error correction
========================

Every 32-bit half of a DTCM bank word is stored with seven check bits of a
(39,32) Hsiao code in one 39-bit macro word. Reads are checked and single-bit
errors corrected while ``SYS_ECC_CTRL.CHECK`` is 1. The ITCM, the loop buffer
and the DMA pools are not protected.

9.1 Code
--------

Data bit d of a half is bit d of the macro word, and check bit c is bit 32 + c.
Check bit c is the XOR of the data bits whose row below lists c. Every data
bit has three check bits and every check bit stands alone, so every column of
the check matrix has odd weight. The word of all zeros is a code word.

The check bits of each data bit are listed below.

=========  ==============  =========  ==============
Data bit   Check bits      Data bit   Check bits
=========  ==============  =========  ==============
0          0, 1, 3         16         1, 2, 6
1          0, 1, 4         17         1, 3, 4
2          0, 1, 5         18         1, 3, 5
3          0, 1, 6         19         1, 3, 6
4          0, 2, 3         20         1, 4, 5
5          0, 2, 4         21         1, 4, 6
6          0, 2, 5         22         1, 5, 6
7          0, 2, 6         23         2, 3, 4
8          0, 3, 4         24         2, 3, 5
9          0, 3, 5         25         2, 3, 6
10         0, 4, 5         26         2, 4, 5
11         0, 4, 6         27         2, 4, 6
12         0, 5, 6         28         2, 5, 6
13         1, 2, 3         29         3, 4, 6
14         1, 2, 4         30         3, 5, 6
15         1, 2, 5         31         4, 5, 6
=========  ==============  =========  ==============

A read recomputes the check bits from the stored data bits, and the syndrome
is their XOR with the stored check bits. The outcome of the syndrome is listed
below.

==============================================  ==================================
Syndrome                                        Outcome
==============================================  ==================================
Zero                                            Clean
The check bits of data bit d                    Corrected, data bit d inverted
One bit set                                     Corrected, the data bits unchanged
Any other value                                 Uncorrectable
==============================================  ==================================

Every single-bit error of the 39 bits is therefore corrected, and every
double-bit error is reported as uncorrectable.

9.2 Accesses
------------

Every half written gets its check bits, whatever the value of CHECK. The
halves that an access reads and writes are listed below.

===================================  ==============================================================
Access                               Halves
===================================  ==============================================================
Core load, VLDQ lane                 Reads each half that holds an enabled byte
DMA read (descriptor or data)        Reads both halves of its 64-bit word
Host read beat                       Reads the half of the beat
Write of whole halves                Writes them directly and reads nothing
Write of part of a half              Read-modify-write. The old half is read, decoded, merged with
(SB, SH, a masked or unaligned VST,  the new bytes and written with fresh check bits in the next
a VSTQ lane, a host byte or          cycle. Halves of the same word that the write covers whole
halfword beat)                       are written from the new data and never read.
Merged LS0 and LS1 request           A read-modify-write that also reads every half the load uses
===================================  ==============================================================

While CHECK is 0, reads return the stored data bits, and nothing is detected,
corrected, counted, logged or written back. A read-modify-write then merges
the stored bits. A write of ``SYS_ECC_CTRL`` applies to every access granted
in the cycles after the write takes effect, and an access granted in the
cycle of the write uses the old value.

The macros power up with arbitrary contents. Firmware (or the host) must
write every half that will be read, with CHECK at 0 or with whole-half
writes, before it sets CHECK. A partial write with CHECK at 1 reads the old
half, so on a half never written it is likely to fail as uncorrectable.

9.3 Write-back
--------------

A corrected half is returned corrected, and the memory is repaired by a
write-back. Each macro (one half of a bank) has one write-back entry that
holds a row and the corrected code word.

* The entry is loaded in the read-data cycle of a read that finds the half
  corrected, when the entry is empty and the same request does not write that
  half. A half that the merge of a read-modify-write writes gets fresh check
  bits instead.
* A write of the half at the same row cancels the entry from the first cycle
  in which a requester presents it, whether or not it is granted then, and
  the merge of a read-modify-write cancels it in its write cycle. A write
  presented in the read-data cycle itself, such as a request granted in the
  cycle after the read, stops the entry from being loaded.
* The write-back is made in a cycle in which no requester presents a request
  for that bank, no read-modify-write holds the bank and CHECK is 1. It never
  takes a bank cycle that a requester asks for.
* A corrected half found while the entry is full is returned and logged but
  not written back. It is corrected again by the next read.

9.4 Errors seen by the requesters
---------------------------------

The outcome of a corrected and of an uncorrectable half for each requester is
listed below. A corrected half behaves as a clean one in every case.

==================================  ================================================================
Access                              Uncorrectable half
==================================  ================================================================
Core load (LS0, LS1, merged         The destination is written with the stored bits, and the core
request, VLDQ)                      takes a DATA_ERROR (Cascais-DSP Instruction Set, section 9.7).
Core write of part of a half        The half is not written, the other halves and banks of the
(LS0, LS1, merged request, VSTQ)    request are, and the core takes a DATA_ERROR.
DMA read (descriptor or data)       The word is discarded and the channel stops with cause
                                    DATA_ERROR (section 4.7). No burst that would carry the word is
                                    issued.
Host read beat                      SLVERR, with the stored bits as read data
Host write of part of a half        SLVERR, and the half is not written. The response follows the
                                    check of the old half, one cycle later than for a whole write.
==================================  ================================================================

``TRAP_TVAL`` of a DATA_ERROR is the byte address of the failing half. Where
one request has several, it is the lowest bank and then the lower half. A
merged LS0 and LS1 request is one request. Where the LS0 and LS1 requests of
one bundle both fail and are granted in the same cycle, TVAL is the LS0
request's. Otherwise each request reports in the cycle after its own grant:
the first one granted gives TVAL, and the other is merged into the pending
DATA_ERROR or, once that has been taken, raises a second one (Cascais-DSP
Instruction Set, section 9.7). ``DMAn_ERR_ADDR`` is the address of the
64-bit word.

9.5 Status, log and interrupts
------------------------------

``SYS_ECC_STATUS.CORRECTED`` and ``UNCORRECTABLE`` are set by every half read
with CHECK at 1 that is corrected or uncorrectable. That covers loads, DMA and
host reads and the old half of a read-modify-write. They are cleared by
writing 1 (W1C), and an error in the cycle of the clear leaves its bit set.
``SYS_ECC_COUNT`` counts the corrected half reads, saturates at 0xFFFF and is
cleared by any write.

The log (``SYS_ECC_ADDR`` and ``SYS_ECC_INFO``) holds one half. It takes the
first error after the status was clear, and it takes an uncorrectable error
while it holds a corrected one, but it never replaces an uncorrectable error
until UNCORRECTABLE is cleared. An error in the cycle of a clear is taken as
if the status were clear. Of several halves in one cycle, an uncorrectable
one goes first, then the lowest bank and then the lower half.

The log fields are listed below.

==============  ===============================================================================
Field           Meaning
==============  ===============================================================================
ADDR 31:0       Byte address of the half: row, bank (address bits 5:3) and half (bit 2)
SYNDROME 6:0    Syndrome of the read (section 9.1)
REQUESTER 9:8   0 LS0 (a merged request included), 1 LS1, 2 DMA, 3 host
UNCORRECTABLE   1 for an uncorrectable half, 0 for a corrected one
==============  ===============================================================================

The status, the count and the log show an error from the third cycle after
the grant of its request. ``SYS_HIRQ_STATUS`` bits ECC_CORRECTED and
ECC_UNCORRECTABLE are set in the same cycle. The core interrupt source 25
(ECC) is pending while either status bit is 1. It is a level, like an
external line, so a core reset does not lose it while the status keeps the
error.

9.6 Injection
-------------

``SYS_ECC_INJ_DATA`` and ``SYS_ECC_INJ_CTRL`` hold a 39-bit flip mask (data
bits 31:0, check bits 6:0), a requester numbered as in REQUESTER and ARM.
While ARM is 1, the next write granted to that requester has the mask XORed
into the code word of every half it writes, in both builds and whatever
CHECK is, and ARM clears at that grant. A read-modify-write takes the mask in
its merge. A write of ``SYS_ECC_INJ_CTRL`` in the cycle of that grant sets
ARM to the written value after the grant has used the old settings.

While ``MPU_CTRL.LOCK`` is 1, a host write to ``SYS_ECC_CTRL``,
``SYS_ECC_INJ_DATA`` or ``SYS_ECC_INJ_CTRL`` gets SLVERR and changes nothing.
Core writes are accepted, and the host may still clear the status and the
count.

9.7 Resets
----------

A block reset sets CHECK, ARM, the status, the count, the log and the
injection mask to 0, drops every write-back entry and every DATA_ERROR not
yet taken, and leaves the memory alone. A dropped write-back only leaves the
error for the next read to correct.

A core reset leaves the error registers, the log, the write-back entries and
the memory alone. It drops a DATA_ERROR that the core has not taken, and an
error of a core access granted before the core reset is logged but not
reported to the core. The ECC interrupt source stays pending through a core
reset, and is taken once the restarted firmware enables it.

10. Instruction cache
=====================

The core fetches code outside the block's 1 MiB window through an 8 KiB
read-only instruction cache. Its refills go out on the system master beside
the DMA. The ITCM, the loop buffer and the instruction set are unchanged, and
a program may call between ITCM code and external code freely. Code in the
window but outside the ITCM raises FETCH_FAULT as before.

10.1 Operation
--------------

The cache is two-way set-associative with 32-byte lines, so a cache line is a
fetch line. It is split by address bit 5 into an even and an odd half. Each
half holds 64 sets indexed by address bits 11:6, with a tag of address bits
31:12 and a valid bit for each way and one LRU bit for each set. A lookup of a
two-line window looks up each line in its own half.

External code is fetched through the cache only while ``ICACHE_CTRL.ENABLE``
is 1. While it is 0, a fetch outside the window raises FETCH_FAULT as a fetch
outside the ITCM did before. The execute check of the MPU applies to every
cached fetch, hits included, so an MPU change applies to cached lines at once.
While the MPU is disabled (``MPU_CTRL.ENABLE`` 0) every external address is
executable, and firmware must enable the MPU before it runs code that must not
reach a device region.

Code whose lines are all in the cache runs in exactly the cycles of the same
code in the ITCM at the same offset within 64 bytes, hardware loops and the
loop buffer included.

10.2 Refills
------------

A lookup that misses on a line that the fetcher needs starts a refill of that
line, and the fetcher waits for it. The fetcher reads ahead along its
predicted path, so it can also refill lines that are never executed, the
targets of jumps in words after a JR, RETT or TRAP, past the end of the code
or past a halt included. Only the execute check of the MPU keeps refills out
of a region (section 10.1). The rules below govern refills.

- Each half has one refill slot with a line buffer, so at most two refills
  are in flight, one in each half. A slot is reserved before its request
  goes out, so read data is never stalled.
- A refill, demand or prefetch, starts only from an execute lookup of its own
  line made in the cycle before it enters its slot, and only when that lookup
  grants execute on every byte of the line. A denied line is never read.
- A demand refill of a single line also looks up the next line in the cycle
  after it starts, in which the fetcher makes no lookup of its own. If that
  line is outside the window, misses, is executable and its slot is free, its
  refill starts too (next-line prefetch).
- A line whose refill is in flight is not requested again. A lookup of it
  waits for it. A demand that finds its slot busy with another line waits for
  that slot and is looked up again when the slot has its line.
- No refill starts in a cycle in which the register bus drains for an MPU
  write (Appendix A), and a refill whose lookup was made in the cycle in which
  an MPU write took effect is dropped before its request goes out. A refill
  whose lookup was made under the old settings is pending for the MPU until
  its last beat has arrived, in both builds, so an MPU write waits for it,
  whether its request waits for the bus or the slave has taken it. The
  register bus drains meanwhile, so no refill starts, and a demand that waits
  for that refill's slot is looked up again under the new settings.
- A refill reads the aligned line as one burst, four 64-bit beats on AXI and
  eight 32-bit beats on AHB. When its last beat has arrived, the line is
  written whole into the LRU way of its set (an invalid way first), data, tag
  and valid bit together, so a lookup sees either the old or the new line.
- In the cycle in which a line is written, the line buffer answers a lookup
  of that line directly.

10.3 Invalidation and synchronization
-------------------------------------

The cache does not snoop. Software must invalidate a line after the code in
it has changed in system memory, whoever changed it. A write of 1 to
``ICACHE_INV`` bit 0 clears every valid bit in one cycle. A write to
``ICACHE_INV_ADDR`` clears the line that holds the written address, in
whichever way holds it. A refill in flight whose line an invalidation covers
(every refill, for ``ICACHE_INV``) finishes on the bus, but its line is never
made valid, and a fetcher waiting on it misses again and reads it again.

Until a changed line is invalidated the cache may go on returning the old
code. An invalidation while system memory is unchanged has no architectural
effect.

Every write to ``ICACHE_CTRL``, ``ICACHE_INV`` and ``ICACHE_INV_ADDR``
invalidates the loop buffer and flushes the fetch queue, whatever value it
writes, as an MPU write does. A core write to any of these three registers is
a synchronizing write, so the next bundle is fetched under the new state. A
host write takes effect at once, and bundles already past the fetch queue may
still run the old code, as with a host ITCM write under a running core.
These writes take effect in the cache one cycle after the bus accepts them.

10.4 Counters
-------------

``ICACHE_HITS`` counts, for every fetch read of the cache, each line of the
read that the cache finds valid, up to two for a two-line window, including
reads that the fetcher later discards. ``ICACHE_MISSES`` counts refills
started, demand and prefetch, including one dropped before its request by an
MPU write or a core reset. Both saturate at ``0xFFFF_FFFF``. A write of any
value clears one of them, and an event in the cycle of the write is not
counted. A counter shows an event two cycles after it.

10.5 System master
------------------

The system-bus ID is three bits wide. The DMA keeps IDs 0 to 3, and the cache
uses ID 4 for all its reads, so its responses return in request order. Read
data is routed by ID. The DMA keeps its 8 reads and 8 writes outstanding in
build M, and the cache adds at most two reads of its own. The AXI master
carries ``m_axi_arprot`` and ``m_axi_awprot``, and the AHB master ``HPROT``,
as listed in section 2. The outcome where a refill and a DMA transfer meet is
listed below.

===================================  ===========================================================
Meeting                              Outcome
===================================  ===========================================================
Refill and DMA read request, both    The refill goes first, in build M on the AXI read address
waiting                              channel and in build N as the next AHB burst.
Refill and a DMA read request        The DMA request stays until it is taken, as AXI requires,
already on the AXI address channel   and the refill follows it.
Refill and a DMA burst in progress   The refill waits for the end of that burst, then goes
on AHB                               ahead of every DMA burst, read or write.
Refill and DMA write (AXI)           Independent channels.
Refill read data and DMA read data   Interleaved as the slave returns them, routed by ID.
A refill of code that a DMA write    The refill returns what the slave holds when it reads.
changes                              Software must invalidate after the write completes.
===================================  ===========================================================

10.6 Errors
-----------

A read error on any beat of a refill (``RRESP`` SLVERR or DECERR, AHB ERROR)
drops the line. It is neither written nor made valid, and an AHB refill ends
at the failing word. The fetcher gets the line marked with a bus error, and a
bundle that takes a syllable from it raises FETCH_ERROR at commit, unless an
earlier syllable of the bundle lies in a line that the MPU denies. A bundle
that starts in a failed line raises FETCH_ERROR whatever line follows
(Cascais-DSP Instruction Set, section 9.2). A bundle that is never executed
raises nothing. The slot keeps a failed line, marked, until it starts another
refill or an invalidation or a core reset drops it, and lookups of the line
take it from there in that time, so that both lines of a window can fail and
be taken together. A fetch of the line after that reads it again.

10.7 Waiting on the bus
-----------------------

A refill waits as long as the slave takes. While the fetcher waits and EX2
holds no bundle, the commit stage is at a boundary in every cycle, so a
pending interrupt, DATA_ERROR or debug halt is taken before the awaited
bundle, whose address becomes EPC or the halt PC. The fetcher drops its wait,
and the refill still completes into the cache.

10.8 Resets
-----------

A block reset leaves every line invalid, every slot empty, ``ENABLE`` 0 and
both counters 0. The bridge handles refills in flight as it does DMA
transfers. A core reset invalidates every line and the loop buffer, and keeps
``ENABLE`` and the counters. A refill whose request is not yet on the bus is
dropped. A refill whose request is on the bus completes on the bus, and its
beats are taken and discarded, because the order of the outstanding reads is
reset only by the block reset. Its slot stays busy until that read's last
beat has been discarded, so a response to a read made before a core reset is
never taken as the answer to a new read, and the cache never has more than
two reads outstanding.

Appendix A. Control register bus
================================

The control register bus connects the core and the host to the register
pages. The arbiter in the system unit passes one access at a time to the
slave of the addressed page. The signals of one slave port are listed below.

===========  ======  =====  ====================================================
Signal       From    Width  Description
===========  ======  =====  ====================================================
``req``      master  1      Access valid, address and data held until ready
``we``       master  1      Write
``addr``     master  16     Byte offset in the control region, word aligned
``wdata``    master  32     Write data
``priv``     master  1      Supervisor access
``host``     master  1      Host access
``commit``   master  1      The write may take effect
``drain``    master  1      An MPU page write was on the bus in the last cycle
``ready``    slave   1      The access is done in this cycle
``err``      slave   1      The access is refused
``rdata``    slave   32     Read data, valid while req and ready are high
``promise``  slave   1      Registered, this cycle is promised to a core write
===========  ======  =====  ====================================================

The slave drives ``ready``, ``err`` and ``rdata`` as combinational functions of
``req``, ``addr``, ``we``, ``priv``, ``host`` and its own registered state,
and never of ``commit``. The core can therefore form ``commit`` from ``err``
without a loop. A read has no side effect. A write takes effect at the clock
edge where ``req``, ``we``, ``ready`` and ``commit`` are high and ``err`` is
low. The host master drives ``commit`` high.

With ``ready`` low the master holds the access, and the core holds its bundle
in EX2. With ``err`` high the access is refused, the core takes a precise
fault and the host gets SLVERR. The arbiter itself refuses an unmapped page, a
core access to the DBG page and a user-mode access to a supervisor-only page,
and the slave is not asked. A slave raises ``err`` for an unmapped offset and
for a write to a read-only or locked register. The MPU slave answers the MPU,
TRAP and IRQ pages, and refuses every access to the TRAP and IRQ pages while
the core is in reset.

A core write takes two cycles at least. In the first, ``commit`` is low and
the answer is registered by the core. A write answered with ``ready`` high and
``err`` low is promised the next cycle, in which the arbiter grants the core
again and the slave must answer the same access with ``ready`` high and
``err`` low. The arbiter registers the promise and drives it to the core as
``promise``. It is low to the host, and the page slaves leave it undriven. The
core commits the write only in a cycle with ``promise`` high, so its EX2 hold
is formed from registered state and never from ``ready``. A bundle that does
not commit in the promised cycle asks again, and the next answer makes a new
promise. The arbiter makes no promise in the cycle after which the host is due
(section 7), and makes none from a promised cycle.

The promise is kept as follows. The SYS, LOOP, TRAP, IRQ and DMA pages are
always ready to the core. An MPU page write is ready only while ``pending`` of
the LSU, the host port and the DMA is low, and the arbiter holds an MPU or
``SYS_HOST_DOMAIN`` write while a checked host beat is pending. The LSU starts
no new access while the write holds EX2, the host port checks no new beat
while such a write is on the bus (section 7), and the DMA starts no new access
while ``drain`` is high. None of them can therefore raise its ``pending`` in
the promised cycle. The arbiter raises ``drain`` on every slave port in the
cycle after each cycle in which it passes an MPU page write that it does not
refuse, from the core or the host. It answers a core MPU page write only in a
cycle in which ``drain`` is already high, so such a write takes one cycle
more than other writes.
