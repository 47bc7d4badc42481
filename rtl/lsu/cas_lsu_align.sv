// ============================================================================
// cas_lsu_align.sv : EX4 load alignment, extension and lane merge
// ============================================================================
module cas_lsu_align
  import cas_pkg::*;
  import cas_lsu_pkg::*;
(
    // verilator lint_off UNUSEDSIGNAL
    // Destination fields of the shared record are used by the write-back
    input  ld_info_t                              info,
    // verilator lint_on UNUSEDSIGNAL
    input  logic     [DTCM_BANKS-1:0][WORD_W-1:0] rdata,
    output logic     [      VLEN-1:0]             data
);

  logic [BANK_W-1:0] first_bank;
  logic [SPAN_W-1:0] span;
  logic [  VLEN-1:0] raw;

  assign first_bank = info.offset[OFFSET_W+:BANK_W];

  // --------------------------------------------------------------------------
  // Span of three words from the first bank
  // --------------------------------------------------------------------------
  always_comb begin
    for (int word = 0; word < SPAN_WORDS; word++) begin
      span[word*WORD_W+:WORD_W] = rdata[BANK_W'(first_bank+BANK_W'(word))];
    end
  end

  assign raw = VLEN'(span >> {info.offset[OFFSET_W-1:0], 3'b000});

  // --------------------------------------------------------------------------
  // QPP gather, each lane from its own bank
  // --------------------------------------------------------------------------
  // Every bank's halfword is picked once, and the lanes select among the eight
  logic [DTCM_BANKS-1:0][LANE_W-1:0] bank_half;
  logic [      VLEN-1:0]             gathered;

  always_comb begin
    for (int bank = 0; bank < DTCM_BANKS; bank++) begin
      bank_half[bank] = rdata[bank][info.offset[OFFSET_W-1:1]*LANE_W+:LANE_W];
    end
    for (int lane = 0; lane < LANES; lane++) begin
      gathered[lane*LANE_W+:LANE_W] = bank_half[info.lane_bank[lane]];
    end
  end

  // --------------------------------------------------------------------------
  // Size, sign and lanes
  // --------------------------------------------------------------------------
  always_comb begin
    if (info.ctrl) begin
      data = VLEN'(info.old[31:0]);
    end else if (info.readback) begin
      data = info.old;
    end else if (info.gather) begin
      for (int lane = 0; lane < LANES; lane++) begin
        data[lane*LANE_W+:LANE_W] = info.mask[lane] ? gathered[lane*LANE_W+:LANE_W] :
            info.old[lane*LANE_W+:LANE_W];
      end
    end else if (info.vec) begin
      for (int lane = 0; lane < LANES; lane++) begin
        data[lane*LANE_W+:LANE_W] = info.mask[lane] ? raw[lane*LANE_W+:LANE_W] :
            info.old[lane*LANE_W+:LANE_W];
      end
    end else begin
      case (info.size_log)
        3'd0:    data = info.sign ? VLEN'($signed(raw[7:0])) : VLEN'(raw[7:0]);
        3'd1:    data = info.sign ? VLEN'($signed(raw[15:0])) : VLEN'(raw[15:0]);
        3'd2:    data = VLEN'(raw[31:0]);
        default: data = VLEN'(raw[63:0]);
      endcase
    end
  end

endmodule
