// ============================================================================
// cas_lsu_chk.sv : load-store unit assertions
// ============================================================================
module cas_lsu_chk
  import cas_pkg::*;
  import cas_lsu_pkg::*;
#(
    parameter int ROW_W = DTCM_ROW_W_M
) (
    input logic                                                    clk,
    input logic                                                    rst_in,
    input logic                                                    ex2_commit,
    input ls_ex2_t    [            1:0]                            ex2,
    input logic                                                    hold,
    input logic                                                    stall,
    input logic                                                    push,
    input logic       [            1:0]                            new_present,
    input logic       [            1:0]                            ex3_wait,
    input logic       [            1:0]                            ex3_present,
    input bank_req_t  [            1:0]                            ex3_req,
    input logic       [            1:0][DTCM_BANKS-1:0][ROW_W-1:0] ex3_rows,
    input logic       [            1:0]                            skid_wait,
    input logic       [            1:0]                            skid_present,
    input logic                                                    ex3_free,
    input logic       [            1:0]                            gnt,
    input logic       [            1:0]                            ex4_valid,
    input ld_info_t   [            1:0]                            ex4_info,
    input logic                                                    ex4_port0,
    input logic       [            1:0]                            rvalid,
    input logic                                                    rb_req,
    input logic                                                    rb_we,
    input logic                                                    rb_commit,
    input logic                                                    rb_ready,
    input logic                                                    rb_err,
    input logic                                                    rb_promise,
    input logic                                                    ctrl_go,
    input logic                                                    ctrl_we,
    input logic                                                    ctrl_done_q,
    input logic                                                    ctrl_err_q,
    input logic                                                    stores_pending,
    input logic                                                    flush,
    input ls_issue_t  [            1:0]                            issue,
    input logic       [            1:0]                            ex2_valid,
    input logic       [            1:0][    OPND_W-1:0]            ex2_op,
    input logic       [            1:0][     LANES-1:0]            ex2_mask,
    input logic       [            1:0]                            dtcm,
    input bank_req_t  [            1:0]                            slot_req,
    input logic       [            1:0][DTCM_BANKS-1:0][ROW_W-1:0] slot_rows,
    input ls_wb_t     [            1:0]                            wb,
    input logic       [            1:0]                            lookup_valid,
    input logic       [            1:0][    ADDR_W-1:0]            lookup_first,
    input logic       [            1:0][    ADDR_W-1:0]            lookup_last,
    input logic       [            1:0]                            window,
    input logic       [            1:0]                            qpp_ex2,
    input qpp_state_t [QPP_ENGINES-1:0]                            qpp_working,
    input qpp_state_t [QPP_ENGINES-1:0]                            qpp_committed
);

  // --------------------------------------------------------------------------
  // Reset gate
  // --------------------------------------------------------------------------
  logic rst;

  cas_chk_reset_gate u_reset_gate (
      .clk   (clk),
      .rst_in(rst_in),
      .seen  (),
      .rst   (rst)
  );

  localparam int COUNT_W        = 32;
  localparam int ELEMENT_BYTES  = 8;
  localparam int BANK_LSB       = 3;
  localparam int ROW_LSB        = BANK_LSB + BANK_W;
  localparam int PAIR_W         = 64;
  localparam int READBACK_DEPTH = 4;
  localparam int POINTER_W      = $clog2(READBACK_DEPTH) + 1;

  typedef struct packed {
    logic            pair;
    logic [4:0]      rd;
    logic [VLEN-1:0] value;
  } readback_t;

  // --------------------------------------------------------------------------
  // Commit rules
  // --------------------------------------------------------------------------
  a_commit_not_held :
  assert property (@(posedge clk) disable iff (rst) ex2_commit |-> !hold && !stall)
  else $error("bundle committed while the LSU held or stalled it");

  a_no_access_on_fault :
  assert property (@(posedge clk) disable iff (rst) push |-> !ex2[0].fault && !ex2[1].fault)
  else $error("faulting bundle entered EX3");

  a_skid_not_overwritten :
  assert property (@(posedge clk) disable iff (rst) push |-> !(|skid_wait) || ex3_free)
  else $error("committed bundle arrived with the skid register full");

  // --------------------------------------------------------------------------
  // Control-register access
  // --------------------------------------------------------------------------
  // Once the first answer is in, the hold follows the registered answer and
  // the arbiter's promise only, never the bus's ready in the same cycle.
  a_ctrl_hold_registered :
  assert property (@(posedge clk) disable iff (rst)
      ctrl_go && ctrl_done_q |-> hold == (ctrl_we && !ctrl_err_q && !rb_promise))
  else $error("control access hold not formed from the registered answer");

  a_ctrl_promise_kept :
  assert property (@(posedge clk) disable iff (rst) rb_promise && rb_req |-> rb_ready && !rb_err)
  else $error("register bus broke its promise to a control write");

  a_ctrl_write_promised :
  assert property (@(posedge clk) disable iff (rst) rb_req && rb_we && rb_commit |-> rb_promise)
  else $error("control write committed outside a promised cycle");

  a_ctrl_write_taken :
  assert property (@(posedge clk) disable iff (rst) rb_req && rb_we && rb_commit |-> rb_ready && !rb_err)
  else $error("control write committed without the bus taking it");

  c_ctrl_promise_missed :
  cover property (@(posedge clk) disable iff (rst) rb_promise && rb_req && !rb_commit);

  a_ctrl_write_after_stores :
  assert property (@(posedge clk) disable iff (rst) rb_req && rb_we && rb_commit |-> !stores_pending)
  else $error("control write committed before older DTCM stores were granted");

  // --------------------------------------------------------------------------
  // QPP accesses and engines
  // --------------------------------------------------------------------------
  logic [1:0] qpp_access;
  logic [1:0] qpp_ex1;

  always_comb begin
    for (int slot = 0; slot < 2; slot++) begin
      logic [5:0] opcode;
      logic [5:0] ex1_opcode;
      opcode           = ex2_op[slot][OPC_LSB+:6];
      ex1_opcode       = issue[slot].op[OPC_LSB+:6];
      qpp_access[slot] = opcode == LS_VLDQ || opcode == LS_VSTQ;
      qpp_ex1[slot]    = issue[slot].valid && ex1_opcode >= LS_VLDQ && ex1_opcode <= LS_QGETH;
    end
  end

  a_qpp_one_access :
  assert property (@(posedge clk) disable iff (rst)
      ex2_commit |-> !(ex2_valid[0] && qpp_access[0] && ex2_valid[1] && qpp_access[1]))
  else $error("bundle with two QPP accesses committed");

  // Between commits of the QPP syllables in flight, the working copies run
  // ahead. With none in EX1 or EX2 they must match the committed copies.
  a_qpp_copies_agree :
  assert property (@(posedge clk) disable iff (rst)
      !flush && !(|qpp_ex1) && !(|qpp_ex2) |-> qpp_working == qpp_committed)
  else $error("QPP working copy differs from the committed copy with nothing in flight");

  // --------------------------------------------------------------------------
  // Per slot
  // --------------------------------------------------------------------------
  for (genvar slot = 0; slot < 2; slot++) begin : g_slot
    logic                                          req;
    logic [                           COUNT_W-1:0] count_in;
    logic [                           COUNT_W-1:0] count_out;
    logic [                           COUNT_W-1:0] outstanding;
    logic [$bits(bank_req_t)+DTCM_BANKS*ROW_W-1:0] fields;

    assign req         = ex3_wait[slot] && ex3_present[slot];
    assign fields      = {ex3_req[slot], ex3_rows[slot]};
    assign outstanding = COUNT_W'(req) + COUNT_W'(skid_wait[slot] && skid_present[slot]);

    logic                                          refused_q;
    logic [$bits(bank_req_t)+DTCM_BANKS*ROW_W-1:0] fields_q;

    always_ff @(posedge clk) begin
      refused_q <= !rst && req && !gnt[slot];
      fields_q  <= fields;
      if (rst) begin
        count_in  <= '0;
        count_out <= '0;
      end else begin
        count_in  <= count_in + COUNT_W'(push && new_present[slot]);
        count_out <= count_out + COUNT_W'(gnt[slot]);
      end
    end

    a_request_stable :
    assert property (@(posedge clk) disable iff (rst) refused_q |-> req && fields == fields_q)
    else $error("slot %0d changed its DTCM request before the grant", slot);

    a_nothing_dropped :
    assert property (@(posedge clk) disable iff (rst) count_in - count_out == outstanding)
    else
      $error(
          "slot %0d: %0d requests committed, %0d granted, %0d outstanding",
          slot,
          count_in,
          count_out,
          outstanding
      );

    a_qpp_banks_distinct :
    assert property (@(posedge clk) disable iff (rst) dtcm[slot] && qpp_access[slot] |-> $countones(
        slot_req[slot].sel
    ) == $countones(
        ex2_mask[slot]
    ))
    else $error("slot %0d QPP request puts two lanes on one bank", slot);

    a_load_data_returned :
    assert property (@(posedge clk) disable iff (rst)
        ex4_valid[slot] && !ex4_info[slot].ctrl && !ex4_info[slot].readback |->
        rvalid[(slot == 1 && ex4_port0) ? 0 : slot])
    else $error("slot %0d writes back a load without read data", slot);

    // ------------------------------------------------------------------------
    // Engine seen by the QPP syllable in EX2
    // ------------------------------------------------------------------------
    // Every older bundle has committed while a syllable is in EX2, and no other
    // syllable of its bundle names the same engine, so the committed copy is the
    // state the syllable must use.
    logic [          5:0]                  opcode;
    // verilator lint_off UNUSEDSIGNAL
    // The stored window end is left out, because the checks form their own
    qpp_state_t                            engine;
    // verilator lint_on UNUSEDSIGNAL
    logic                                  access;
    logic                                  request;
    logic [ WINDOW_W-1:0]                  window_last;
    logic [DTCM_BANKS-1:0]                 lane_banks;
    logic [DTCM_BANKS-1:0][     ROW_W-1:0] lane_rows;
    logic [DTCM_BANKS-1:0][WORD_BYTES-1:0] lane_bytes;
    logic                                  lanes_placed;

    assign opcode = ex2_op[slot][OPC_LSB+:6];
    assign engine = qpp_committed[ex2_op[slot][QPP_ENGINE_BIT]];
    assign access = ex2_valid[slot] && qpp_access[slot];

    // A committed access with an enabled lane must have made its request
    assign request = access && |ex2_mask[slot] && (dtcm[slot] || ex2_commit);

    assign window_last = WINDOW_W'(engine.base) + WINDOW_W'(engine.k) * WINDOW_W'(ELEMENT_BYTES) -
        WINDOW_W'(ELEMENT_BYTES - 1);

    // ------------------------------------------------------------------------
    // Place of each enabled lane
    // ------------------------------------------------------------------------
    always_comb begin
      lanes_placed = 1'b1;
      lane_banks   = '0;
      lane_rows    = '0;
      lane_bytes   = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        logic [ADDR_W-1:0] address;
        logic [BANK_W-1:0] bank;
        address = engine.base + ADDR_W'(engine.p[lane]) * ADDR_W'(ELEMENT_BYTES);
        bank    = address[BANK_LSB+:BANK_W];
        if (ex2_mask[slot][lane]) begin
          lanes_placed &= address[ADDR_W-1:ROW_LSB+ROW_W] == '0;
          lane_banks[bank] = 1'b1;
          lane_rows[bank]  = address[ROW_LSB+:ROW_W];
          lane_bytes[bank] = WORD_BYTES'(2'b11) << address[BANK_LSB-1:0];
        end
      end

      for (int bank = 0; bank < DTCM_BANKS; bank++) begin
        if (lane_banks[bank] && slot_rows[slot][bank] != lane_rows[bank]) begin
          lanes_placed = 1'b0;
        end
      end
    end

    // ------------------------------------------------------------------------
    // Window lookup
    // ------------------------------------------------------------------------
    a_qpp_window_range :
    assert property (@(posedge clk) disable iff (rst)
        request |-> lookup_valid[slot] && window[slot] && lookup_first[slot] == engine.base &&
        {1'b0, lookup_last[slot]} == window_last)
    else
      $error(
          "slot %0d QPP lookup %h..%h (valid %b, window %b), engine window %h..%h",
          slot,
          lookup_first[slot],
          lookup_last[slot],
          lookup_valid[slot],
          window[slot],
          engine.base,
          window_last
      );

    c_qpp_window_range :
    cover property (@(posedge clk) disable iff (rst) request);

    a_window_form :
    assert property (@(posedge clk) disable iff (rst) lookup_valid[slot] |-> window[slot] == access)
    else $error("slot %0d lookup window form %b for a QPP access %b", slot, window[slot], access);

    c_window_form_ordinary :
    cover property (@(posedge clk) disable iff (rst) lookup_valid[slot] && !access);

    // ------------------------------------------------------------------------
    // Access with no enabled lane
    // ------------------------------------------------------------------------
    a_qpp_no_lane_quiet :
    assert property (@(posedge clk) disable iff (rst)
        access && !(|ex2_mask[slot]) |-> !dtcm[slot] && !lookup_valid[slot] && !ex2[slot].fault)
    else $error("slot %0d QPP access with no enabled lane requested or faulted", slot);

    c_qpp_no_lane :
    cover property (@(posedge clk) disable iff (rst) access && !(|ex2_mask[slot]));

    // ------------------------------------------------------------------------
    // Banks, rows and byte enables of the lanes
    // ------------------------------------------------------------------------
    a_qpp_lane_places :
    assert property (@(posedge clk) disable iff (rst)
        request |-> slot_req[slot].sel == lane_banks && lanes_placed)
    else
      $error(
          "slot %0d QPP request on banks %b, lanes on banks %b, rows %s",
          slot,
          slot_req[slot].sel,
          lane_banks,
          lanes_placed ? "right" : "wrong or outside the DTCM"
      );

    a_qpp_byte_enables :
    assert property (@(posedge clk) disable iff (rst)
        request |-> slot_req[slot].be == (opcode == LS_VSTQ ? lane_bytes : '0))
    else $error("slot %0d QPP byte enables %h, lanes give %h", slot, slot_req[slot].be, lane_bytes);

    c_qpp_scatter :
    cover property (@(posedge clk) disable iff (rst) request && opcode == LS_VSTQ);

    // ------------------------------------------------------------------------
    // Readback values
    // ------------------------------------------------------------------------
    // The expected value is taken at commit and compared at write-back. A
    // readback waits in EX3 or the skid register until then, so three are
    // outstanding at most.
    readback_t [READBACK_DEPTH-1:0] readback_q;
    readback_t                      readback_new;
    readback_t                      readback_head;
    logic      [     POINTER_W-1:0] head_q;
    logic      [     POINTER_W-1:0] tail_q;
    logic      [     POINTER_W-1:0] readback_count;
    logic                           readback_ex2;
    logic                           readback_push;
    logic                           readback_pop;

    assign readback_ex2   = ex2_valid[slot] && opcode inside {LS_QGETB, LS_QGETP, LS_QGETH};
    assign readback_push  = ex2_commit && readback_ex2;
    assign readback_pop   = ex4_valid[slot] && ex4_info[slot].readback;
    assign readback_count = tail_q - head_q;
    assign readback_head  = readback_q[head_q[POINTER_W-2:0]];

    always_comb begin
      readback_new      = '0;
      readback_new.pair = opcode == LS_QGETB;
      readback_new.rd   = ex2_op[slot][RT_LSB+:5];
      for (int lane = 0; lane < LANES; lane++) begin
        case (opcode)
          LS_QGETP: readback_new.value[lane*LANE_W+:LANE_W] = LANE_W'(engine.p[lane]);
          LS_QGETH: readback_new.value[lane*LANE_W+:LANE_W] = LANE_W'(engine.h[lane]);
          default:  ;
        endcase
      end
      if (opcode == LS_QGETB) begin
        readback_new.value[PAIR_W-1:0] = {3'b000, engine.e, 3'b000, engine.k, engine.base};
      end
    end

    always_ff @(posedge clk) begin
      if (rst) begin
        head_q <= '0;
        tail_q <= '0;
      end else begin
        if (readback_pop && readback_count != '0) begin
          head_q <= head_q + 1'b1;
        end
        if (readback_push) begin
          readback_q[tail_q[POINTER_W-2:0]] <= readback_new;
          tail_q <= tail_q + 1'b1;
        end
      end
    end

    a_qpp_readback_value :
    assert property (@(posedge clk) disable iff (rst)
        readback_pop |-> readback_count != '0 && wb[slot].rd == readback_head.rd &&
        wb[slot].pair == readback_head.pair && wb[slot].vec == !readback_head.pair &&
        (readback_head.pair ? wb[slot].data[PAIR_W-1:0] == readback_head.value[PAIR_W-1:0] :
                              wb[slot].data == readback_head.value))
    else
      $error(
          "slot %0d readback wrote %h to %0d, committed engine gives %h to %0d",
          slot,
          wb[slot].data,
          wb[slot].rd,
          readback_head.value,
          readback_head.rd
      );

    a_qpp_readback_none_lost :
    assert property (@(posedge clk) disable iff (rst)
        readback_count != '0 |-> (ex3_wait[slot] || skid_wait[slot] || ex4_valid[slot]) &&
        !(readback_push && readback_count == POINTER_W'(READBACK_DEPTH)))
    else $error("slot %0d holds %0d committed readbacks not written back", slot, readback_count);

    c_qpp_readback_pair :
    cover property (@(posedge clk) disable iff (rst) readback_pop && readback_head.pair);

    c_qpp_readback_vector :
    cover property (@(posedge clk) disable iff (rst) readback_pop && !readback_head.pair);
  end

endmodule
