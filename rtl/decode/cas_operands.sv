// ============================================================================
// cas_operands.sv : steering, register files, operand read and bypass
// ============================================================================
module cas_operands
  import cas_pkg::*;
  import cas_decode_pkg::*;
#(
    parameter bit BUILD_M = 1'b1
) (
    input  logic                                                    clk,
    input  logic                                                    rst,
    input  logic                                                    fb_valid,
    input  fbundle_t                                                fb,
    input  logic                                                    priv,
    input  logic     [DBG_BREAKPOINTS-1:0]                          bp_en,
    input  logic     [DBG_BREAKPOINTS-1:0][  ADDR_W-1:0]            bp_addr,
    input  logic                                                    de_issue,
    input  bundle_t                                                 ex1,
    // Only the register writes of EX2 are read, for the count
    /* verilator lint_off UNUSEDSIGNAL */
    input  bundle_t                                                 ex2,
    /* verilator lint_on UNUSEDSIGNAL */
    input  sw_port_t [                2:0]                          s_ex2,
    input  pw_port_t                                                p_ex2,
    input  ld_tag_t  [                1:0][ LD_TAGS-1:0]            ld_tags,
    input  logic     [                4:0]                          count_reg,
    input  logic     [                4:0]                          dbg_idx,
    input  logic                                                    dbg_access,
    input  sw_port_t [       SW_PORTS-1:0]                          s_write,
    input  vw_port_t [       VW_PORTS-1:0]                          v_write,
    input  pw_port_t [       PW_PORTS-1:0]                          p_write,
    output bundle_t                                                 de,
    output logic     [          SLOTS-1:0][SR_PORTS-1:0][ XLEN-1:0] s_opnd,
    output logic     [          SLOTS-1:0][VR_PORTS-1:0][ VLEN-1:0] v_opnd,
    output logic     [          SLOTS-1:0][PR_PORTS-1:0][LANES-1:0] p_opnd,
    output logic     [                1:0][    VLEN-1:0]            v0_kept,
    output logic     [               31:0]                          count_value,
    output logic                                                    count_final,
    output logic     [           XLEN-1:0]                          dbg_s_rdata,
    output logic     [           VLEN-1:0]                          dbg_v_rdata,
    output logic     [          LANES-1:0]                          dbg_p_rdata
);

  // ==========================================================================
  // Steering and decode
  // ==========================================================================
  bundle_t de_decoded;

  cas_steer #(
      .BUILD_M(BUILD_M)
  ) u_steer (
      .fb     (fb),
      .priv   (priv),
      .bp_en  (bp_en),
      .bp_addr(bp_addr),
      .bundle (de_decoded)
  );

  // An element-wise vector op reads vd only to keep the lanes its mask leaves off. Commit takes
  // those lanes from the write made as the op entered EX2, so vd waits only for loads and a
  // masked tail right after a writer of the same vector register does not stall.
  // A vector load drops its read of vt in the load-store decoder when it keeps no lane.
  always_comb begin
    de       = de_decoded;
    de.valid = fb_valid;
    for (int s = 0; s < SLOTS; s++) begin
      if (de_decoded.slot[s].vd_merge) de.slot[s].vr_en[2] = 1'b0;
    end
  end

  // ==========================================================================
  // Register files
  // ==========================================================================
  localparam int SRF_READS = 12;
  localparam int VRF_READS = 11;
  localparam int PRF_READS = 7;
  localparam int SRF_DBG = 10;
  localparam int SRF_COUNT = 11;
  localparam int VRF_DBG = 7;
  localparam int VRF_KEEP = 9;
  localparam int VRF_KEEP_HI = 10;
  localparam int PRF_DBG = 6;

  logic [SRF_READS-1:0][      4:0] srf_raddr;
  logic [SRF_READS-1:0][ XLEN-1:0] srf_rdata;
  logic [VRF_READS-1:0][      4:0] vrf_raddr;
  logic [VRF_READS-1:0][ VLEN-1:0] vrf_rdata;
  logic [PRF_READS-1:0][      2:0] prf_raddr;
  logic [PRF_READS-1:0][LANES-1:0] prf_rdata;

  logic [ SW_PORTS-1:0]            srf_we;
  logic [ SW_PORTS-1:0][      4:0] srf_waddr;
  logic [ SW_PORTS-1:0][ XLEN-1:0] srf_wdata;
  logic [ VW_PORTS-1:0]            vrf_we;
  logic [ VW_PORTS-1:0][      4:0] vrf_waddr;
  logic [ VW_PORTS-1:0][ VLEN-1:0] vrf_wdata;
  logic [ PW_PORTS-1:0]            prf_we;
  logic [ PW_PORTS-1:0][      2:0] prf_waddr;
  logic [ PW_PORTS-1:0][LANES-1:0] prf_wdata;

  always_comb begin
    for (int w = 0; w < SW_PORTS; w++) begin
      srf_we[w]    = s_write[w].we;
      srf_waddr[w] = s_write[w].addr;
      srf_wdata[w] = s_write[w].data;
    end
    for (int w = 0; w < VW_PORTS; w++) begin
      vrf_we[w]    = v_write[w].we;
      vrf_waddr[w] = v_write[w].addr;
      vrf_wdata[w] = v_write[w].data;
    end
    for (int w = 0; w < PW_PORTS; w++) begin
      prf_we[w]    = p_write[w].we;
      prf_waddr[w] = p_write[w].addr;
      prf_wdata[w] = p_write[w].data;
    end
  end

  cas_regfile #(
      .DEPTH (NUM_SREGS),
      .WIDTH (XLEN),
      .READS (SRF_READS),
      .WRITES(SW_PORTS)
  ) u_srf (
      .clk  (clk),
      .rst  (rst),
      .raddr(srf_raddr),
      .rdata(srf_rdata),
      .we   (srf_we),
      .waddr(srf_waddr),
      .wdata(srf_wdata)
  );

  cas_regfile #(
      .DEPTH (NUM_VREGS),
      .WIDTH (VLEN),
      .READS (VRF_READS),
      .WRITES(VW_PORTS)
  ) u_vrf (
      .clk  (clk),
      .rst  (rst),
      .raddr(vrf_raddr),
      .rdata(vrf_rdata),
      .we   (vrf_we),
      .waddr(vrf_waddr),
      .wdata(vrf_wdata)
  );

  cas_regfile #(
      .DEPTH     (NUM_PREGS),
      .WIDTH     (LANES),
      .READS     (PRF_READS),
      .WRITES    (PW_PORTS),
      .FIXED_ONES(1'b1)
  ) u_prf (
      .clk  (clk),
      .rst  (rst),
      .raddr(prf_raddr),
      .rdata(prf_rdata),
      .we   (prf_we),
      .waddr(prf_waddr),
      .wdata(prf_wdata)
  );

  // ==========================================================================
  // Read ports by slot
  // ==========================================================================
  // One table per register file gives the slot port behind each read. The address and data
  // steering and the masks of wired ports are all derived from it.
  typedef struct packed {
    int slot;
    int port;
  } read_map_t;

  localparam int SRF_SLOT_READS = 10;
  localparam int VRF_SLOT_READS = 9;
  localparam int PRF_SLOT_READS = 6;

  // The tables share one length so that one function reads them all. Entries past a table's own
  // count name no slot.
  localparam int MAP_LEN = SRF_SLOT_READS;
  localparam int MAP_PORTS = VR_PORTS;
  localparam read_map_t NO_READ = '{SLOTS, 0};

  typedef read_map_t read_table_t[MAP_LEN];

  localparam read_table_t SRF_MAP = '{
      '{SLOT_S, 0},
      '{SLOT_S, 1},
      '{SLOT_LS0, 0},
      '{SLOT_LS0, 1},
      '{SLOT_LS0, 2},
      '{SLOT_LS1, 0},
      '{SLOT_LS1, 1},
      '{SLOT_LS1, 2},
      '{SLOT_V0, 0},
      '{SLOT_V1, 0}
  };

  // Read VRF_DBG is the LS0 port while the core runs
  localparam read_table_t VRF_MAP = '{
      '{SLOT_V0, 0},
      '{SLOT_V0, 1},
      '{SLOT_V0, 2},
      '{SLOT_V0, 3},
      '{SLOT_V1, 0},
      '{SLOT_V1, 1},
      '{SLOT_V1, 2},
      '{SLOT_LS0, 0},
      '{SLOT_LS1, 0},
      NO_READ
  };

  // The debug port borrows a read that DE leaves free while the core is halted
  if (VRF_MAP[VRF_DBG].slot != SLOT_LS0 || VRF_MAP[VRF_DBG].port != 0) begin : g_dbg_read_check
    $fatal(1, "VRF_DBG must name the LS0 read of VRF_MAP");
  end

  localparam read_table_t PRF_MAP = '{
      '{SLOT_S, 0},
      '{SLOT_S, 1},
      '{SLOT_LS0, 0},
      '{SLOT_LS1, 0},
      '{SLOT_V0, 0},
      '{SLOT_V1, 0},
      NO_READ,
      NO_READ,
      NO_READ,
      NO_READ
  };

  // Bit slot * ports + port, which is element [slot][port] of a packed slot-by-port array
  function automatic logic [SLOTS*MAP_PORTS-1:0] wired_mask(input read_table_t map,
                                                            input int ports);
    wired_mask = '0;
    for (int r = 0; r < MAP_LEN; r++) begin
      if (map[r].slot < SLOTS) wired_mask[map[r].slot*ports+map[r].port] = 1'b1;
    end
  endfunction

  localparam logic [SLOTS-1:0][SR_PORTS-1:0] S_WIRED = (SLOTS * SR_PORTS)'(wired_mask(
      SRF_MAP, SR_PORTS
  ));
  localparam logic [SLOTS-1:0][VR_PORTS-1:0] V_WIRED = (SLOTS * VR_PORTS)'(wired_mask(
      VRF_MAP, VR_PORTS
  ));
  localparam logic [SLOTS-1:0][PR_PORTS-1:0] P_WIRED = (SLOTS * PR_PORTS)'(wired_mask(
      PRF_MAP, PR_PORTS
  ));

  logic [SLOTS-1:0][SR_PORTS-1:0][ XLEN-1:0] de_s_data;
  logic [SLOTS-1:0][VR_PORTS-1:0][ VLEN-1:0] de_v_data;
  logic [SLOTS-1:0][PR_PORTS-1:0][LANES-1:0] de_p_data;

  always_comb begin
    de_s_data = '0;
    for (int r = 0; r < SRF_SLOT_READS; r++) begin
      srf_raddr[r] = de.slot[SRF_MAP[r].slot].sr_addr[SRF_MAP[r].port];
      de_s_data[SRF_MAP[r].slot][SRF_MAP[r].port] = srf_rdata[r];
    end
    srf_raddr[SRF_DBG] = dbg_idx;
    srf_raddr[SRF_COUNT] = count_reg;

    de_v_data = '0;
    for (int r = 0; r < VRF_SLOT_READS; r++) begin
      vrf_raddr[r] = de.slot[VRF_MAP[r].slot].vr_addr[VRF_MAP[r].port];
      de_v_data[VRF_MAP[r].slot][VRF_MAP[r].port] = vrf_rdata[r];
    end
    // The debug port borrows the LS0 read while the core is halted
    if (dbg_access) vrf_raddr[VRF_DBG] = dbg_idx;
    vrf_raddr[VRF_KEEP] = ex1.slot[SLOT_V0].vw_addr;
    vrf_raddr[VRF_KEEP_HI] = ex1.slot[SLOT_V0].vw_addr | 5'd1;

    de_p_data = '0;
    for (int r = 0; r < PRF_SLOT_READS; r++) begin
      prf_raddr[r] = de.slot[PRF_MAP[r].slot].pr_addr[PRF_MAP[r].port];
      de_p_data[PRF_MAP[r].slot][PRF_MAP[r].port] = prf_rdata[r];
    end
    prf_raddr[PRF_DBG] = dbg_idx[2:0];
  end

  // ==========================================================================
  // EX1 operands and bypass
  // ==========================================================================
  logic     [   SLOTS-1:0][SR_PORTS-1:0][ XLEN-1:0] s_held_q;
  logic     [   SLOTS-1:0][VR_PORTS-1:0][ VLEN-1:0] v_held_q;
  logic     [   SLOTS-1:0][PR_PORTS-1:0][LANES-1:0] p_held_q;
  sw_port_t [SW_PORTS-1:0]                          s_last_q;
  vw_port_t [VW_PORTS-1:0]                          v_last_q;
  pw_port_t [PW_PORTS-1:0]                          p_last_q;

  // Operands load from the register files and refresh from the bypass while held. A port
  // without a read stays zero, because the bypass would otherwise keep its register alive.
  logic     [   SLOTS-1:0][SR_PORTS-1:0][ XLEN-1:0] s_refresh;
  logic     [   SLOTS-1:0][VR_PORTS-1:0][ VLEN-1:0] v_refresh;
  logic     [   SLOTS-1:0][PR_PORTS-1:0][LANES-1:0] p_refresh;

  always_comb begin
    s_refresh = '0;
    v_refresh = '0;
    p_refresh = '0;
    for (int s = 0; s < SLOTS; s++) begin
      for (int p = 0; p < SR_PORTS; p++) begin
        if (S_WIRED[s][p]) s_refresh[s][p] = s_opnd[s][p];
      end
      for (int p = 0; p < VR_PORTS; p++) begin
        if (V_WIRED[s][p]) v_refresh[s][p] = v_opnd[s][p];
      end
      for (int p = 0; p < PR_PORTS; p++) begin
        if (P_WIRED[s][p]) p_refresh[s][p] = p_opnd[s][p];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (de_issue) begin
      s_held_q <= de_s_data;
      v_held_q <= de_v_data;
      p_held_q <= de_p_data;
    end else begin
      s_held_q <= s_refresh;
      v_held_q <= v_refresh;
      p_held_q <= p_refresh;
    end
  end

  // What was written at the last edge, for the bypass
  always_ff @(posedge clk) begin
    if (rst) begin
      s_last_q <= '0;
      v_last_q <= '0;
      p_last_q <= '0;
    end else begin
      s_last_q <= s_write;
      v_last_q <= v_write;
      p_last_q <= p_write;
    end
  end

  cas_bypass u_bypass (
      .ex1   (ex1),
      .s_held(s_held_q),
      .v_held(v_held_q),
      .p_held(p_held_q),
      .s_ex2 (s_ex2),
      .p_ex2 (p_ex2),
      .s_last(s_last_q),
      .v_last(v_last_q),
      .p_last(p_last_q),
      .s_opnd(s_opnd),
      .v_opnd(v_opnd),
      .p_opnd(p_opnd)
  );

  // ==========================================================================
  // Destination pair of a VFFT4 in EX1
  // ==========================================================================
  // VFFT4 needs every V0 port for its sources, so the lanes it keeps are read here. The read is
  // taken in EX1 straight from the register file, which already holds every write made before
  // the op leaves EX1, so it needs no bypass and no interlock. The pipe merges the write made at
  // the edge the op leaves EX1.
  assign v0_kept[0] = vrf_rdata[VRF_KEEP];
  assign v0_kept[1] = vrf_rdata[VRF_KEEP_HI];

  // ==========================================================================
  // Register count read by fetch
  // ==========================================================================
  // AL reads the count of a LOOPR as it emits the setup. The register file holds the final value
  // when no bundle in DE, EX1 or EX2 and no load in flight writes that register.
  logic [NUM_SREGS-1:0] count_busy;

  always_comb begin
    count_busy = '0;
    for (int s = 0; s < SLOTS; s++) begin
      count_busy |= reg_bit(de.valid && de.slot[s].sw_en, de.slot[s].sw_addr);
      count_busy |= reg_pair(
          de.valid && de.slot[s].ld_en && !de.slot[s].ld_vec, de.slot[s].ld_pair, de.slot[s].ld_addr
      );
      count_busy |= reg_bit(ex1.valid && ex1.slot[s].sw_en, ex1.slot[s].sw_addr);
      count_busy |= reg_pair(
          ex1.valid && ex1.slot[s].ld_en && !ex1.slot[s].ld_vec,
          ex1.slot[s].ld_pair,
          ex1.slot[s].ld_addr
      );
      count_busy |= reg_bit(ex2.valid && ex2.slot[s].sw_en, ex2.slot[s].sw_addr);
      count_busy |= reg_pair(
          ex2.valid && ex2.slot[s].ld_en && !ex2.slot[s].ld_vec,
          ex2.slot[s].ld_pair,
          ex2.slot[s].ld_addr
      );
    end
    for (int l = 0; l < 2; l++) begin
      for (int t = 0; t < LD_TAGS; t++) begin
        count_busy |= reg_pair(ld_tags[l][t].valid && !ld_tags[l][t].vec, ld_tags[l][t].pair,
                               ld_tags[l][t].rd);
      end
    end
  end

  assign count_final = !count_busy[count_reg];
  assign count_value = srf_rdata[SRF_COUNT];

  // ==========================================================================
  // Debug reads
  // ==========================================================================
  assign dbg_s_rdata = srf_rdata[SRF_DBG];
  assign dbg_v_rdata = vrf_rdata[VRF_DBG];
  assign dbg_p_rdata = prf_rdata[PRF_DBG];

endmodule
