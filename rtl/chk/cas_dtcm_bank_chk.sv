// ============================================================================
// cas_dtcm_bank_chk.sv : DTCM bank write-back and merge assertions
// ============================================================================
module cas_dtcm_bank_chk
  import cas_pkg::*;
#(
    parameter int ROW_W = DTCM_ROW_W_M,
    parameter int MACRO_ADDR_W = 11
) (
    input logic                                          clk,
    input logic                                          rst_in,
    input logic                                          access,
    input logic      [DTCM_HALVES-1:0]                   rd,
    input logic      [            7:0]                   be,
    input logic                                          idle,
    input logic                                          pending,
    input logic      [      ROW_W-1:0]                   pending_row,
    input logic      [            7:0]                   pending_be,
    input ecc_half_t [DTCM_HALVES-1:0]                   status,
    input logic      [DTCM_HALVES-1:0]                   wb_go,
    input logic      [DTCM_HALVES-1:0]                   wb_load,
    input logic      [DTCM_HALVES-1:0]                   macro_ce,
    input logic      [DTCM_HALVES-1:0]                   macro_we,
    input logic      [DTCM_HALVES-1:0][MACRO_ADDR_W-1:0] macro_addr,
    input logic      [DTCM_HALVES-1:0][  ECC_CODE_W-1:0] macro_wdata,
    input logic      [DTCM_HALVES-1:0][  ECC_CODE_W-1:0] macro_rdata
);

  localparam int HALF_BYTES = 4;

  logic rst;

  cas_chk_reset_gate u_reset_gate (
      .clk   (clk),
      .rst_in(rst_in),
      .seen  (),
      .rst   (rst)
  );

  // --------------------------------------------------------------------------
  // Own decode of the read half
  // --------------------------------------------------------------------------
  function automatic logic [ECC_CODE_W-1:0] corrected_word(input logic [ECC_CODE_W-1:0] code);
    logic [ECC_CHECK_W-1:0] syndrome;
    logic [ ECC_CODE_W-1:0] word;
    for (int c = 0; c < ECC_CHECK_W; c++) begin
      syndrome[c] = code[ECC_DATA_W+c] ^ (^(code[ECC_DATA_W-1:0] & ECC_ROWS[c]));
    end
    word = code;
    for (int d = 0; d < ECC_DATA_W; d++) begin
      logic [ECC_CHECK_W-1:0] column;
      for (int c = 0; c < ECC_CHECK_W; c++) column[c] = ECC_ROWS[c][d];
      if (syndrome == column) word[d] = !word[d];
    end
    for (int c = 0; c < ECC_CHECK_W; c++) begin
      if (syndrome == ECC_CHECK_W'(1 << c)) word[ECC_DATA_W+c] = !word[ECC_DATA_W+c];
    end
    return word;
  endfunction

  function automatic bit clean(input logic [ECC_CODE_W-1:0] code);
    for (int c = 0; c < ECC_CHECK_W; c++) begin
      if (code[ECC_DATA_W+c] != ^(code[ECC_DATA_W-1:0] & ECC_ROWS[c])) return 1'b0;
    end
    return 1'b1;
  endfunction

  // --------------------------------------------------------------------------
  // Shadow of each write-back entry
  // --------------------------------------------------------------------------
  // The shadow is loaded with the bank's own load, and it records by itself
  // every later write to its row, in the loading cycle as well.
  logic [DTCM_HALVES-1:0]                   shadow_valid;
  logic [DTCM_HALVES-1:0]                   shadow_stale;
  logic [DTCM_HALVES-1:0][MACRO_ADDR_W-1:0] shadow_row;
  logic [DTCM_HALVES-1:0][  ECC_CODE_W-1:0] shadow_word;
  logic [DTCM_HALVES-1:0]                   other_write;

  always_comb begin
    for (int h = 0; h < DTCM_HALVES; h++) begin
      other_write[h] = macro_ce[h] && macro_we[h] && !wb_go[h];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      shadow_valid <= '0;
      shadow_stale <= '0;
    end else begin
      for (int h = 0; h < DTCM_HALVES; h++) begin
        if (wb_load[h]) begin
          shadow_valid[h] <= 1'b1;
          shadow_stale[h] <= other_write[h] && macro_addr[h] == MACRO_ADDR_W'(pending_row);
          shadow_row[h]   <= MACRO_ADDR_W'(pending_row);
          shadow_word[h]  <= corrected_word(macro_rdata[h]);
        end else if (wb_go[h]) begin
          shadow_valid[h] <= 1'b0;
        end else if (other_write[h] && macro_addr[h] == shadow_row[h]) begin
          shadow_stale[h] <= 1'b1;
        end
      end
    end
  end

  for (genvar h = 0; h < DTCM_HALVES; h++) begin : g_half
    a_wb_unrequested :
    assert property (@(posedge clk) disable iff (rst) wb_go[h] |-> idle && !access && !pending)
    else $error("half %0d written back in a requested or held bank cycle", h);

    a_wb_loaded :
    assert property (@(posedge clk) disable iff (rst) wb_go[h] |-> shadow_valid[h])
    else $error("half %0d written back with no corrected read", h);

    a_wb_corrected_word :
    assert property (@(posedge clk) disable iff (rst)
        wb_go[h] && shadow_valid[h] |-> macro_addr[h] == shadow_row[h] &&
        macro_wdata[h] == shadow_word[h] && clean(
        macro_wdata[h]
    ))
    else $error("half %0d written back with a word other than its corrected read", h);

    a_wb_not_stale :
    assert property (@(posedge clk) disable iff (rst) wb_go[h] |-> !shadow_stale[h])
    else $error("half %0d written back after a newer write to row %0d", h, shadow_row[h]);

    a_load_corrected_only :
    assert property (@(posedge clk) disable iff (rst) wb_load[h] |-> status[h].corrected)
    else $error("half %0d write-back entry loaded without a corrected read", h);

    // A half that a request overwrites whole, and that no merged load uses,
    // is never read
    a_whole_half_unread :
    assert property (@(posedge clk) disable iff (rst)
        access && &be[h*HALF_BYTES+:HALF_BYTES] && !rd[h] |-> !(macro_ce[h] && !macro_we[h]))
    else $error("half %0d read although the request overwrites it whole", h);

    // The old half of a partial write that reads uncorrectable stays as it is
    a_uncorrectable_kept :
    assert property (@(posedge clk) disable iff (rst)
        pending && status[h].uncorrectable &&
        |pending_be[h*HALF_BYTES+:HALF_BYTES] && !(&pending_be[h*HALF_BYTES+:HALF_BYTES])
        |-> !macro_ce[h])
    else $error("half %0d merged over an uncorrectable old half", h);
  end

endmodule
