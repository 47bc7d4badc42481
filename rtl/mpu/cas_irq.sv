// ============================================================================
// cas_irq.sv : interrupt sources, selection and priority stack
// ============================================================================
module cas_irq
  import cas_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst,
    input  logic [     IRQ_EXT-1:0] ext,
    input  logic [IRQ_CHANNELS-1:0] dma_done,
    input  logic [IRQ_CHANNELS-1:0] dma_err,
    input  logic                    doorbell,
    input  logic                    ecc,
    input  logic [            11:0] reg_offset,
    input  logic                    reg_write,
    input  logic [            31:0] reg_wdata,
    output logic                    reg_known,
    output logic                    reg_read_only,
    output logic [            31:0] reg_rdata,
    input  logic                    entry,
    input  logic                    pop,
    output logic                    irq_valid,
    output logic [   IRQ_SRC_W-1:0] irq_source,
    output logic                    nest_empty
);

  localparam int LEVELS = 2 ** IRQ_PRIO_W;
  localparam int LATCHED = IRQ_ECC - IRQ_EXT;
  localparam int PRIO_PER_REG = 32 / IRQ_PRIO_W;
  localparam int PRIO_REGS = (IRQ_SOURCES + PRIO_PER_REG - 1) / PRIO_PER_REG;
  localparam int TREE_LEAVES = 2 ** IRQ_SRC_W;
  localparam int DEPTH_LSB = 8;

  typedef struct packed {
    logic                  valid;
    logic [IRQ_PRIO_W-1:0] prio;
    logic [IRQ_SRC_W-1:0]  source;
  } candidate_t;

  // ==========================================================================
  // State
  // ==========================================================================
  logic [    LATCHED-1:0]                 latched_q;
  logic [IRQ_SOURCES-1:0]                 enable_q;
  logic [IRQ_SOURCES-1:0][IRQ_PRIO_W-1:0] prio_q;
  logic [     LEVELS-1:1]                 active_q;
  logic [ IRQ_PRIO_W-1:0]                 level_q;
  logic                                   sel_valid_q;
  logic [  IRQ_SRC_W-1:0]                 sel_source_q;
  logic [ IRQ_PRIO_W-1:0]                 sel_prio_q;
  logic                                   quiet_q;

  logic [IRQ_SOURCES-1:0]                 pending;

  // The ECC source follows the sticky bits of the error status, as a line does
  assign pending = {ecc, latched_q, ext};

  // ==========================================================================
  // Register page
  // ==========================================================================
  logic       on_prio;
  logic [1:0] prio_reg;

  assign on_prio = reg_offset[11:4] == IRQ_PRIO[11:4];
  assign prio_reg = reg_offset[3:2];
  assign reg_known     = reg_offset[1:0] == 2'b00 &&
      (reg_offset <= IRQ_ACTIVE || (on_prio && 32'(prio_reg) < PRIO_REGS));
  assign reg_read_only = reg_offset == IRQ_LEVEL || reg_offset == IRQ_ACTIVE;

  // --------------------------------------------------------------------------
  // Level and depth of the active bitmap
  // --------------------------------------------------------------------------
  function automatic logic [IRQ_PRIO_W-1:0] highest(input logic [LEVELS-1:1] bits);
    highest = '0;
    for (int p = 1; p < LEVELS; p++) begin
      if (bits[p]) highest = IRQ_PRIO_W'(p);
    end
  endfunction

  function automatic logic [IRQ_PRIO_W-1:0] count(input logic [LEVELS-1:1] bits);
    count = '0;
    for (int p = 1; p < LEVELS; p++) begin
      count = count + IRQ_PRIO_W'(bits[p]);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Read data
  // --------------------------------------------------------------------------
  logic [PRIO_REGS*32-1:0] prio_words;

  assign prio_words = (PRIO_REGS * 32)'(prio_q);

  always_comb begin
    reg_rdata = '0;
    case (reg_offset)
      IRQ_PENDING: reg_rdata[IRQ_SOURCES-1:0] = pending;
      IRQ_ENABLE:  reg_rdata[IRQ_SOURCES-1:0] = enable_q;
      IRQ_LEVEL: begin
        reg_rdata[IRQ_PRIO_W-1:0]        = level_q;
        reg_rdata[DEPTH_LSB+:IRQ_PRIO_W] = count(active_q);
      end
      IRQ_ACTIVE:  reg_rdata[LEVELS-1:1] = active_q;
      default: begin
        if (on_prio) reg_rdata = prio_words[32*prio_reg+:32];
      end
    endcase
  end

  // ==========================================================================
  // Sources
  // ==========================================================================
  logic [LATCHED-1:0] events;
  logic [LATCHED-1:0] clear;

  assign events = {doorbell, dma_err, dma_done};
  assign clear  = (reg_write && reg_offset == IRQ_PENDING) ? reg_wdata[IRQ_ECC-1:IRQ_EXT] : '0;

  // An event in the cycle of a clear wins
  always_ff @(posedge clk) begin
    if (rst) begin
      latched_q <= '0;
    end else begin
      latched_q <= (latched_q & ~clear) | events;
    end
  end

  // --------------------------------------------------------------------------
  // Enable and priority
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (rst) begin
      enable_q <= '0;
      prio_q   <= '0;
    end else if (reg_write) begin
      if (reg_offset == IRQ_ENABLE) enable_q <= reg_wdata[IRQ_SOURCES-1:0];
      if (on_prio) begin
        for (int k = 0; k < PRIO_PER_REG; k++) begin
          if (PRIO_PER_REG * 32'(prio_reg) + k < IRQ_SOURCES) begin
            prio_q[PRIO_PER_REG*prio_reg+k] <= reg_wdata[IRQ_PRIO_W*k+:IRQ_PRIO_W];
          end
        end
      end
    end
  end

  // ==========================================================================
  // Selection
  // ==========================================================================
  // The tree finds the highest priority among pending and enabled sources, and
  // the comparison with the level is made once on the winner. A source of
  // priority 0 can win the tree but never passes that comparison.
  candidate_t [2*TREE_LEAVES-1:1] node;
  candidate_t                     winner;

  always_comb begin
    for (int leaf = 0; leaf < TREE_LEAVES; leaf++) begin
      node[TREE_LEAVES+leaf] = '0;
      if (leaf < IRQ_SOURCES) begin
        node[TREE_LEAVES+leaf].valid  = pending[leaf] && enable_q[leaf];
        node[TREE_LEAVES+leaf].prio   = prio_q[leaf];
        node[TREE_LEAVES+leaf].source = IRQ_SRC_W'(leaf);
      end
    end
    // Lower index on the left, so the left child wins a tie
    for (int n = TREE_LEAVES - 1; n >= 1; n--) begin
      if (node[2*n].valid && (!node[2*n+1].valid || node[2*n].prio >= node[2*n+1].prio)) begin
        node[n] = node[2*n];
      end else begin
        node[n] = node[2*n+1];
      end
    end
    winner = node[1];
  end

  // No interrupt is offered in the cycle after a page write or an entry,
  // because the registered selection still reflects the state before them.
  always_ff @(posedge clk) begin
    if (rst) begin
      sel_valid_q  <= 1'b0;
      sel_source_q <= '0;
      sel_prio_q   <= '0;
      quiet_q      <= 1'b0;
    end else begin
      sel_valid_q  <= winner.valid && winner.prio > level_q;
      sel_source_q <= winner.source;
      sel_prio_q   <= winner.prio;
      quiet_q      <= reg_write || entry;
    end
  end

  assign irq_valid  = sel_valid_q && !quiet_q;
  assign irq_source = sel_source_q;

  // ==========================================================================
  // Priority stack
  // ==========================================================================
  // The saved levels and the current one are kept as one bitmap, because
  // every entry raises the level. The level register is a copy of its
  // highest bit, kept so that the selection compare starts from a flop.
  logic [LEVELS-1:1] active_d;

  always_comb begin
    active_d = active_q;
    if (entry) begin
      active_d[sel_prio_q] = 1'b1;
    end else if (pop) begin
      active_d[level_q] = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      active_q <= '0;
      level_q  <= '0;
    end else begin
      active_q <= active_d;
      level_q  <= highest(active_d);
    end
  end

  assign nest_empty = active_q == '0;

endmodule
