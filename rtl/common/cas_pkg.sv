// ============================================================================
// cas_pkg.sv : shared widths, address map, registers and encodings
// ============================================================================
package cas_pkg;

  // --------------------------------------------------------------------------
  // Widths
  // --------------------------------------------------------------------------
  localparam int ADDR_W       = 32;
  localparam int XLEN         = 32;
  localparam int VLEN         = 128;
  localparam int LANES        = 8;
  localparam int NUM_SREGS    = 32;
  localparam int NUM_VREGS    = 32;
  localparam int NUM_PREGS    = 8;
  localparam int DOMAINS      = 8;
  localparam int DOMAIN_W     = 3;
  localparam int MPU_REGIONS  = 16;

  // --------------------------------------------------------------------------
  // Address map of the 1 MiB block window
  // --------------------------------------------------------------------------
  localparam logic [ADDR_W-1:0] WIN_SIZE      = 32'h0010_0000;
  localparam logic [ADDR_W-1:0] DTCM_BASE     = 32'h0000_0000;
  localparam logic [ADDR_W-1:0] DTCM_SIZE_M   = 32'h0002_0000;
  localparam logic [ADDR_W-1:0] DTCM_SIZE_N   = 32'h0001_0000;
  localparam logic [ADDR_W-1:0] ITCM_BASE     = 32'h0004_0000;
  localparam logic [ADDR_W-1:0] ITCM_SIZE     = 32'h0001_0000;
  localparam logic [ADDR_W-1:0] CTRL_BASE     = 32'h000F_0000;
  localparam logic [ADDR_W-1:0] CTRL_SIZE     = 32'h0001_0000;

  // --------------------------------------------------------------------------
  // Memories
  // --------------------------------------------------------------------------
  localparam int DTCM_BANKS     = 8;
  localparam int DTCM_ROW_W_M   = 11;
  localparam int DTCM_ROW_W_N   = 10;
  localparam int ITCM_ADDR_W    = 16;
  localparam int ITCM_LINE_W    = 256;
  localparam int ITCM_LINES     = 2048;
  localparam int LBUF_ENTRIES   = 64;
  localparam int DTCM_HALVES    = 2;

  // --------------------------------------------------------------------------
  // Instruction cache for code outside the block window
  // --------------------------------------------------------------------------
  localparam int IC_SETS        = 64;
  localparam int IC_WAYS        = 2;
  localparam int IC_HALVES      = 2;
  localparam int IC_SET_W       = 6;
  localparam int IC_TAG_LSB     = 12;
  localparam int IC_TAG_W       = ADDR_W - IC_TAG_LSB;
  localparam int IC_COUNT_W     = 32;
  localparam int WIN_ADDR_W     = 20;

  // Settings and pulses from the SYS page, applied by the cache in the next cycle
  typedef struct packed {
    logic              enable;
    logic              write_ctrl;
    logic              inv_all;
    logic              inv_line;
    logic [ADDR_W-1:0] inv_addr;
    logic              clear_hits;
    logic              clear_misses;
  } icache_ctl_t;

  typedef struct packed {
    logic [IC_COUNT_W-1:0] hits;
    logic [IC_COUNT_W-1:0] misses;
  } icache_sts_t;

  // System-bus IDs and protection, AXI AxPROT order (instruction, secure, privileged)
  localparam int SYS_ID_W       = 3;
  localparam logic [SYS_ID_W-1:0] SYS_ID_REFILL = 3'd4;
  localparam logic [2:0] PROT_DMA = 3'b000;

  // --------------------------------------------------------------------------
  // DTCM error correction, (39,32) Hsiao code on each bank half
  // --------------------------------------------------------------------------
  localparam int ECC_DATA_W     = 32;
  localparam int ECC_CHECK_W    = 7;
  localparam int ECC_CODE_W     = ECC_DATA_W + ECC_CHECK_W;
  localparam int ECC_COUNT_W    = 16;

  // Data bits of each check bit, rows of the check matrix
  localparam logic [ECC_CHECK_W-1:0][ECC_DATA_W-1:0] ECC_ROWS = {
    32'hFA69_1888,
    32'hD554_9644,
    32'hACB2_4D22,
    32'h638E_2311,
    32'h1F81_E0F0,
    32'h007F_E00F,
    32'h0000_1FFF
  };

  // Outcome of one half read, in the read-data cycle
  typedef struct packed {
    logic                   corrected;
    logic                   uncorrectable;
    logic [ECC_CHECK_W-1:0] syndrome;
  } ecc_half_t;

  typedef struct packed {
    logic                   check;
    logic                   inject;
    logic [1:0]             inject_req;
    logic [ECC_CODE_W-1:0]  inject_mask;
  } ecc_cfg_t;

  // Halves of a bank word that hold at least one of the given bytes
  function automatic logic [DTCM_HALVES-1:0] halves_of(input logic [7:0] bytes);
    for (int h = 0; h < DTCM_HALVES; h++) begin
      halves_of[h] = |bytes[h*(ECC_DATA_W/8)+:ECC_DATA_W/8];
    end
  endfunction

  // --------------------------------------------------------------------------
  // DTCM requesters
  // --------------------------------------------------------------------------
  localparam int NUM_REQ        = 4;
  localparam int REQ_LS0        = 0;
  localparam int REQ_LS1        = 1;
  localparam int REQ_DMA        = 2;
  localparam int REQ_HOST       = 3;
  localparam int ARB_WEIGHT_W   = 4;
  localparam int ARB_BOUND_W    = 6;
  localparam int ARB_BOUND_MIN  = 7;
  localparam int ARB_BOUND_RST  = 8;

  typedef struct packed {
    logic [NUM_REQ-1:0][ARB_WEIGHT_W-1:0] weight;
    logic [NUM_REQ-1:0][ARB_BOUND_W-1:0]  bound;
  } arb_cfg_t;

  // --------------------------------------------------------------------------
  // MPU
  // --------------------------------------------------------------------------
  typedef enum logic [1:0] {
    MPU_READ  = 2'd0,
    MPU_WRITE = 2'd1,
    MPU_EXEC  = 2'd2
  } mpu_access_e;

  // --------------------------------------------------------------------------
  // Control register page, offsets from CTRL_BASE
  // --------------------------------------------------------------------------
  localparam int RB_ADDR_W = 16;

  localparam logic [3:0] PAGE_SYS  = 4'h0;
  localparam logic [3:0] PAGE_DBG  = 4'h1;
  localparam logic [3:0] PAGE_LOOP = 4'h3;
  localparam logic [3:0] PAGE_MPU  = 4'h4;
  localparam logic [3:0] PAGE_TRAP = 4'h5;
  localparam logic [3:0] PAGE_IRQ  = 4'h6;
  localparam logic [3:0] PAGE_DMA  = 4'h8;

  // System page
  localparam logic [11:0] SYS_ID          = 12'h000;
  localparam logic [11:0] SYS_CTRL        = 12'h004;
  localparam logic [11:0] SYS_STATUS      = 12'h008;
  localparam logic [11:0] SYS_START_PC    = 12'h00C;
  localparam logic [11:0] SYS_HIRQ_STATUS = 12'h010;
  localparam logic [11:0] SYS_HIRQ_ENABLE = 12'h014;
  localparam logic [11:0] SYS_DOORBELL_H  = 12'h018;
  localparam logic [11:0] SYS_DOORBELL_C  = 12'h01C;
  localparam logic [11:0] SYS_FAULT_ADDR  = 12'h020;
  localparam logic [11:0] SYS_FAULT_SYND  = 12'h024;
  localparam logic [11:0] SYS_HOST_DOMAIN = 12'h028;
  localparam logic [11:0] SYS_ARB_WEIGHT  = 12'h040;
  localparam logic [11:0] SYS_ARB_BOUND   = 12'h050;
  localparam logic [11:0] SYS_ECC_CTRL    = 12'h080;
  localparam logic [11:0] SYS_ECC_STATUS  = 12'h084;
  localparam logic [11:0] SYS_ECC_COUNT   = 12'h088;
  localparam logic [11:0] SYS_ECC_ADDR    = 12'h08C;
  localparam logic [11:0] SYS_ECC_INFO    = 12'h090;
  localparam logic [11:0] SYS_ECC_INJ_DATA = 12'h094;
  localparam logic [11:0] SYS_ECC_INJ_CTRL = 12'h098;
  localparam logic [11:0] SYS_ICACHE_CTRL  = 12'h100;
  localparam logic [11:0] SYS_ICACHE_INV   = 12'h104;
  localparam logic [11:0] SYS_ICACHE_INV_ADDR = 12'h108;
  localparam logic [11:0] SYS_ICACHE_HITS  = 12'h10C;
  localparam logic [11:0] SYS_ICACHE_MISSES = 12'h110;

  localparam logic [31:0] SYS_ID_VALUE    = 32'hCA5D_0100;

  // Debug page
  localparam logic [11:0] DBG_CTRL        = 12'h000;
  localparam logic [11:0] DBG_STATUS      = 12'h004;
  localparam logic [11:0] DBG_PC          = 12'h008;
  localparam logic [11:0] DBG_BP_ADDR     = 12'h010;
  localparam logic [11:0] DBG_BP_CTRL     = 12'h014;
  localparam logic [11:0] DBG_REG_SEL     = 12'h040;
  localparam logic [11:0] DBG_REG_DATA    = 12'h044;
  localparam int          DBG_BREAKPOINTS = 4;

  // Loop page
  localparam logic [11:0] LOOP_START      = 12'h000;
  localparam logic [11:0] LOOP_END        = 12'h004;
  localparam logic [11:0] LOOP_COUNT      = 12'h008;
  localparam logic [11:0] LOOP_MODE       = 12'h00C;
  localparam logic [11:0] LOOP_STRIDE     = 12'h010;

  // MPU page
  localparam logic [11:0] MPU_CTRL        = 12'h000;
  localparam logic [11:0] MPU_REGION      = 12'h100;
  localparam logic [11:0] MPU_RGN_BASE    = 12'h000;
  localparam logic [11:0] MPU_RGN_LIMIT   = 12'h004;
  localparam logic [11:0] MPU_RGN_SUP     = 12'h008;
  localparam logic [11:0] MPU_RGN_USER    = 12'h00C;
  localparam logic [11:0] MPU_RGN_STRIDE  = 12'h010;

  // Trap page
  localparam logic [11:0] TRAP_EPC        = 12'h000;
  localparam logic [11:0] TRAP_CAUSE      = 12'h004;
  localparam logic [11:0] TRAP_TVAL       = 12'h008;
  localparam logic [11:0] TRAP_STATUS     = 12'h00C;
  localparam logic [11:0] TRAP_TVEC       = 12'h010;
  localparam logic [11:0] TRAP_DOMAIN     = 12'h014;
  localparam logic [11:0] TRAP_SCRATCH    = 12'h018;

  // IRQ page
  localparam logic [11:0] IRQ_PENDING     = 12'h000;
  localparam logic [11:0] IRQ_ENABLE      = 12'h004;
  localparam logic [11:0] IRQ_LEVEL       = 12'h008;
  localparam logic [11:0] IRQ_ACTIVE      = 12'h00C;
  localparam logic [11:0] IRQ_PRIO        = 12'h010;
  localparam int          IRQ_SOURCES     = 26;
  localparam int          IRQ_SRC_W       = 5;
  localparam int          IRQ_PRIO_W      = 4;
  localparam int          IRQ_EXT         = 16;
  localparam int          IRQ_DMA_DONE    = 16;
  localparam int          IRQ_DMA_ERR     = 20;
  localparam int          IRQ_DOORBELL    = 24;
  localparam int          IRQ_ECC         = 25;
  localparam int          IRQ_CHANNELS    = 4;

  // --------------------------------------------------------------------------
  // Run control between the system unit and the core
  // --------------------------------------------------------------------------
  typedef enum logic [2:0] {
    DBG_REG_SCALAR = 3'd0,
    DBG_REG_VECTOR = 3'd1,
    DBG_REG_PRED   = 3'd2,
    DBG_REG_CSR    = 3'd3,
    DBG_REG_QPP    = 3'd4
  } dbg_reg_class_e;

  typedef struct packed {
    logic                                  halt_req;
    logic                                  resume;
    logic                                  step;
    logic                                  set_pc;
    logic [ADDR_W-1:0]                     dbg_pc;
    logic [ADDR_W-1:0]                     start_pc;
    logic [DBG_BREAKPOINTS-1:0]            bp_en;
    logic [DBG_BREAKPOINTS-1:0][ADDR_W-1:0] bp_addr;
  } run_ctl_t;

  typedef enum logic [1:0] {
    HALT_RESET = 2'd0,
    HALT_DEBUG = 2'd1,
    HALT_STEP  = 2'd2,
    HALT_BREAK = 2'd3
  } halt_cause_e;

  typedef struct packed {
    logic                                  halted;
    halt_cause_e                           halt_cause;
    logic                                  fault;
    logic [ADDR_W-1:0]                     pc;
    logic [ADDR_W-1:0]                     fault_addr;
    logic [31:0]                           fault_synd;
  } run_sts_t;

  typedef struct packed {
    logic                                  req;
    logic                                  we;
    dbg_reg_class_e                        cls;
    logic [4:0]                            idx;
    logic [1:0]                            word;
    logic [31:0]                           wdata;
  } dbg_reg_req_t;

  // --------------------------------------------------------------------------
  // Syllable fields
  // --------------------------------------------------------------------------
  localparam int SYL_W      = 32;
  localparam int MAX_SYL    = 5;
  localparam int OPND_W     = 28;
  localparam int STOP_BIT   = 31;

  typedef enum logic [2:0] {
    CLS_S  = 3'd0,
    CLS_LS = 3'd1,
    CLS_V0 = 3'd2,
    CLS_V1 = 3'd3
  } syl_class_e;

  // Scalar opcodes
  localparam logic [5:0] S_NOP    = 6'h00;
  localparam logic [5:0] S_ADD    = 6'h01;
  localparam logic [5:0] S_SUB    = 6'h02;
  localparam logic [5:0] S_AND    = 6'h03;
  localparam logic [5:0] S_OR     = 6'h04;
  localparam logic [5:0] S_XOR    = 6'h05;
  localparam logic [5:0] S_SLL    = 6'h06;
  localparam logic [5:0] S_SRL    = 6'h07;
  localparam logic [5:0] S_SRA    = 6'h08;
  localparam logic [5:0] S_SLT    = 6'h09;
  localparam logic [5:0] S_SLTU   = 6'h0A;
  localparam logic [5:0] S_MIN    = 6'h0B;
  localparam logic [5:0] S_MAX    = 6'h0C;
  localparam logic [5:0] S_ADDS   = 6'h0D;
  localparam logic [5:0] S_SUBS   = 6'h0E;
  localparam logic [5:0] S_ADDH2S = 6'h0F;
  localparam logic [5:0] S_ADDPK  = 6'h10;
  localparam logic [5:0] S_MUL    = 6'h11;
  localparam logic [5:0] S_MULH   = 6'h12;
  localparam logic [5:0] S_MULHU  = 6'h13;
  localparam logic [5:0] S_ADDM   = 6'h14;
  localparam logic [5:0] S_ADDI   = 6'h18;
  localparam logic [5:0] S_ANDI   = 6'h19;
  localparam logic [5:0] S_ORI    = 6'h1A;
  localparam logic [5:0] S_XORI   = 6'h1B;
  localparam logic [5:0] S_SLLI   = 6'h1C;
  localparam logic [5:0] S_SRLI   = 6'h1D;
  localparam logic [5:0] S_SRAI   = 6'h1E;
  localparam logic [5:0] S_SLTI   = 6'h1F;
  localparam logic [5:0] S_MOVI   = 6'h20;
  localparam logic [5:0] S_MOVHI  = 6'h21;
  localparam logic [5:0] S_WFI    = 6'h22;
  localparam logic [5:0] S_J      = 6'h24;
  localparam logic [5:0] S_CALL   = 6'h25;
  localparam logic [5:0] S_JR     = 6'h26;
  localparam logic [5:0] S_CALLR  = 6'h27;
  localparam logic [5:0] S_BEQ    = 6'h28;
  localparam logic [5:0] S_BNE    = 6'h29;
  localparam logic [5:0] S_BLT    = 6'h2A;
  localparam logic [5:0] S_BGE    = 6'h2B;
  localparam logic [5:0] S_BLTU   = 6'h2C;
  localparam logic [5:0] S_BGEU   = 6'h2D;
  localparam logic [5:0] S_RETT   = 6'h2E;
  localparam logic [5:0] S_TRAP   = 6'h2F;
  localparam logic [5:0] S_LOOPI  = 6'h30;
  localparam logic [5:0] S_LOOPR  = 6'h31;
  localparam logic [5:0] S_CSRR   = 6'h32;
  localparam logic [5:0] S_CSRW   = 6'h33;
  localparam logic [5:0] S_PAND   = 6'h34;
  localparam logic [5:0] S_POR    = 6'h35;
  localparam logic [5:0] S_PXOR   = 6'h36;
  localparam logic [5:0] S_PANDN  = 6'h37;
  localparam logic [5:0] S_PMOV   = 6'h3E;
  localparam logic [5:0] S_PGET   = 6'h3F;
  localparam logic [5:0] S_BR_HINT = 6'h10;

  localparam logic [11:0] CSR_STICKY = 12'h000;
  localparam logic [11:0] CSR_CYCLE  = 12'h001;

  // Load-store opcodes and addressing modes
  localparam logic [5:0] LS_LB    = 6'h00;
  localparam logic [5:0] LS_LBU   = 6'h01;
  localparam logic [5:0] LS_LH    = 6'h02;
  localparam logic [5:0] LS_LHU   = 6'h03;
  localparam logic [5:0] LS_LW    = 6'h04;
  localparam logic [5:0] LS_LD    = 6'h05;
  localparam logic [5:0] LS_VLD   = 6'h06;
  localparam logic [5:0] LS_SB    = 6'h08;
  localparam logic [5:0] LS_SH    = 6'h09;
  localparam logic [5:0] LS_SW    = 6'h0A;
  localparam logic [5:0] LS_SD    = 6'h0B;
  localparam logic [5:0] LS_VST   = 6'h0C;
  localparam logic [5:0] LS_VLDQ  = 6'h10;
  localparam logic [5:0] LS_VSTQ  = 6'h11;
  localparam logic [5:0] LS_QSETB = 6'h12;
  localparam logic [5:0] LS_QSETP = 6'h13;
  localparam logic [5:0] LS_QSETH = 6'h14;
  localparam logic [5:0] LS_QGETB = 6'h15;
  localparam logic [5:0] LS_QGETP = 6'h16;
  localparam logic [5:0] LS_QGETH = 6'h17;

  // QPP engines of the load-store unit
  localparam int QPP_ENGINES = 2;
  localparam int QPP_W       = 13;
  localparam int QPP_ENGINE_BIT = 6;

  typedef enum logic [1:0] {
    AM_IMM  = 2'd0,
    AM_REG  = 2'd1,
    AM_CIRC = 2'd2,
    AM_BREV = 2'd3
  } amode_e;

  // Vector ALU opcodes, both vector slots
  localparam logic [5:0] V_ADD    = 6'h00;
  localparam logic [5:0] V_SUB    = 6'h01;
  localparam logic [5:0] V_ADDS   = 6'h02;
  localparam logic [5:0] V_SUBS   = 6'h03;
  localparam logic [5:0] V_MIN    = 6'h04;
  localparam logic [5:0] V_MAX    = 6'h05;
  localparam logic [5:0] V_ABS    = 6'h06;
  localparam logic [5:0] V_NEG    = 6'h07;
  localparam logic [5:0] V_AND    = 6'h08;
  localparam logic [5:0] V_OR     = 6'h09;
  localparam logic [5:0] V_XOR    = 6'h0A;
  localparam logic [5:0] V_SHL    = 6'h0B;
  localparam logic [5:0] V_SRA    = 6'h0C;
  localparam logic [5:0] V_SRL    = 6'h0D;
  localparam logic [5:0] V_SHLS   = 6'h0E;
  localparam logic [5:0] V_SEL    = 6'h0F;
  localparam logic [5:0] V_CMPEQ  = 6'h10;
  localparam logic [5:0] V_CMPLT  = 6'h11;
  localparam logic [5:0] V_CMPLE  = 6'h12;
  localparam logic [5:0] V_BCAST  = 6'h13;
  localparam logic [5:0] V_MOVI   = 6'h14;
  localparam logic [5:0] V_MOV    = 6'h15;
  localparam logic [5:0] V_RADD   = 6'h16;
  localparam logic [5:0] V_RMAX   = 6'h17;
  localparam logic [5:0] V_RMAXI  = 6'h18;

  // V0 multiply-accumulate, extrinsic and Viterbi ACS
  localparam logic [5:0] V0_MUL   = 6'h20;
  localparam logic [5:0] V0_MAC   = 6'h21;
  localparam logic [5:0] V0_MSU   = 6'h22;
  localparam logic [5:0] V0_CMUL  = 6'h23;
  localparam logic [5:0] V0_CMAC  = 6'h24;
  localparam logic [5:0] V0_CMULJ = 6'h25;
  localparam logic [5:0] V0_CMACJ = 6'h26;
  localparam logic [5:0] V0_RND   = 6'h27;
  localparam logic [5:0] V0_MULR  = 6'h28;
  localparam logic [5:0] V0_CMULR = 6'h29;
  localparam logic [5:0] V0_EXT   = 6'h30;
  localparam logic [5:0] V0_VACS  = 6'h31;
  localparam logic [5:0] V0_FFT4  = 6'h32;
  localparam logic [5:0] V0_EXTR  = 6'h19;

  // V1 permutes, soft bits and ACS
  localparam logic [5:0] V1_ILV   = 6'h20;
  localparam logic [5:0] V1_DILV  = 6'h21;
  localparam logic [5:0] V1_CILV  = 6'h22;
  localparam logic [5:0] V1_CDILV = 6'h23;
  localparam logic [5:0] V1_ROT   = 6'h24;
  localparam logic [5:0] V1_SPLAT = 6'h25;
  localparam logic [5:0] V1_EXTR  = 6'h26;
  localparam logic [5:0] V1_INS   = 6'h27;
  localparam logic [5:0] V1_PERM  = 6'h28;
  localparam logic [5:0] V1_REV   = 6'h29;
  localparam logic [5:0] V1_PACK8 = 6'h30;
  localparam logic [5:0] V1_PACK6 = 6'h31;
  localparam logic [5:0] V1_PACK4 = 6'h32;
  localparam logic [5:0] V1_UNPK8 = 6'h33;
  localparam logic [5:0] V1_UNPK6 = 6'h34;
  localparam logic [5:0] V1_UNPK4 = 6'h35;
  localparam logic [5:0] V1_ACSF  = 6'h38;
  localparam logic [5:0] V1_ACSB  = 6'h39;

  // Sticky flag bits
  localparam int STICKY_W      = 5;
  localparam int STK_SCALAR    = 0;
  localparam int STK_MAC       = 1;
  localparam int STK_VALU      = 2;
  localparam int STK_PACK      = 3;
  localparam int STK_TURBO     = 4;

  // Trap causes
  typedef enum logic [4:0] {
    CAUSE_NONE         = 5'd0,
    CAUSE_ILLEGAL      = 5'd1,
    CAUSE_PRIVILEGED   = 5'd2,
    CAUSE_FETCH_FAULT  = 5'd3,
    CAUSE_MISALIGNED   = 5'd4,
    CAUSE_LOAD_FAULT   = 5'd5,
    CAUSE_STORE_FAULT  = 5'd6,
    CAUSE_MMIO_FAULT   = 5'd7,
    CAUSE_TRAP         = 5'd8,
    CAUSE_MPU_CONFLICT = 5'd9,
    CAUSE_NEST_FAULT   = 5'd10,
    CAUSE_QPP_FAULT    = 5'd11,
    CAUSE_DATA_ERROR   = 5'd12,
    CAUSE_FETCH_ERROR  = 5'd13
  } cause_e;

  // --------------------------------------------------------------------------
  // Fetch to decode
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [ADDR_W-1:0]             pc;
    logic [ADDR_W-1:0]             next_pc;
    logic [2:0]                    nsyl;
    logic [MAX_SYL-1:0][SYL_W-1:0] syl;
    logic [LANES-1:0]              tail_mask;
    logic                          fetch_fault;
    logic                          fetch_error;
    logic                          no_stop;
  } fbundle_t;

  // --------------------------------------------------------------------------
  // Commit stage and architectural loop state
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic                          valid;
    logic [ADDR_W-1:0]             pc;
    logic [ADDR_W-1:0]             fallthrough;
    logic                          redirect;
    logic                          setup;
    logic                          setup_loop;
    logic                          setup_elem;
    logic [ADDR_W-1:0]             setup_end;
    logic [31:0]                   setup_count;
  } loop_commit_t;

  typedef struct packed {
    logic [ADDR_W-1:0]             next_pc;
    logic [LANES-1:0]              tail_mask;
  } loop_eval_t;

  typedef struct packed {
    logic                          valid;
    logic                          loop;
    logic [31:0]                   count;
  } loop_count_t;

  // Uncorrectable DTCM half of a core access, with the STATUS.IE under which
  // its bundle committed
  typedef struct packed {
    logic                          valid;
    logic                          ie;
    logic [ADDR_W-1:0]             tval;
  } data_error_t;

  typedef struct packed {
    logic                          trap;
    logic                          fault;
    logic                          stop;
    logic                          intr;
    cause_e                        cause;
    logic [IRQ_SRC_W-1:0]          irq_source;
    logic [ADDR_W-1:0]             epc;
    logic [ADDR_W-1:0]             tval;
    logic                          rett;
  } trap_req_t;

  typedef struct packed {
    logic                          priv;
    logic [DOMAIN_W-1:0]           domain;
    logic                          ie;
    logic [ADDR_W-1:0]             tvec;
    logic [ADDR_W-1:0]             epc;
    logic                          stopped;
    logic                          irq_valid;
    logic [IRQ_SRC_W-1:0]          irq_source;
    logic                          nest_empty;
    logic                          cause_int;
  } trap_sts_t;

  // --------------------------------------------------------------------------
  // Issue to the slots in EX1 and their EX2 results
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic                          valid;
    logic [OPND_W-1:0]             op;
    logic [ADDR_W-1:0]             pc;
    logic [ADDR_W-1:0]             fallthrough;
    logic [31:0]                   rs1;
    logic [31:0]                   rs2;
    logic [LANES-1:0]              pa;
    logic [LANES-1:0]              pb;
    logic [31:0]                   csr;
  } s_issue_t;

  typedef struct packed {
    logic [31:0]                   data;
    logic [LANES-1:0]              pdata;
    logic                          taken;
    logic [ADDR_W-1:0]             target;
    logic                          sat;
  } s_result_t;

  typedef struct packed {
    logic                          valid;
    logic [OPND_W-1:0]             op;
    logic [VLEN-1:0]               va;
    logic [VLEN-1:0]               vb;
    logic [VLEN-1:0]               vd;
    logic [VLEN-1:0]               vd1;
    logic [31:0]                   rs;
    logic [LANES-1:0]              mask;
    logic [LANES-1:0]              tail;
  } v_issue_t;

  typedef struct packed {
    logic [VLEN-1:0]               vd;
    logic [VLEN-1:0]               vd1;
    logic [31:0]                   rd;
    logic [LANES-1:0]              pd;
    logic [STICKY_W-1:0]           sat;
  } v_result_t;

  typedef struct packed {
    logic                          valid;
    logic [OPND_W-1:0]             op;
    logic [31:0]                   base;
    logic [31:0]                   desc;
    logic [31:0]                   inc;
    logic [63:0]                   sdata;
    logic [VLEN-1:0]               vdata;
    logic [LANES-1:0]              mask;
  } ls_issue_t;

  typedef struct packed {
    logic [31:0]                   ptr;
    logic                          fault;
    cause_e                        cause;
    logic [ADDR_W-1:0]             tval;
  } ls_ex2_t;

  typedef struct packed {
    logic                          valid;
    logic                          vec;
    logic                          pair;
    logic [4:0]                    rd;
  } ld_tag_t;

  typedef struct packed {
    logic                          valid;
    logic                          vec;
    logic                          pair;
    logic [4:0]                    rd;
    logic [VLEN-1:0]               data;
  } ls_wb_t;

  localparam int LD_TAGS = 3;
  // Load tag entries of each load-store slot: the request in EX3, the bundle
  // in the skid register behind it, and the write-back of EX4
  localparam int LD_TAG_EX3 = 0;
  localparam int LD_TAG_SKID = 1;
  localparam int LD_TAG_EX4 = 2;

  // --------------------------------------------------------------------------
  // Commit trace for the testbench's monitor
  // --------------------------------------------------------------------------
  localparam int TRACE_SW = 9;
  localparam int TRACE_VW = 6;
  localparam int TRACE_PW = 3;

  typedef struct packed {
    logic                          we;
    logic [4:0]                    addr;
    logic [31:0]                   data;
  } trace_sw_t;

  typedef struct packed {
    logic                          we;
    logic [4:0]                    addr;
    logic [VLEN-1:0]               data;
  } trace_vw_t;

  typedef struct packed {
    logic                          we;
    logic [2:0]                    addr;
    logic [LANES-1:0]              data;
  } trace_pw_t;

  typedef struct packed {
    logic                          commit;
    logic                          trap;
    logic                          intr;
    logic [IRQ_SRC_W-1:0]          irq_source;
    cause_e                        cause;
    logic [ADDR_W-1:0]             pc;
    logic [ADDR_W-1:0]             next_pc;
    logic                          sticky_we;
    logic [STICKY_W-1:0]           sticky;
    trace_sw_t [TRACE_SW-1:0]      sw;
    trace_vw_t [TRACE_VW-1:0]      vw;
    trace_pw_t [TRACE_PW-1:0]      pw;
  } trace_t;

endpackage
