// ============================================================================
// cas_lsu_req.sv : EX2 address checks and DTCM request of one slot
// ============================================================================
module cas_lsu_req
  import cas_pkg::*;
  import cas_lsu_pkg::*;
#(
    parameter bit BUILD_M = 1'b1,
    parameter int ROW_W   = DTCM_ROW_W_M
) (
    input  logic                                   valid,
    input  logic      [           5:0]             opcode,
    // verilator lint_off UNUSEDSIGNAL
    // The range checks use first and last, so the top address bits are not needed here
    input  logic      [    ADDR_W-1:0]             addr,
    // verilator lint_on UNUSEDSIGNAL
    input  logic      [    ADDR_W-1:0]             first,
    input  logic      [    ADDR_W-1:0]             last,
    input  logic                                   last_top,
    input  logic                                   none,
    input  logic      [          63:0]             sdata,
    input  logic      [      VLEN-1:0]             vdata,
    input  logic      [     LANES-1:0]             mask,
    input  logic                                   lane_fault,
    input  logic      [     LANES-1:0][BANK_W-1:0] lane_bank,
    input  logic      [     LANES-1:0][ ROW_W-1:0] lane_row,
    output ls_kind_t                               kind,
    output logic                                   misaligned,
    output logic                                   qpp_fault,
    output logic                                   target_fault,
    output logic                                   dtcm,
    output logic                                   ctrl,
    output logic      [    PAGE_W-1:0]             ctrl_page,
    output logic                                   ctrl_code,
    output bank_req_t                              bank_req,
    output logic      [DTCM_BANKS-1:0][ ROW_W-1:0] rows
);

  localparam logic [ADDR_W-1:0] DTCM_SIZE = BUILD_M ? DTCM_SIZE_M : DTCM_SIZE_N;
  localparam int CTRL_TAG_LSB = RB_ADDR_W;

  // --------------------------------------------------------------------------
  // Checks in the order of the address rules
  // --------------------------------------------------------------------------
  logic              active;
  logic [OFFSET_W:0] align_mask;
  logic              in_dtcm;
  logic              in_ctrl;

  assign kind = ls_kind(opcode);
  assign active = valid && kind.legal && !none;
  assign align_mask = kind.vec ? (OFFSET_W + 1)'(1) : (OFFSET_W + 1)'((1 << kind.size_log) - 1);
  assign misaligned = active && |(addr[OFFSET_W:0] & align_mask);

  assign qpp_fault = active && kind.qpp && !misaligned && lane_fault;

  assign in_dtcm = (first < DTCM_SIZE) && (last < DTCM_SIZE) && !last_top;
  assign in_ctrl = !kind.vec && !kind.pair && kind.size_log == 3'd2 &&
      first[ADDR_W-1:CTRL_TAG_LSB] == CTRL_BASE[ADDR_W-1:CTRL_TAG_LSB];

  assign dtcm = active && !misaligned && !qpp_fault && in_dtcm;
  assign ctrl = active && !misaligned && !in_dtcm && in_ctrl;
  assign target_fault = active && !misaligned && !qpp_fault && !in_dtcm && !in_ctrl;
  assign ctrl_page = addr[RB_ADDR_W-1-:PAGE_W];
  assign ctrl_code = ctrl_page == PAGE_SYS && addr[11:8] == SYS_ICACHE_CTRL[11:8];

  // --------------------------------------------------------------------------
  // Byte lanes of the three-word span
  // --------------------------------------------------------------------------
  logic [ VEC_BYTES-1:0] bytes;
  logic [      VLEN-1:0] data;
  logic [SPAN_BYTES-1:0] span_bytes;
  logic [    SPAN_W-1:0] span_data;
  logic [    BANK_W-1:0] first_bank;
  logic [     ROW_W-1:0] first_row;
  logic [     ROW_W-1:0] next_row;

  assign bytes      = enabled_bytes(kind.vec, kind.size_log, mask);
  assign data       = kind.vec ? vdata : VLEN'(sdata);
  assign span_bytes = SPAN_BYTES'(bytes) << addr[OFFSET_W-1:0];
  assign span_data  = SPAN_W'(data) << {addr[OFFSET_W-1:0], 3'b000};
  assign first_bank = addr[OFFSET_W+:BANK_W];
  assign first_row  = addr[OFFSET_W+BANK_W+:ROW_W];
  assign next_row   = first_row + 1'b1;

  // --------------------------------------------------------------------------
  // Rotation onto the banks
  // --------------------------------------------------------------------------
  bank_req_t                             span_req;
  logic      [DTCM_BANKS-1:0][ROW_W-1:0] span_rows;

  always_comb begin
    span_req = '0;
    for (int bank = 0; bank < DTCM_BANKS; bank++) begin
      span_rows[bank] = (BANK_W'(bank) < first_bank) ? next_row : first_row;
    end

    for (int word = 0; word < SPAN_WORDS; word++) begin
      logic [    BANK_W-1:0] bank;
      logic [WORD_BYTES-1:0] word_bytes;
      bank                 = first_bank + BANK_W'(word);
      word_bytes           = span_bytes[word*WORD_BYTES+:WORD_BYTES];
      span_req.sel[bank]   = dtcm && |word_bytes;
      // A load reads only the bank halves that hold one of its enabled bytes
      span_req.rd[bank]    = (dtcm && kind.load) ? halves_of(word_bytes) : '0;
      span_req.be[bank]    = (dtcm && kind.store) ? word_bytes : '0;
      span_req.wdata[bank] = span_data[word*WORD_W+:WORD_W];
    end
  end

  // --------------------------------------------------------------------------
  // One bank per QPP lane
  // --------------------------------------------------------------------------
  // The lane checks leave at most one enabled lane on each bank, so the lanes
  // are ORed onto the banks. A QPP store writes the halfword at BASE[2:1] of
  // each bank word, and the arbiter makes every bank of it a read-modify-write.
  bank_req_t                              lane_req;
  logic      [DTCM_BANKS-1:0][ ROW_W-1:0] lane_rows;
  logic      [DTCM_BANKS-1:0][LANE_W-1:0] lane_half;
  logic      [WORD_BYTES-1:0]             half_bytes;

  assign half_bytes = WORD_BYTES'(2'b11) << {addr[OFFSET_W-1:1], 1'b0};

  always_comb begin
    lane_req  = '0;
    lane_rows = '0;
    lane_half = '0;
    for (int bank = 0; bank < DTCM_BANKS; bank++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        logic hit;
        hit = mask[lane] && lane_bank[lane] == BANK_W'(bank);
        lane_req.sel[bank] |= dtcm && hit;
        lane_half[bank] |= {LANE_W{hit}} & vdata[lane*LANE_W+:LANE_W];
        lane_rows[bank] |= {ROW_W{hit}} & lane_row[lane];
      end
      lane_req.rd[bank]    = (lane_req.sel[bank] && kind.load) ? halves_of(half_bytes) : '0;
      lane_req.be[bank]    = (lane_req.sel[bank] && kind.store) ? half_bytes : '0;
      lane_req.wdata[bank] = {(WORD_W / LANE_W) {lane_half[bank]}};
    end
  end

  assign bank_req = kind.qpp ? lane_req : span_req;
  assign rows     = kind.qpp ? lane_rows : span_rows;

endmodule
