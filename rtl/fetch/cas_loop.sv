// ============================================================================
// cas_loop.sv : architectural loop registers and commit evaluation
// ============================================================================
module cas_loop
  import cas_pkg::*;
  import cas_fetch_pkg::*;
(
    input  logic               clk,
    input  logic               rst,
    input  loop_commit_t       loop_commit,
    output loop_eval_t         loop_eval,
    output loop_set_t          loops,
    output logic               loop_sync,
           cas_regbus_if.slave loop_rb
);

  localparam logic [1:0] REG_START = LOOP_START[3:2];
  localparam logic [1:0] REG_END = LOOP_END[3:2];
  localparam logic [1:0] REG_COUNT = LOOP_COUNT[3:2];
  localparam logic [1:0] REG_MODE = LOOP_MODE[3:2];

  // --------------------------------------------------------------------------
  // Commit evaluation
  // --------------------------------------------------------------------------
  loop_result_t result;
  loop_reg_t    setup;
  loop_set_t    commit_next;

  assign result = loop_back(loops, loop_commit.fallthrough);

  always_comb begin
    setup.start_pc = loop_commit.fallthrough;
    setup.end_pc   = loop_commit.setup_end;
    setup.count    = loop_commit.setup_count;
    setup.active   = loop_commit.setup_count != '0;
    setup.elem     = loop_commit.setup_elem;
    setup.pending  = 1'b0;
    setup.skip     = 1'b0;
  end

  always_comb begin
    loop_eval.tail_mask = loop_tail_mask(loops, loop_commit.pc);
    if (loop_commit.setup) begin
      loop_eval.next_pc = setup.active ? setup.start_pc : setup.end_pc;
    end else begin
      loop_eval.next_pc = result.next_pc;
    end
  end

  always_comb begin
    commit_next = loops;
    if (loop_commit.valid && loop_commit.setup) begin
      commit_next[loop_commit.setup_loop] = setup;
    end else if (loop_commit.valid && !loop_commit.redirect) begin
      commit_next = result.loops;
    end
  end

  // --------------------------------------------------------------------------
  // Register page
  // --------------------------------------------------------------------------
  logic       rb_loop;
  logic [1:0] rb_reg;
  logic       rb_write;
  logic       unused_rb;
  logic       unused_result;

  assign rb_loop = loop_rb.addr[4];
  assign rb_reg = loop_rb.addr[3:2];
  assign unused_rb = ^{loop_rb.addr[RB_ADDR_W-1:12], loop_rb.priv};
  assign unused_result = ^{result.back, result.skip, result.moved, result.cut_pc};

  assign loop_rb.ready = 1'b1;
  assign loop_rb.err = loop_rb.req && (loop_rb.addr[11:5] != '0 || loop_rb.addr[1:0] != '0);
  assign rb_write = loop_rb.req && loop_rb.we && loop_rb.ready && loop_rb.commit && !loop_rb.err;

  // Only the arbiter promises a cycle to the core, never a page
  assign loop_rb.promise = 1'b0;

  always_comb begin
    case (rb_reg)
      REG_START: loop_rb.rdata = loops[rb_loop].start_pc;
      REG_END:   loop_rb.rdata = loops[rb_loop].end_pc;
      REG_COUNT: loop_rb.rdata = loops[rb_loop].count;
      REG_MODE:  loop_rb.rdata = {30'd0, loops[rb_loop].elem, loops[rb_loop].active};
      default:   loop_rb.rdata = '0;
    endcase
  end

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (rst) begin
      loops     <= '0;
      loop_sync <= 1'b0;
    end else begin
      loops <= commit_next;
      if (rb_write) begin
        case (rb_reg)
          REG_START: loops[rb_loop].start_pc <= {loop_rb.wdata[31:2], 2'b00};
          REG_END:   loops[rb_loop].end_pc <= {loop_rb.wdata[31:2], 2'b00};
          REG_COUNT: loops[rb_loop].count <= loop_rb.wdata;
          REG_MODE: begin
            loops[rb_loop].active <= loop_rb.wdata[0];
            loops[rb_loop].elem   <= loop_rb.wdata[1];
          end
          default:   ;
        endcase
      end
      loop_sync <= rb_write && loop_rb.host;
    end
  end

endmodule
