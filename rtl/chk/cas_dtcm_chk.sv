// ============================================================================
// cas_dtcm_chk.sv : DTCM arbiter and bank assertions
// ============================================================================
module cas_dtcm_chk
  import cas_pkg::*;
#(
    parameter int ROW_W     = DTCM_ROW_W_M,
    parameter int BOUND_MIN = 7
) (
    input logic                                                    clk,
    input logic                                                    rst_in,
    input logic                                                    ls_rst,
    input logic [   NUM_REQ-1:0]                                   req,
    input logic [   NUM_REQ-1:0][ DTCM_BANKS-1:0]                  bank_sel,
    input logic [   NUM_REQ-1:0][ DTCM_BANKS-1:0][      ROW_W-1:0] row,
    input logic [   NUM_REQ-1:0][ DTCM_BANKS-1:0][DTCM_HALVES-1:0] rd,
    input logic [   NUM_REQ-1:0][ DTCM_BANKS-1:0][            7:0] be,
    input logic [   NUM_REQ-1:0][ DTCM_BANKS-1:0][           63:0] wdata,
    input logic [   NUM_REQ-1:0]                                   gnt,
    input logic [   NUM_REQ-1:0]                                   rvalid,
    input logic [DTCM_BANKS-1:0]                                   bank_busy,
    input logic [DTCM_BANKS-1:0]                                   bank_access,
    input logic [   NUM_REQ-1:0]                                   urgent,
    input logic [   NUM_REQ-1:0][            7:0]                  wait_cycles,
    input logic [   NUM_REQ-1:0][ARB_BOUND_W-1:0]                  bound
);

  // --------------------------------------------------------------------------
  // Reset gate
  // --------------------------------------------------------------------------
  logic reset_seen;
  logic rst;

  cas_chk_reset_gate u_reset_gate (
      .clk   (clk),
      .rst_in(rst_in),
      .seen  (reset_seen),
      .rst   (rst)
  );

  // --------------------------------------------------------------------------
  // Derived terms
  // --------------------------------------------------------------------------
  localparam int BANK_FIELDS_W = ROW_W + DTCM_HALVES + 8 + 64;
  localparam int FIELDS_W = DTCM_BANKS * (BANK_FIELDS_W + 1);

  logic [   NUM_REQ-1:0][         7:0] bound_eff;
  logic [   NUM_REQ-1:0]               read_gnt;
  logic [DTCM_BANKS-1:0][ NUM_REQ-1:0] bank_gnt;
  logic [   NUM_REQ-1:0][ NUM_REQ-1:0] overlap;
  logic [   NUM_REQ-1:0][FIELDS_W-1:0] fields;

  always_comb begin
    for (int r = 0; r < NUM_REQ; r++) begin
      bound_eff[r] = (bound[r] < ARB_BOUND_W'(BOUND_MIN)) ? 8'(BOUND_MIN) : 8'(bound[r]);
      read_gnt[r]  = 1'b0;
      for (int b = 0; b < DTCM_BANKS; b++) begin
        bank_gnt[b][r] = gnt[r] && bank_sel[r][b];
        read_gnt[r] |= bank_gnt[b][r] && |rd[r][b];
      end
      for (int i = 0; i < NUM_REQ; i++) begin
        overlap[r][i] = (i != r) && |(bank_sel[i] & bank_sel[r]);
      end

      // Only the fields of selected banks have to hold
      fields[r] = '0;
      for (int b = 0; b < DTCM_BANKS; b++) begin
        fields[r][b*(BANK_FIELDS_W+1)+:BANK_FIELDS_W+1] = {
          bank_sel[r][b],
          bank_sel[r][b] ? {row[r][b], rd[r][b], be[r][b], wdata[r][b]} : BANK_FIELDS_W'(0)
        };
      end
    end
  end

  // --------------------------------------------------------------------------
  // Per bank
  // --------------------------------------------------------------------------
  for (genvar b = 0; b < DTCM_BANKS; b++) begin : g_bank
    a_one_owner :
    assert property (@(posedge clk) disable iff (rst) $onehot0(bank_gnt[b]))
    else $error("bank %0d granted to several requesters: %b", b, bank_gnt[b]);

    a_access_idle_when_busy :
    assert property (@(posedge clk) disable iff (rst) !(bank_access[b] && bank_busy[b]))
    else $error("bank %0d accessed during its write cycle", b);
  end

  // --------------------------------------------------------------------------
  // Per requester
  // --------------------------------------------------------------------------
  for (genvar r = 0; r < NUM_REQ; r++) begin : g_req
    a_gnt_has_req :
    assert property (@(posedge clk) disable iff (!reset_seen) gnt[r] |-> req[r] && !rst_in)
    else $error("requester %0d granted without a request or in reset", r);

    a_gnt_banks_free :
    assert property (@(posedge clk) disable iff (rst) gnt[r] |-> !(|(bank_sel[r] & bank_busy)))
    else $error("requester %0d granted a busy bank", r);

    a_gnt_not_reserved :
    assert property (@(posedge clk) disable iff (rst)
        gnt[r] && !urgent[r] |-> !(|(urgent & overlap[r])))
    else $error("requester %0d took a bank held by an urgent requester", r);

    a_rvalid_after_read :
    assert property (@(posedge clk) disable iff (rst) read_gnt[r] |=> rvalid[r])
    else $error("requester %0d read without rvalid", r);

    a_rvalid_only_after_read :
    assert property (@(posedge clk) disable iff (rst) rvalid[r] |-> $past(read_gnt[r]))
    else $error("requester %0d rvalid without a read grant", r);

    // Kept as one clocked expression so that a formal proof can take it as is.
    a_wait_bound :
    assert property (@(posedge clk) rst || !req[r] || wait_cycles[r] <= bound_eff[r])
    else $error("requester %0d waited %0d, bound %0d", r, wait_cycles[r], bound_eff[r]);

    // A request holds until its grant, but the core reset ends a load-store
    // request that waits (Cascais-DSP Interface Specification, section 6).
    m_request_stable :
    assume property (@(posedge clk) disable iff (rst) req[r] && !gnt[r] |=>
        (req[r] && $stable(fields[r])) || (r <= REQ_LS1 && !req[r] && (ls_rst || $past(ls_rst))))
    else $error("requester %0d changed its request before the grant", r);
  end

endmodule
