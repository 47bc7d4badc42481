// ============================================================================
// cas_dtcm_ecc.sv : DTCM error registers, log and injection
// ============================================================================
module cas_dtcm_ecc
  import cas_pkg::*;
#(
    parameter int ROW_W = DTCM_ROW_W_M
) (
    input  logic                                                 clk,
    input  logic                                                 rst,
           cas_regbus_if.slave                                   ecc_rb,
    input  logic                                                 lock,
    input  ecc_half_t          [DTCM_BANKS-1:0][DTCM_HALVES-1:0] status,
    input  logic               [DTCM_BANKS-1:0][      ROW_W-1:0] status_row,
    input  logic               [DTCM_BANKS-1:0][    NUM_REQ-1:0] status_owner,
    input  logic               [   NUM_REQ-1:0]                  write_gnt,
    output ecc_cfg_t                                             cfg,
    output logic                                                 corrected,
    output logic                                                 uncorrectable,
    output logic                                                 pending
);

  localparam int HALVES = DTCM_HALVES;
  localparam int EVENTS = DTCM_BANKS * HALVES;
  localparam int EVENT_W = $clog2(EVENTS);
  localparam int REQ_W = $clog2(NUM_REQ);
  localparam int POP_W = $clog2(EVENTS + 1);
  localparam int BANK_W = $clog2(DTCM_BANKS);

  // --------------------------------------------------------------------------
  // Event stage
  // --------------------------------------------------------------------------
  // The half outcomes are registered once, so the log and the count add
  // nothing to the read-data cycle after the decoders.
  logic [EVENTS-1:0]                  hit_corrected;
  logic [EVENTS-1:0]                  hit_uncorrectable;
  logic [EVENTS-1:0][ECC_CHECK_W-1:0] event_syndrome_q;
  logic [EVENTS-1:0][      ROW_W-1:0] event_row_q;
  logic [EVENTS-1:0][      REQ_W-1:0] event_req_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      hit_corrected     <= '0;
      hit_uncorrectable <= '0;
    end else begin
      for (int b = 0; b < DTCM_BANKS; b++) begin
        for (int h = 0; h < HALVES; h++) begin
          hit_corrected[b*HALVES+h]     <= status[b][h].corrected;
          hit_uncorrectable[b*HALVES+h] <= status[b][h].uncorrectable;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < DTCM_BANKS; b++) begin
      for (int h = 0; h < HALVES; h++) begin
        if (status[b][h].corrected || status[b][h].uncorrectable) begin
          event_syndrome_q[b*HALVES+h] <= status[b][h].syndrome;
          event_row_q[b*HALVES+h]      <= status_row[b];
          event_req_q[b*HALVES+h]      <= owner_index(status_owner[b]);
        end
      end
    end
  end

  function automatic logic [REQ_W-1:0] owner_index(input logic [NUM_REQ-1:0] owner);
    owner_index = '0;
    for (int r = 0; r < NUM_REQ; r++) begin
      if (owner[r]) owner_index = REQ_W'(r);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Event to log
  // --------------------------------------------------------------------------
  // An uncorrectable half goes ahead of a corrected one, and then the lowest
  // bank and half.
  logic               any_corrected;
  logic               any_uncorrectable;
  logic [EVENT_W-1:0] pick;
  logic [  POP_W-1:0] corrected_count;

  always_comb begin
    any_corrected     = |hit_corrected;
    any_uncorrectable = |hit_uncorrectable;

    pick              = '0;
    for (int e = EVENTS - 1; e >= 0; e--) begin
      if (any_uncorrectable ? hit_uncorrectable[e] : hit_corrected[e]) begin
        pick = EVENT_W'(e);
      end
    end

    corrected_count = '0;
    for (int e = 0; e < EVENTS; e++) begin
      corrected_count += POP_W'(hit_corrected[e]);
    end
  end

  // --------------------------------------------------------------------------
  // Register access
  // --------------------------------------------------------------------------
  logic [11:0] offset;
  logic        known;
  logic        read_only;
  logic        locked;
  logic        write;

  assign offset = ecc_rb.addr[11:0];

  always_comb begin
    case (offset)
      SYS_ECC_CTRL, SYS_ECC_STATUS, SYS_ECC_COUNT, SYS_ECC_INJ_DATA, SYS_ECC_INJ_CTRL: begin
        known     = 1'b1;
        read_only = 1'b0;
      end
      SYS_ECC_ADDR, SYS_ECC_INFO: begin
        known     = 1'b1;
        read_only = 1'b1;
      end
      default: begin
        known     = 1'b0;
        read_only = 1'b0;
      end
    endcase
  end

  // The firmware owns the check and the injection once the MPU is locked
  assign locked = lock && ecc_rb.host &&
      (offset == SYS_ECC_CTRL || offset == SYS_ECC_INJ_DATA || offset == SYS_ECC_INJ_CTRL);

  assign ecc_rb.ready   = 1'b1;
  assign ecc_rb.err     = ecc_rb.req && (!known || (ecc_rb.we && (read_only || locked)));
  assign ecc_rb.promise = 1'b0;
  assign write          = ecc_rb.req && ecc_rb.we && ecc_rb.commit && !ecc_rb.err;

  // --------------------------------------------------------------------------
  // Control and injection
  // --------------------------------------------------------------------------
  logic                  check_q;
  logic                  arm_q;
  logic [     REQ_W-1:0] inject_req_q;
  logic [ECC_CODE_W-1:0] inject_mask_q;
  logic                  inject_used;

  assign inject_used = arm_q && write_gnt[inject_req_q];

  always_ff @(posedge clk) begin
    if (rst) begin
      check_q       <= 1'b0;
      arm_q         <= 1'b0;
      inject_req_q  <= '0;
      inject_mask_q <= '0;
    end else begin
      if (write && offset == SYS_ECC_CTRL) begin
        check_q <= ecc_rb.wdata[0];
      end

      if (write && offset == SYS_ECC_INJ_DATA) begin
        inject_mask_q[ECC_DATA_W-1:0] <= ecc_rb.wdata;
      end

      if (write && offset == SYS_ECC_INJ_CTRL) begin
        inject_mask_q[ECC_CODE_W-1:ECC_DATA_W] <= ecc_rb.wdata[ECC_CHECK_W-1:0];
        inject_req_q                           <= ecc_rb.wdata[9:8];
        arm_q                                  <= ecc_rb.wdata[16];
      end else if (inject_used) begin
        arm_q <= 1'b0;
      end
    end
  end

  assign cfg.check       = check_q;
  assign cfg.inject      = arm_q;
  assign cfg.inject_req  = inject_req_q;
  assign cfg.inject_mask = inject_mask_q;

  // --------------------------------------------------------------------------
  // Status, count and log
  // --------------------------------------------------------------------------
  // A new event in the cycle of a W1C stays set, and the log then takes it
  // as if the status had been clear.
  logic                   corrected_q;
  logic                   uncorrectable_q;
  logic                   clear_corrected;
  logic                   clear_uncorrectable;
  logic                   kept_corrected;
  logic                   kept_uncorrectable;
  logic                   log_load;
  logic [ECC_COUNT_W-1:0] count_q;
  logic [  ECC_COUNT_W:0] count_sum;
  logic [      ROW_W-1:0] log_row_q;
  logic [     BANK_W-1:0] log_bank_q;
  logic                   log_half_q;
  logic [ECC_CHECK_W-1:0] log_syndrome_q;
  logic [      REQ_W-1:0] log_req_q;
  logic                   log_kind_q;

  assign clear_corrected = write && offset == SYS_ECC_STATUS && ecc_rb.wdata[0];
  assign clear_uncorrectable = write && offset == SYS_ECC_STATUS && ecc_rb.wdata[1];
  assign kept_corrected = corrected_q && !clear_corrected;
  assign kept_uncorrectable = uncorrectable_q && !clear_uncorrectable;
  assign log_load = any_uncorrectable ? !kept_uncorrectable :
      (any_corrected && !kept_corrected && !kept_uncorrectable);
  assign count_sum = (ECC_COUNT_W + 1)'(count_q) + (ECC_COUNT_W + 1)'(corrected_count);

  always_ff @(posedge clk) begin
    if (rst) begin
      corrected_q     <= 1'b0;
      uncorrectable_q <= 1'b0;
      count_q         <= '0;
      log_row_q       <= '0;
      log_bank_q      <= '0;
      log_half_q      <= 1'b0;
      log_syndrome_q  <= '0;
      log_req_q       <= '0;
      log_kind_q      <= 1'b0;
    end else begin
      corrected_q     <= kept_corrected || any_corrected;
      uncorrectable_q <= kept_uncorrectable || any_uncorrectable;

      if (write && offset == SYS_ECC_COUNT) begin
        count_q <= '0;
      end else if (count_sum[ECC_COUNT_W]) begin
        count_q <= '1;
      end else begin
        count_q <= count_sum[ECC_COUNT_W-1:0];
      end

      if (log_load) begin
        log_row_q      <= event_row_q[pick];
        log_bank_q     <= BANK_W'(pick >> 1);
        log_half_q     <= pick[0];
        log_syndrome_q <= event_syndrome_q[pick];
        log_req_q      <= event_req_q[pick];
        log_kind_q     <= any_uncorrectable;
      end
    end
  end

  assign corrected     = any_corrected;
  assign uncorrectable = any_uncorrectable;
  assign pending       = corrected_q || uncorrectable_q;

  // --------------------------------------------------------------------------
  // Read data
  // --------------------------------------------------------------------------
  always_comb begin
    case (offset)
      SYS_ECC_CTRL: ecc_rb.rdata = {31'd0, check_q};
      SYS_ECC_STATUS: ecc_rb.rdata = {30'd0, uncorrectable_q, corrected_q};
      SYS_ECC_COUNT: ecc_rb.rdata = 32'(count_q);
      SYS_ECC_ADDR: ecc_rb.rdata = DTCM_BASE | 32'({log_row_q, log_bank_q, log_half_q, 2'b00});
      SYS_ECC_INFO: ecc_rb.rdata = {15'd0, log_kind_q, 6'd0, log_req_q, 1'b0, log_syndrome_q};
      SYS_ECC_INJ_DATA: ecc_rb.rdata = inject_mask_q[ECC_DATA_W-1:0];
      SYS_ECC_INJ_CTRL:
      ecc_rb.rdata = {
        15'd0, arm_q, 6'd0, inject_req_q, 1'b0, inject_mask_q[ECC_CODE_W-1:ECC_DATA_W]
      };
      default: ecc_rb.rdata = '0;
    endcase
  end

  // verilator lint_off UNUSEDSIGNAL
  // The page and drain fields are decoded by the bus arbiter
  logic unused_bus;
  assign unused_bus = ^{ecc_rb.addr[RB_ADDR_W-1:12], ecc_rb.addr[1:0], ecc_rb.priv, ecc_rb.drain};
  // verilator lint_on UNUSEDSIGNAL

endmodule
