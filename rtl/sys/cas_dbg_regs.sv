// ============================================================================
// cas_dbg_regs.sv : DBG page, run control and register access
// ============================================================================
module cas_dbg_regs
  import cas_pkg::*;
(
    input logic               clk,
    input logic               rst,
          cas_regbus_if.slave rb,

    // Core status
    input logic                     status_halted,
    input halt_cause_e              status_cause,
    input logic                     core_in_reset,
    input logic        [ADDR_W-1:0] core_pc,

    // Run control
    output logic                                   halt_req,
    output logic                                   resume,
    output logic                                   step,
    output logic                                   set_pc,
    output logic [         ADDR_W-1:0]             dbg_pc,
    output logic [DBG_BREAKPOINTS-1:0]             bp_en,
    output logic [DBG_BREAKPOINTS-1:0][ADDR_W-1:0] bp_addr,

    // Architectural register access
    output dbg_reg_req_t        dbg_reg,
    input  logic         [31:0] dbg_rdata
);

  localparam int BP_INDEX_W = $clog2(DBG_BREAKPOINTS);
  localparam logic [11:0] BP_FIRST = DBG_BP_ADDR;
  localparam logic [11:0] BP_LAST = DBG_BP_CTRL + 12'(8 * (DBG_BREAKPOINTS - 1));

  // --------------------------------------------------------------------------
  // Decode
  // --------------------------------------------------------------------------
  logic [          11:0] offset;
  logic                  is_bp;
  logic [BP_INDEX_W-1:0] bp_index;
  logic                  known;
  logic                  stopped;
  logic                  reg_write_pending;
  logic                  write;

  assign offset   = rb.addr[11:0];
  assign is_bp    = (offset >= BP_FIRST) && (offset <= BP_LAST);
  assign bp_index = BP_INDEX_W'((offset - BP_FIRST) >> 3);
  assign stopped  = status_halted && !core_in_reset;

  always_comb begin
    case (offset)
      DBG_CTRL, DBG_STATUS, DBG_PC, DBG_REG_SEL, DBG_REG_DATA: known = 1'b1;
      default: known = is_bp;
    endcase
  end

  logic refused;
  logic data_read;
  logic read_wait;
  logic read_done_q;

  assign refused = !known || !rb.host || (rb.we && offset == DBG_STATUS) ||
      (rb.we && offset == DBG_PC && !stopped) || (offset == DBG_REG_DATA && !stopped);

  // The page is busy for one cycle while a register write goes to the core. A register read
  // waits one cycle, in which the core registers the selected register, and is done in the next.
  assign data_read = rb.req && !rb.we && offset == DBG_REG_DATA && !refused;
  assign read_wait = data_read && !read_done_q;

  assign rb.ready = !reg_write_pending && !read_wait;

  assign rb.err = refused;
  assign write = rb.req && rb.we && rb.ready && rb.commit && !rb.err;

  // Only the arbiter promises a cycle to the core, never a page
  assign rb.promise = 1'b0;

  // A read that waits behind a register write starts its own wait after it
  always_ff @(posedge clk) begin
    if (rst) begin
      read_done_q <= 1'b0;
    end else begin
      read_done_q <= read_wait && !reg_write_pending;
    end
  end

  // --------------------------------------------------------------------------
  // Run control pulses
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (rst) begin
      halt_req <= 1'b0;
      resume   <= 1'b0;
      step     <= 1'b0;
      set_pc   <= 1'b0;
      dbg_pc   <= '0;
    end else begin
      halt_req <= write && offset == DBG_CTRL && rb.wdata[0];
      step     <= write && offset == DBG_CTRL && !rb.wdata[0] && rb.wdata[2];
      resume   <= write && offset == DBG_CTRL && !rb.wdata[0] && !rb.wdata[2] && rb.wdata[1];
      set_pc   <= write && offset == DBG_PC;
      if (write && offset == DBG_PC) begin
        dbg_pc <= {rb.wdata[ADDR_W-1:2], 2'b00};
      end
    end
  end

  // --------------------------------------------------------------------------
  // Breakpoints
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (rst) begin
      bp_en   <= '0;
      bp_addr <= '0;
    end else if (write && is_bp) begin
      if (offset[2]) begin
        bp_en[bp_index] <= rb.wdata[0];
      end else begin
        bp_addr[bp_index] <= {rb.wdata[ADDR_W-1:2], 2'b00};
      end
    end
  end

  // --------------------------------------------------------------------------
  // Register select and access
  // --------------------------------------------------------------------------
  dbg_reg_class_e        reg_class;
  logic           [ 4:0] reg_index;
  logic           [ 1:0] reg_word;
  logic           [31:0] reg_wdata;
  logic                  reg_read;

  always_ff @(posedge clk) begin
    if (rst) begin
      reg_class         <= DBG_REG_SCALAR;
      reg_index         <= '0;
      reg_word          <= '0;
      reg_wdata         <= '0;
      reg_write_pending <= 1'b0;
    end else begin
      if (write && offset == DBG_REG_SEL) begin
        reg_class <= dbg_reg_class_e'(rb.wdata[2:0]);
        reg_index <= rb.wdata[8:4];
        reg_word  <= rb.wdata[13:12];
      end
      reg_write_pending <= write && offset == DBG_REG_DATA;
      if (write && offset == DBG_REG_DATA) begin
        reg_wdata <= rb.wdata;
      end
    end
  end

  assign reg_read = read_wait && !reg_write_pending;

  assign dbg_reg.req   = reg_write_pending || reg_read;
  assign dbg_reg.we    = reg_write_pending;
  assign dbg_reg.cls   = reg_class;
  assign dbg_reg.idx   = reg_index;
  assign dbg_reg.word  = reg_word;
  assign dbg_reg.wdata = reg_wdata;

  // --------------------------------------------------------------------------
  // Read data
  // --------------------------------------------------------------------------
  always_comb begin
    rb.rdata = '0;
    case (offset)
      DBG_STATUS:   rb.rdata = {29'd0, status_cause, status_halted};
      DBG_PC:       rb.rdata = core_pc;
      DBG_REG_SEL:  rb.rdata = {18'd0, reg_word, 3'd0, reg_index, 1'd0, reg_class};
      DBG_REG_DATA: rb.rdata = dbg_rdata;
      default: begin
        if (is_bp) begin
          rb.rdata = offset[2] ? {31'd0, bp_en[bp_index]} : bp_addr[bp_index];
        end
      end
    endcase
  end

  logic unused_priv;
  assign unused_priv = rb.priv;

endmodule
