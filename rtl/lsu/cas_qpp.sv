// ============================================================================
// cas_qpp.sv : QPP address engines, working and committed copies
// ============================================================================
module cas_qpp
  import cas_pkg::*;
  import cas_lsu_pkg::*;
#(
    parameter int ROW_W = DTCM_ROW_W_M
) (
    input  logic                                 clk,
    input  logic                                 rst,
    input  ls_issue_t [       1:0]               issue,
    input  logic                                 ex1_adv,
    input  logic                                 ex2_commit,
    input  logic                                 flush,
    output logic      [       1:0][  ADDR_W-1:0] window_first,
    output logic      [       1:0][WINDOW_W-1:0] window_last,
    input  logic      [       1:0][  ADDR_W-1:0] ex2_first,
    input  logic      [       1:0][WINDOW_W-1:0] ex2_last,
    input  logic      [       1:0][    VLEN-1:0] ex2_vdata,
    output logic                                 lane_fault,
    output logic      [ADDR_W-1:0]               lane_tval,
    output logic      [ LANES-1:0][  BANK_W-1:0] lane_bank,
    output logic      [ LANES-1:0][   ROW_W-1:0] lane_row,
    output logic      [       1:0][    VLEN-1:0] readback,
    input  logic                                 dbg_we,
    input  logic      [       4:0]               dbg_idx,
    input  logic      [      31:0]               dbg_wdata,
    output logic      [      31:0]               dbg_rdata
);

  localparam int SLOTS = 2;
  localparam int LOW_W = 16;
  localparam int LANE_ADDR_LSB = OFFSET_W;
  localparam int RESIDUE_W = 3;

  // ==========================================================================
  // Engine state
  // ==========================================================================
  qpp_state_t [QPP_ENGINES-1:0] working_q;
  qpp_state_t [QPP_ENGINES-1:0] working_d;
  qpp_state_t [QPP_ENGINES-1:0] committed_q;
  qpp_state_t [QPP_ENGINES-1:0] committed_d;

  // ==========================================================================
  // EX1
  // ==========================================================================
  logic       [      SLOTS-1:0] ex1_qpp;
  qpp_op_e    [      SLOTS-1:0] ex1_op;
  logic       [      SLOTS-1:0] ex1_engine;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      ex1_qpp[slot]    = issue[slot].valid && is_qpp(issue[slot].op[OPC_LSB+:6]);
      ex1_op[slot]     = qpp_op(issue[slot].op[OPC_LSB+:6]);
      ex1_engine[slot] = issue[slot].op[QPP_ENGINE_BIT];
    end
  end

  // --------------------------------------------------------------------------
  // Window of each slot
  // --------------------------------------------------------------------------
  // A QSETB gives the window it sets, every other syllable the working one.
  // The LSU registers it as the EX2 range of the slot.
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (ex1_op[slot] == QOP_SETB) begin
        window_first[slot] = issue[slot].base;
        window_last[slot]  = window_end(issue[slot].base, issue[slot].desc[QPP_W-1:0]);
      end else begin
        window_first[slot] = working_q[ex1_engine[slot]].base;
        window_last[slot]  = working_q[ex1_engine[slot]].last;
      end
    end
  end

  // --------------------------------------------------------------------------
  // The one access of the bundle
  // --------------------------------------------------------------------------
  logic                         access_slot;
  logic                         access_engine;
  logic [ADDR_W-1:0]            access_base;
  logic [ QPP_W-1:0]            access_k;
  logic [ QPP_W-1:0]            access_e;
  logic [ LANES-1:0][QPP_W-1:0] access_p;
  logic [ LANES-1:0][QPP_W-1:0] access_h;
  logic [ LANES-1:0]            access_mask;
  logic [ LANES-1:0][QPP_W-1:0] next_p;
  logic [ LANES-1:0][QPP_W-1:0] next_h;

  // The bundle rules allow one VLDQ or VSTQ, so slot 1 is taken only when it holds one
  assign access_slot   = ex1_qpp[1] && (ex1_op[1] == QOP_VLDQ || ex1_op[1] == QOP_VSTQ);
  assign access_engine = ex1_engine[access_slot];
  assign access_base   = working_q[access_engine].base;
  assign access_k      = working_q[access_engine].k;
  assign access_e      = working_q[access_engine].e;
  assign access_p      = working_q[access_engine].p;
  assign access_h      = working_q[access_engine].h;
  assign access_mask   = issue[access_slot].mask;

  // Lane advance, P first with the old H
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      next_p[lane] = lane_step(access_p[lane], access_h[lane], access_k);
      next_h[lane] = lane_step(access_h[lane], access_e, access_k);
    end
  end

  // --------------------------------------------------------------------------
  // Lane addresses
  // --------------------------------------------------------------------------
  // 8 P[j] is at most 16 bits, so each lane adds only the low half of BASE
  // and picks the high half or its increment, which all lanes share.
  logic [ADDR_W-LOW_W-1:0]             base_high;
  logic [ADDR_W-LOW_W-1:0]             base_high_next;
  logic [       LANES-1:0][ADDR_W-1:0] lane_addr;

  assign base_high      = access_base[ADDR_W-1:LOW_W];
  assign base_high_next = base_high + 1'b1;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [LOW_W:0] low_sum;
      low_sum         = {1'b0, access_base[LOW_W-1:0]} + (LOW_W + 1)'({access_p[lane], 3'b000});
      lane_addr[lane] = {low_sum[LOW_W] ? base_high_next : base_high, low_sum[LOW_W-1:0]};
    end
  end

  // --------------------------------------------------------------------------
  // Lane checks, enabled lanes only
  // --------------------------------------------------------------------------
  logic [ LANES-1:0] lane_bad;
  logic              any_bad;
  logic [ADDR_W-1:0] bad_addr;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_bad[lane] = access_mask[lane] && access_p[lane] >= access_k;
      for (int lower = 0; lower < lane; lower++) begin
        if (access_mask[lane] && access_mask[lower] &&
            access_p[lane][RESIDUE_W-1:0] == access_p[lower][RESIDUE_W-1:0]) begin
          lane_bad[lane] = 1'b1;
        end
      end
    end

    any_bad  = |lane_bad;
    bad_addr = '0;
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (lane_bad[lane]) begin
        bad_addr = lane_addr[lane];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Working copies, updated as the bundle leaves EX1
  // --------------------------------------------------------------------------
  // A flush reloads from the committed copies' next value, which holds what
  // the bundle committing on the same edge writes. A debug write takes the
  // same path, since the pipeline is empty while the core is halted.
  always_comb begin
    working_d = working_q;
    if (flush || dbg_we) begin
      working_d = committed_d;
    end else if (ex1_adv) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (ex1_qpp[slot]) begin
          case (ex1_op[slot])
            QOP_VLDQ, QOP_VSTQ: begin
              working_d[ex1_engine[slot]].p = next_p;
              working_d[ex1_engine[slot]].h = next_h;
            end
            QOP_SETB: begin
              working_d[ex1_engine[slot]].base = issue[slot].base;
              working_d[ex1_engine[slot]].last = window_last[slot];
              working_d[ex1_engine[slot]].k    = issue[slot].desc[QPP_W-1:0];
              working_d[ex1_engine[slot]].e    = issue[slot].desc[QPP_HIGH_LSB+:QPP_W];
            end
            QOP_SETP: working_d[ex1_engine[slot]].p = vector_lanes(issue[slot].vdata);
            QOP_SETH: working_d[ex1_engine[slot]].h = vector_lanes(issue[slot].vdata);
            default:  ;
          endcase
        end
      end
    end
  end

  // ==========================================================================
  // EX2
  // ==========================================================================
  logic    [ SLOTS-1:0]             ex2_qpp;
  qpp_op_e [ SLOTS-1:0]             ex2_op;
  logic    [ SLOTS-1:0]             ex2_engine;
  logic    [ SLOTS-1:0][ QPP_W-1:0] ex2_k;
  logic    [ SLOTS-1:0][ QPP_W-1:0] ex2_e;
  logic    [ LANES-1:0][ QPP_W-1:0] ex2_next_p;
  logic    [ LANES-1:0][ QPP_W-1:0] ex2_next_h;
  logic                             ex2_bad;
  logic    [ADDR_W-1:0]             ex2_bad_addr;
  logic    [ LANES-1:0][BANK_W-1:0] ex2_bank;
  logic    [ LANES-1:0][ ROW_W-1:0] ex2_row;

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      ex2_qpp <= '0;
    end else if (ex1_adv) begin
      ex2_qpp <= ex1_qpp;
    end else if (ex2_commit) begin
      ex2_qpp <= '0;
    end
  end

  // The operands and lane state load only for a QPP syllable, to save power.
  // Nothing reads them unless ex2_qpp marks the slot.
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (ex1_adv && ex1_qpp[slot]) begin
        ex2_op[slot]     <= ex1_op[slot];
        ex2_engine[slot] <= ex1_engine[slot];
        ex2_k[slot]      <= issue[slot].desc[QPP_W-1:0];
        ex2_e[slot]      <= issue[slot].desc[QPP_HIGH_LSB+:QPP_W];
      end
    end
    if (ex1_adv && |ex1_qpp) begin
      ex2_next_p   <= next_p;
      ex2_next_h   <= next_h;
      ex2_bad      <= any_bad;
      ex2_bad_addr <= bad_addr;
      for (int lane = 0; lane < LANES; lane++) begin
        ex2_bank[lane] <= lane_addr[lane][LANE_ADDR_LSB+:BANK_W];
        ex2_row[lane]  <= lane_addr[lane][LANE_ADDR_LSB+BANK_W+:ROW_W];
      end
    end
  end

  assign lane_fault = ex2_bad;
  assign lane_tval  = ex2_bad_addr;
  assign lane_bank  = ex2_bank;
  assign lane_row   = ex2_row;

  // --------------------------------------------------------------------------
  // Readbacks
  // --------------------------------------------------------------------------
  // Every older bundle has committed when a readback is in EX2, and no other
  // syllable of its bundle names its engine, so the committed copy is exact.
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      qpp_state_t state;
      state = committed_q[ex2_engine[slot]];
      case (ex2_op[slot])
        QOP_GETB: readback[slot] = VLEN'({qpp_word(state, QWORD_KE), state.base});
        QOP_GETP: readback[slot] = lanes_vector(state.p);
        QOP_GETH: readback[slot] = lanes_vector(state.h);
        default:  readback[slot] = '0;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Committed copies, updated at commit
  // --------------------------------------------------------------------------
  // A committing bundle has no fault in any slot, so an access that reaches
  // this point always advances its engine.
  always_comb begin
    committed_d = committed_q;
    if (dbg_we) begin
      // One window adder for each engine keeps the engine select off the sum
      for (int engine = 0; engine < QPP_ENGINES; engine++) begin
        if (dbg_idx[4] == 1'(engine)) begin
          committed_d[engine] = qpp_write(committed_q[engine], dbg_idx[3:0], dbg_wdata);
        end
      end
    end else if (ex2_commit) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (ex2_qpp[slot]) begin
          case (ex2_op[slot])
            QOP_VLDQ, QOP_VSTQ: begin
              committed_d[ex2_engine[slot]].p = ex2_next_p;
              committed_d[ex2_engine[slot]].h = ex2_next_h;
            end
            QOP_SETB: begin
              committed_d[ex2_engine[slot]].base = ex2_first[slot];
              committed_d[ex2_engine[slot]].last = ex2_last[slot];
              committed_d[ex2_engine[slot]].k    = ex2_k[slot];
              committed_d[ex2_engine[slot]].e    = ex2_e[slot];
            end
            QOP_SETP: committed_d[ex2_engine[slot]].p = vector_lanes(ex2_vdata[slot]);
            QOP_SETH: committed_d[ex2_engine[slot]].h = vector_lanes(ex2_vdata[slot]);
            default:  ;
          endcase
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      working_q   <= '0;
      committed_q <= '0;
    end else begin
      working_q   <= working_d;
      committed_q <= committed_d;
    end
  end

  // ==========================================================================
  // Debug read
  // ==========================================================================
  assign dbg_rdata = qpp_word(committed_q[dbg_idx[4]], dbg_idx[3:0]);

endmodule
