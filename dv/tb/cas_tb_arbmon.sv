// ============================================================================
// cas_tb_arbmon.sv : DTCM requester waits, bank cycles and LS grants
// ============================================================================
`timescale 1ns / 1ps

module cas_tb_arbmon
  import cas_pkg::*;
#(
    parameter int ROW_W = DTCM_ROW_W_M
) (
    input logic                                                        clk,
    input logic                                                        rst_n,
    input logic                                                        core_rst,
    input logic [NUM_REQ-1:0]                                          req,
    input logic [NUM_REQ-1:0][DTCM_BANKS-1:0]                          bank_sel,
    input logic [NUM_REQ-1:0][DTCM_BANKS-1:0][             ROW_W-1:0] row,
    input logic [NUM_REQ-1:0][DTCM_BANKS-1:0][DTCM_HALVES-1:0]         rd,
    input logic [NUM_REQ-1:0][DTCM_BANKS-1:0][                   7:0] be,
    input logic [NUM_REQ-1:0][DTCM_BANKS-1:0][                  63:0] wdata,
    input logic [NUM_REQ-1:0]                                          gnt,
    input logic                                                        ls_enter,
    input logic              [cas_dma_pkg::CH_W-1:0]                   dma_chan
);

  localparam int REQUESTERS = NUM_REQ;
  localparam int BE_W = 8;
  localparam int DATA_W = 64;
  localparam int HALF_BYTES = 4;
  localparam int BANK_W = $clog2(DTCM_BANKS);
  localparam int MAX_BANKS = 3;
  localparam int FIELDS_W = ROW_W + 1 + BE_W + DATA_W;

  // --------------------------------------------------------------------------
  // Derived terms
  // --------------------------------------------------------------------------
  // The load-store ports are cleared by the core reset as well, which may
  // drop a request that is still waiting.
  logic [REQUESTERS-1:0]                                 live;
  logic [REQUESTERS-1:0]                                 fresh;
  logic [REQUESTERS-1:0][  DTCM_BANKS-1:0]               partial;
  logic [REQUESTERS-1:0][  DTCM_BANKS-1:0][FIELDS_W-1:0] fields;
  logic [  DTCM_BANKS-1:0][REQUESTERS-1:0]               bank_gnt;
  logic [  DTCM_BANKS-1:0]                               held_q;
  logic [REQUESTERS-1:0]                                 waiting_q;
  int                                                    wait_q      [REQUESTERS];
  int                                                    wait_now    [REQUESTERS];
  int                                                    cycles_now  [REQUESTERS];
  logic                                                  entered_q;
  longint                                                entries_q;
  longint                                                stamp_q     [REQUESTERS];
  longint                                                stamp_now   [REQUESTERS];
  logic [      BANK_W-1:0]                               dma_bank;
  logic [            31:0]                               dma_addr;

  always_comb begin
    for (int r = 0; r < REQUESTERS; r++) begin
      live[r]       = rst_n && !((r == REQ_LS0 || r == REQ_LS1) && core_rst);
      fresh[r]      = live[r] && req[r] && !waiting_q[r];
      wait_now[r]   = waiting_q[r] ? wait_q[r] : 0;
      cycles_now[r] = 0;
      stamp_now[r]  = waiting_q[r] ? stamp_q[r] : entries_q;
      for (int b = 0; b < DTCM_BANKS; b++) begin
        partial[r][b] = 1'b0;
        for (int h = 0; h < BE_W / HALF_BYTES; h++) begin
          if (|be[r][b][h*HALF_BYTES+:HALF_BYTES] && !(&be[r][b][h*HALF_BYTES+:HALF_BYTES]))
            partial[r][b] = 1'b1;
        end
        if (bank_sel[r][b]) cycles_now[r] += partial[r][b] ? 2 : 1;
        fields[r][b]   = bank_sel[r][b] ? {row[r][b], rd[r][b], be[r][b], wdata[r][b]} : '0;
        bank_gnt[b][r] = live[r] && gnt[r] && bank_sel[r][b];
      end
    end

    dma_bank = '0;
    for (int b = 0; b < DTCM_BANKS; b++) begin
      if (bank_sel[REQ_DMA][b]) dma_bank = BANK_W'(b);
    end
    dma_addr = DTCM_BASE + 32'({row[REQ_DMA][dma_bank], dma_bank, 3'b000});
  end

  // --------------------------------------------------------------------------
  // Waits and bank cycles
  // --------------------------------------------------------------------------
  // A request granted in the cycle it is first presented waited 0 cycles.
  // An LS grant carries the count of EX3 entries before its request was first
  // presented, which is the same for both slots of one bundle.
  cas_tb_pkg::cas_arb_record record;

  initial record = cas_tb_pkg::cas_arb_record::get();

  always @(posedge clk) begin
    if (!rst_n) begin
      waiting_q <= '0;
      held_q    <= '0;
      entered_q <= 1'b0;
      entries_q <= 0;
      foreach (wait_q[r]) wait_q[r] <= 0;
    end else begin
      entered_q <= ls_enter && !core_rst;
      if (ls_enter && !core_rst) entries_q <= entries_q + 1;
      for (int b = 0; b < DTCM_BANKS; b++) begin
        held_q[b] <= 1'b0;
        for (int r = 0; r < REQUESTERS; r++) begin
          if (bank_gnt[b][r] && partial[r][b]) held_q[b] <= 1'b1;
        end
      end
      for (int r = 0; r < REQUESTERS; r++) begin
        if (live[r] && req[r] === 1'b1) begin
          record.note_wait(r, wait_now[r]);
          if (gnt[r] === 1'b1) begin
            record.note_grant(r, cycles_now[r], $countones(bank_sel[r]) > MAX_BANKS);
            if (r == REQ_DMA) record.note_dma(dma_addr, int'(dma_chan), cycles_now[r]);
            if ((r == REQ_LS0 || r == REQ_LS1) && record.ls_logging) begin
              for (int b = 0; b < DTCM_BANKS; b++) begin
                if (bank_sel[r][b])
                  record.note_ls(r, stamp_now[r], wait_now[r],
                                 DTCM_BASE + 32'({row[r][b], BANK_W'(b), 3'b000}), |rd[r][b],
                                 be[r][b], wdata[r][b]);
              end
            end
          end
        end
        waiting_q[r] <= live[r] && req[r] && !gnt[r];
        wait_q[r]    <= wait_now[r] + 1;
        stamp_q[r]   <= stamp_now[r];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Port rules
  // --------------------------------------------------------------------------
  for (genvar r = 0; r < REQUESTERS; r++) begin : g_port
    a_known :
    assert property (@(posedge clk) live[r] |-> !$isunknown({req[r], gnt[r]}))
    else $error("requester %0d: req or gnt unknown", r);

    a_gnt_has_req :
    assert property (@(posedge clk) live[r] && gnt[r] |-> req[r])
    else $error("requester %0d granted without a request", r);

    a_req_held :
    assert property (@(posedge clk) disable iff (!live[r]) req[r] && !gnt[r] |=> !live[r] || req[r])
    else $error("requester %0d dropped its request before the grant", r);

    a_fields_held :
    assert property (@(posedge clk) disable iff (!live[r])
        req[r] && !gnt[r] |=> !live[r] || ($stable(bank_sel[r]) && $stable(fields[r])))
    else $error("requester %0d changed its request while waiting", r);

    a_some_bank :
    assert property (@(posedge clk) live[r] && req[r] |-> bank_sel[r] != '0)
    else $error("requester %0d requests no bank", r);
  end

  for (genvar b = 0; b < DTCM_BANKS; b++) begin : g_bank
    a_one_owner :
    assert property (@(posedge clk) $onehot0(bank_gnt[b]))
    else $error("bank %0d granted to several requesters: %b", b, bank_gnt[b]);

    a_merge_hold :
    assert property (@(posedge clk) held_q[b] |-> bank_gnt[b] == '0)
    else $error("bank %0d granted in the second cycle of a read-modify-write", b);
  end

  // One word of one bank, every byte enable set for a write
  a_dma_word :
  assert property (@(posedge clk) live[REQ_DMA] && req[REQ_DMA] |->
      $onehot(bank_sel[REQ_DMA]) && (&rd[REQ_DMA][dma_bank] || &be[REQ_DMA][dma_bank]))
  else $error("DMA request is not one whole word: banks %b", bank_sel[REQ_DMA]);

  // An LS request is first presented in the cycle its bundle enters EX3, so
  // its wait counts from there.
  for (genvar r = REQ_LS0; r <= REQ_LS1; r++) begin : g_ex3
    a_first_in_ex3 :
    assert property (@(posedge clk) fresh[r] |-> entered_q)
    else $error("LS%0d request first presented after its bundle entered EX3", r);
  end

endmodule
