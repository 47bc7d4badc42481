// ============================================================================
// cas_host_access.sv : host beat decode, MPU check and issue
// ============================================================================
module cas_host_access
  import cas_pkg::*;
  import cas_sys_pkg::*;
#(
    parameter bit BUILD_M = 1'b1
) (
    input logic clk,
    input logic rst,

    // Beat stream from the AXI slave
    input  host_beat_t beat,
    input  logic       beat_valid,
    output logic       beat_ready,

    // Completed beats, in stream order
    output host_done_t done,
    output logic       done_valid,

    // MPU settings and their update handshake
    input  logic [DOMAIN_W-1:0] host_domain,
    input  logic                hold_check,
    output logic                mem_pending,

    // Targets
    cas_dtcm_if.requester dtcm_host,
    cas_itcm_host_if.host itcm_host,
    cas_mpu_if.requester  mpu_host,
    cas_regbus_if.master  host_rb
);

  localparam int ROW_W = BUILD_M ? DTCM_ROW_W_M : DTCM_ROW_W_N;
  localparam int BANK_LSB = 3;
  localparam int BANK_W = $clog2(DTCM_BANKS);
  localparam int ROW_LSB = BANK_LSB + BANK_W;
  localparam int DTCM_TOP_W = HOST_ADDR_W - ROW_LSB - ROW_W;

  typedef enum logic [1:0] {
    TARGET_NONE = 2'd0,
    TARGET_DTCM = 2'd1,
    TARGET_ITCM = 2'd2,
    TARGET_REG  = 2'd3
  } target_e;

  // --------------------------------------------------------------------------
  // Check stage
  // --------------------------------------------------------------------------
  host_beat_t check_beat;
  logic       check_valid;
  logic       check_advance;
  logic       issue_ready;

  assign check_advance = check_valid && !hold_check && issue_ready;
  assign beat_ready    = !check_valid || check_advance;

  always_ff @(posedge clk) begin
    if (rst) begin
      check_valid <= 1'b0;
    end else if (beat_ready) begin
      check_valid <= beat_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_ready && beat_valid) begin
      check_beat <= beat;
    end
  end

  // Region decode
  logic [3:0] region;
  logic [3:0] page;
  logic       is_dtcm;
  logic       is_itcm;
  logic       is_ctrl;
  logic       page_mapped;

  assign region  = check_beat.addr[HOST_ADDR_W-1 -: 4];
  assign page    = check_beat.addr[15:12];
  assign is_dtcm = (check_beat.addr[HOST_ADDR_W-1 -: DTCM_TOP_W] == '0);
  assign is_itcm = (region == ITCM_BASE[HOST_ADDR_W-1 -: 4]);

  always_comb begin
    case (page)
      PAGE_SYS, PAGE_DBG, PAGE_LOOP, PAGE_MPU, PAGE_TRAP, PAGE_IRQ, PAGE_DMA: page_mapped = 1'b1;
      default: page_mapped = 1'b0;
    endcase
  end

  assign is_ctrl = (region == CTRL_BASE[HOST_ADDR_W-1-:4]) && page_mapped;

  // Bytes touched and their span
  logic [AXI_STRB_W-1:0] bytes;
  logic                  no_access;
  logic [           1:0] first_lane;
  logic [           1:0] last_lane;

  assign bytes     = check_beat.we ? (check_beat.strb & check_beat.lanes) : check_beat.lanes;
  assign no_access = (bytes == '0);

  always_comb begin
    first_lane = 2'd3;
    for (int lane = AXI_STRB_W - 1; lane >= 0; lane--) begin
      if (bytes[lane]) begin
        first_lane = 2'(lane);
      end
    end
    last_lane = 2'd0;
    for (int lane = 0; lane < AXI_STRB_W; lane++) begin
      if (bytes[lane]) begin
        last_lane = 2'(lane);
      end
    end
  end

  // MPU lookup with host domain and user permissions
  assign mpu_host.valid = check_valid && (is_dtcm || is_itcm) && !check_beat.illegal && !no_access;
  assign mpu_host.addr_first = ADDR_W'({check_beat.addr[HOST_ADDR_W-1:2], first_lane});
  assign mpu_host.addr_last = ADDR_W'({check_beat.addr[HOST_ADDR_W-1:2], last_lane});
  assign mpu_host.window = 1'b0;
  assign mpu_host.access = check_beat.we ? MPU_WRITE : MPU_READ;
  assign mpu_host.priv = 1'b0;
  assign mpu_host.domain = host_domain;

  // Response and target
  axi_resp_e check_resp;
  target_e   check_target;

  always_comb begin
    check_resp   = RESP_OKAY;
    check_target = TARGET_NONE;
    if (check_beat.illegal) begin
      check_resp = RESP_SLVERR;
    end else if (no_access) begin
      check_resp = RESP_OKAY;
    end else if (!(is_dtcm || is_itcm || is_ctrl)) begin
      check_resp = RESP_DECERR;
    end else if ((is_dtcm || is_itcm) && !mpu_host.allow) begin
      check_resp = RESP_SLVERR;
    end else if (is_ctrl && check_beat.we && bytes != '1) begin
      check_resp = RESP_SLVERR;
    end else if (is_dtcm) begin
      check_target = TARGET_DTCM;
    end else if (is_itcm) begin
      check_target = TARGET_ITCM;
    end else begin
      check_target = TARGET_REG;
    end
  end

  // --------------------------------------------------------------------------
  // Issue stage
  // --------------------------------------------------------------------------
  logic                        issue_valid;
  target_e                     issue_target;
  logic                        issue_we;
  logic      [HOST_ADDR_W-1:0] issue_addr;
  logic      [ AXI_STRB_W-1:0] issue_bytes;
  logic      [ AXI_DATA_W-1:0] issue_wdata;
  axi_resp_e                   issue_resp;
  logic                        issue_last;
  logic      [   AXI_ID_W-1:0] issue_id;
  logic                        issue_wait_data;
  logic                        issue_done;

  assign issue_ready = !issue_valid || issue_done;

  always_ff @(posedge clk) begin
    if (rst) begin
      issue_valid <= 1'b0;
    end else if (issue_ready) begin
      issue_valid <= check_advance;
    end
  end

  always_ff @(posedge clk) begin
    if (check_advance) begin
      issue_target <= check_target;
      issue_we     <= check_beat.we;
      issue_addr   <= check_beat.addr;
      issue_bytes  <= bytes;
      issue_wdata  <= check_beat.wdata;
      issue_resp   <= check_resp;
      issue_last   <= check_beat.last;
      issue_id     <= check_beat.id;
    end
  end

  // A read leaves the issue stage only with its data, so completions stay in
  // order. A DTCM write of part of a half waits one cycle more, until its
  // read-modify-write has checked the old half.
  logic issue_partial;

  assign issue_partial = issue_we && issue_bytes != '1;

  always_ff @(posedge clk) begin
    if (rst) begin
      issue_wait_data <= 1'b0;
    end else if (issue_done) begin
      issue_wait_data <= 1'b0;
    end else if (issue_valid && (!issue_we || issue_partial) &&
                 ((issue_target == TARGET_DTCM && dtcm_host.gnt) ||
                  (issue_target == TARGET_ITCM && itcm_host.gnt && !issue_we))) begin
      issue_wait_data <= 1'b1;
    end
  end

  assign mem_pending = issue_valid && !issue_wait_data &&
      (issue_target == TARGET_DTCM || issue_target == TARGET_ITCM);

  // --------------------------------------------------------------------------
  // DTCM request, one bank word per beat
  // --------------------------------------------------------------------------
  logic [     BANK_W-1:0] bank;
  logic [ DTCM_BANKS-1:0] bank_onehot;
  logic [      ROW_W-1:0] row;
  logic [            7:0] word_be;
  logic [DTCM_HALVES-1:0] half;

  assign bank          = issue_addr[ROW_LSB-1:BANK_LSB];
  assign bank_onehot   = DTCM_BANKS'(1) << bank;
  assign row           = issue_addr[ROW_LSB+ROW_W-1:ROW_LSB];
  assign word_be       = issue_addr[2] ? {issue_bytes, 4'b0000} : {4'b0000, issue_bytes};
  assign half          = issue_addr[2] ? 2'b10 : 2'b01;

  assign dtcm_host.req = issue_valid && issue_target == TARGET_DTCM && !issue_wait_data;

  always_comb begin
    for (int b = 0; b < DTCM_BANKS; b++) begin
      dtcm_host.bank_sel[b] = bank_onehot[b];
      dtcm_host.row[b]      = row;
      dtcm_host.rd[b]       = (bank_onehot[b] && !issue_we) ? half : '0;
      dtcm_host.be[b]       = (bank_onehot[b] && issue_we) ? word_be : 8'h00;
      dtcm_host.wdata[b]    = {issue_wdata, issue_wdata};
    end
  end

  // --------------------------------------------------------------------------
  // ITCM request
  // --------------------------------------------------------------------------
  assign itcm_host.req   = issue_valid && issue_target == TARGET_ITCM && !issue_wait_data;
  assign itcm_host.we    = issue_we;
  assign itcm_host.addr  = {issue_addr[ITCM_ADDR_W-1:2], 2'b00};
  assign itcm_host.wdata = issue_wdata;
  assign itcm_host.wstrb = issue_bytes;

  // --------------------------------------------------------------------------
  // Register bus, host master
  // --------------------------------------------------------------------------
  assign host_rb.req     = issue_valid && issue_target == TARGET_REG;
  assign host_rb.we      = issue_we;
  assign host_rb.addr    = {issue_addr[RB_ADDR_W-1:2], 2'b00};
  assign host_rb.wdata   = issue_wdata;
  assign host_rb.priv    = 1'b1;
  assign host_rb.host    = 1'b1;
  assign host_rb.commit  = 1'b1;
  assign host_rb.drain   = 1'b0;

  // --------------------------------------------------------------------------
  // Completion
  // --------------------------------------------------------------------------
  logic [63:0] dtcm_word;
  logic        dtcm_error;

  assign dtcm_word  = dtcm_host.rdata[bank];
  assign dtcm_error = |(dtcm_host.rerr[bank] & half);

  always_comb begin
    issue_done = 1'b0;
    done.rdata = '0;
    done.resp  = issue_resp;
    case (issue_target)
      TARGET_NONE: begin
        issue_done = issue_valid;
      end
      TARGET_DTCM: begin
        issue_done = issue_valid && (issue_we && !issue_partial ? dtcm_host.gnt : issue_wait_data);
        done.rdata = issue_addr[2] ? dtcm_word[63:32] : dtcm_word[31:0];
        done.resp  = (issue_wait_data && dtcm_error) ? RESP_SLVERR : issue_resp;
      end
      TARGET_ITCM: begin
        issue_done = issue_valid &&
            (issue_we ? itcm_host.gnt : (issue_wait_data && itcm_host.rvalid));
        done.rdata = itcm_host.rdata;
      end
      TARGET_REG: begin
        issue_done = issue_valid && host_rb.ready;
        done.rdata = host_rb.err ? '0 : host_rb.rdata;
        done.resp  = host_rb.err ? RESP_SLVERR : RESP_OKAY;
      end
      default: ;
    endcase
    if (issue_we) begin
      done.rdata = '0;
    end
  end

  assign done_valid = issue_done;
  assign done.we    = issue_we;
  assign done.last  = issue_last;
  assign done.id    = issue_id;

  // Address bits above the DTCM and ITCM sizes are decoded in the check stage
  logic unused_addr;
  assign unused_addr = ^{issue_addr[HOST_ADDR_W-1:ITCM_ADDR_W], issue_addr[1:0]};

endmodule
