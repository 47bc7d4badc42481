// ============================================================================
// cas_irq_chk.sv : interrupt controller and entry assertions
// ============================================================================
module cas_irq_chk
  import cas_pkg::*;
(
    input logic                                     clk,
    input logic                                     rst_in,
    input logic                                     ie,
    input logic                                     stopped,
    input logic                                     entry,
    input logic                                     pop,
    input logic                                     reg_write,
    input logic [  IRQ_SOURCES-1:0]                 pending,
    input logic [  IRQ_SOURCES-1:0]                 enable,
    input logic [  IRQ_SOURCES-1:0][IRQ_PRIO_W-1:0] prio,
    input logic [2**IRQ_PRIO_W-1:1]                 active,
    input logic [   IRQ_PRIO_W-1:0]                 level,
    input logic                                     irq_valid,
    input logic [    IRQ_SRC_W-1:0]                 irq_source,
    input logic [    IRQ_SRC_W-1:0]                 entry_source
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

  localparam int LEVELS = 2 ** IRQ_PRIO_W;
  localparam int MAX_DEPTH = LEVELS - 1;

  // --------------------------------------------------------------------------
  // Derived terms
  // --------------------------------------------------------------------------
  logic [IRQ_PRIO_W-1:0] top_bit;
  int                    depth;

  always_comb begin
    top_bit = '0;
    depth   = 0;
    for (int p = 1; p < LEVELS; p++) begin
      if (active[p]) begin
        top_bit = IRQ_PRIO_W'(p);
        depth++;
      end
    end
  end

  // The checker keeps its own copy of the state the selection was made from
  logic                                   past_valid;
  logic                                   past_quiet;
  logic [IRQ_SOURCES-1:0]                 past_pending;
  logic [IRQ_SOURCES-1:0]                 past_enable;
  logic [IRQ_SOURCES-1:0][IRQ_PRIO_W-1:0] past_prio;
  logic [ IRQ_PRIO_W-1:0]                 past_level;
  logic                                   expect_valid;
  logic [  IRQ_SRC_W-1:0]                 expect_source;

  always_ff @(posedge clk) begin
    if (rst) begin
      past_valid <= 1'b0;
    end else begin
      past_valid <= 1'b1;
    end
    past_quiet   <= reg_write || entry;
    past_pending <= pending;
    past_enable  <= enable;
    past_prio    <= prio;
    past_level   <= level;
  end

  always_comb begin
    logic [IRQ_PRIO_W-1:0] best;
    expect_valid  = 1'b0;
    expect_source = '0;
    best          = '0;
    for (int s = 0; s < IRQ_SOURCES; s++) begin
      if (past_pending[s] && past_enable[s] && past_prio[s] > past_level &&
          (!expect_valid || past_prio[s] > best)) begin
        expect_valid  = 1'b1;
        expect_source = IRQ_SRC_W'(s);
        best          = past_prio[s];
      end
    end
    if (past_quiet) expect_valid = 1'b0;
  end

  // --------------------------------------------------------------------------
  // Priority stack
  // --------------------------------------------------------------------------
  a_depth_bound :
  assert property (@(posedge clk) disable iff (rst) depth <= MAX_DEPTH && depth <= int'(level))
  else $error("stack depth %0d exceeds the bound or the level %0d", depth, level);

  a_level_top :
  assert property (@(posedge clk) disable iff (rst) level == top_bit)
  else $error("level %0d is not the highest active bit %0d", level, top_bit);

  a_stack_quiet :
  assert property (@(posedge clk) disable iff (rst) !entry && !pop |=> $stable(active))
  else $error("priority stack changed without an entry, a return or a reset");

  a_entry_raises :
  assert property (@(posedge clk) disable iff (rst) entry |=> level > $past(level))
  else $error("interrupt entry did not raise the level");

  a_entry_pop_apart :
  assert property (@(posedge clk) disable iff (rst) !(entry && pop))
  else $error("interrupt entry and return in one cycle");

  // --------------------------------------------------------------------------
  // Entry
  // --------------------------------------------------------------------------
  a_entry_offered :
  assert property (@(posedge clk) disable iff (rst)
      entry |-> irq_valid && entry_source == irq_source)
  else $error("entry of source %0d that the controller did not offer", entry_source);

  a_entry_spacing :
  assert property (@(posedge clk) disable iff (rst) entry |=> !entry)
  else $error("two interrupt entries in consecutive cycles");

  a_entry_ie :
  assert property (@(posedge clk) disable iff (rst) entry |-> ie)
  else $error("interrupt entry while STATUS.IE is 0");

  a_entry_stopped :
  assert property (@(posedge clk) disable iff (rst) entry |-> !stopped)
  else $error("interrupt entry in the fault state");

  // --------------------------------------------------------------------------
  // Selection, against the state of the previous cycle
  // --------------------------------------------------------------------------
  a_offer :
  assert property (@(posedge clk) disable iff (rst) past_valid |-> irq_valid == expect_valid)
  else $error("offer %0d, expected %0d from the registered state", irq_valid, expect_valid);

  a_offer_source :
  assert property (@(posedge clk) disable iff (rst)
      past_valid && irq_valid |-> irq_source == expect_source)
  else $error("source %0d offered, expected %0d", irq_source, expect_source);

endmodule
