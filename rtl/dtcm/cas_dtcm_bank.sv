// ============================================================================
// cas_dtcm_bank.sv : one DTCM bank with SECDED and read-modify-write
// ============================================================================
module cas_dtcm_bank
  import cas_pkg::*;
#(
    parameter int ROW_W = DTCM_ROW_W_M
) (
    input  logic                                         clk,
    input  logic                                         rst,
    input  logic                                         access,
    input  logic      [      ROW_W-1:0]                  row,
    input  logic      [DTCM_HALVES-1:0]                  rd,
    input  logic      [            7:0]                  be,
    input  logic      [           63:0]                  wdata,
    input  logic                                         check,
    input  logic                                         inject,
    input  logic      [ ECC_CODE_W-1:0]                  inject_mask,
    input  logic                                         idle,
    input  logic      [    NUM_REQ-1:0][DTCM_HALVES-1:0] presented_write,
    input  logic      [    NUM_REQ-1:0][      ROW_W-1:0] presented_row,
    output logic                                         busy,
    output logic      [           63:0]                  rdata,
    output ecc_half_t [DTCM_HALVES-1:0]                  status,
    output logic      [      ROW_W-1:0]                  status_row
);

  // --------------------------------------------------------------------------
  // Macro geometry
  // --------------------------------------------------------------------------
  localparam int HALVES = DTCM_HALVES;
  localparam int HALF_W = ECC_DATA_W;
  localparam int HALF_BYTES = HALF_W / 8;
  localparam int MACRO_DEPTH = 2048;
  localparam int MACRO_W = ECC_CODE_W;
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);

  // --------------------------------------------------------------------------
  // Access kind
  // --------------------------------------------------------------------------
  // A read-modify-write reads the halves that keep old bytes and those a
  // merged load uses. A half that the request overwrites whole is never read,
  // so an error in it neither blocks the write nor is reported.
  logic [HALVES-1:0] half_full;
  logic [HALVES-1:0] half_partial;
  logic [HALVES-1:0] read_half;
  logic              write_any;
  logic              merge;
  logic              direct;

  always_comb begin
    for (int h = 0; h < HALVES; h++) begin
      half_full[h]    = &be[h*HALF_BYTES+:HALF_BYTES];
      half_partial[h] = |be[h*HALF_BYTES+:HALF_BYTES] && !half_full[h];
    end
    write_any = |be;
    merge     = write_any && (|rd || |half_partial);
    direct    = write_any && !merge;
    read_half = merge ? (rd | half_partial) : (write_any ? '0 : rd);
  end

  // --------------------------------------------------------------------------
  // Read-data cycle state
  // --------------------------------------------------------------------------
  logic                  pending_q;
  logic                  inject_q;
  logic                  check_q;
  logic [    HALVES-1:0] read_q;
  logic [     ROW_W-1:0] row_q;
  logic [           7:0] be_q;
  logic [          63:0] wdata_q;
  logic [ECC_CODE_W-1:0] inject_mask_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      pending_q <= 1'b0;
      inject_q  <= 1'b0;
      check_q   <= 1'b0;
      read_q    <= '0;
    end else begin
      pending_q <= access && merge;
      inject_q  <= access && merge && inject;
      check_q   <= check;
      read_q    <= access ? read_half : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (access) begin
      row_q <= row;
    end
    if (access && merge) begin
      be_q          <= be;
      wdata_q       <= wdata;
      inject_mask_q <= inject_mask;
    end
  end

  assign busy       = pending_q;
  assign status_row = row_q;

  // --------------------------------------------------------------------------
  // Decode at the macro output
  // --------------------------------------------------------------------------
  logic      [HALVES-1:0][MACRO_W-1:0] macro_rdata;
  logic      [HALVES-1:0][ HALF_W-1:0] decoded;
  logic      [HALVES-1:0][MACRO_W-1:0] fixed;
  logic      [HALVES-1:0][ HALF_W-1:0] good;
  ecc_half_t [HALVES-1:0]              found;

  for (genvar h = 0; h < HALVES; h++) begin : g_decode
    cas_ecc_dec u_dec (
        .code         (macro_rdata[h]),
        .data         (decoded[h]),
        .fixed        (fixed[h]),
        .syndrome     (found[h].syndrome),
        .corrected    (found[h].corrected),
        .uncorrectable(found[h].uncorrectable)
    );

    // With CHECK at 0 the stored bits pass unchanged and nothing is reported
    assign good[h]                 = check_q ? decoded[h] : macro_rdata[h][HALF_W-1:0];
    assign status[h].corrected     = check_q && read_q[h] && found[h].corrected;
    assign status[h].uncorrectable = check_q && read_q[h] && found[h].uncorrectable;
    assign status[h].syndrome      = found[h].syndrome;
    assign rdata[h*HALF_W+:HALF_W] = good[h];
  end

  // --------------------------------------------------------------------------
  // Merge of a read-modify-write
  // --------------------------------------------------------------------------
  // An uncorrectable half that keeps old bytes is left unwritten, so the
  // error stays visible to the next read.
  logic [HALVES-1:0]              merge_half;
  logic [HALVES-1:0]              merge_write;
  logic [HALVES-1:0][ HALF_W-1:0] merged;
  logic [HALVES-1:0][MACRO_W-1:0] merged_code;

  always_comb begin
    for (int h = 0; h < HALVES; h++) begin
      logic [HALF_BYTES-1:0] keep;
      keep = ~be_q[h*HALF_BYTES+:HALF_BYTES];
      for (int b = 0; b < HALF_BYTES; b++) begin
        merged[h][b*8+:8] = keep[b] ? good[h][b*8+:8] : wdata_q[(h*HALF_BYTES+b)*8+:8];
      end
      merge_half[h]  = pending_q && !(&keep);
      merge_write[h] = merge_half[h] && !(|keep && status[h].uncorrectable);
    end
  end

  // --------------------------------------------------------------------------
  // Encoders
  // --------------------------------------------------------------------------
  logic [HALVES-1:0][MACRO_W-1:0] direct_code;
  logic [HALVES-1:0][MACRO_W-1:0] direct_clean;
  logic [HALVES-1:0][MACRO_W-1:0] merged_clean;

  for (genvar h = 0; h < HALVES; h++) begin : g_encode
    cas_ecc_enc u_enc_direct (
        .data(wdata[h*HALF_W+:HALF_W]),
        .code(direct_clean[h])
    );

    cas_ecc_enc u_enc_merge (
        .data(merged[h]),
        .code(merged_clean[h])
    );

    assign direct_code[h] = direct_clean[h] ^ (inject ? inject_mask : '0);
    assign merged_code[h] = merged_clean[h] ^ (inject_q ? inject_mask_q : '0);
  end

  // --------------------------------------------------------------------------
  // Write-back of corrected halves
  // --------------------------------------------------------------------------
  // One entry per macro. It is written only in a cycle in which no requester
  // presents this bank and no read-modify-write holds it, so it never takes a
  // cycle from a requester, and only while CHECK is 1, so that the check off
  // leaves the stored bits alone. The newer data must win, so a write that a
  // requester presents to the entry's row cancels it, and one presented in the
  // loading cycle stops the load. The compares take the presented requests
  // and not the grant, which keeps them off the arbitration path, and a
  // presented write that waits costs only the write-back. The merge of a
  // read-modify-write cancels from its own registers.
  logic [HALVES-1:0]                   wb_valid_q;
  logic [HALVES-1:0][       ROW_W-1:0] wb_row_q;
  logic [HALVES-1:0][     MACRO_W-1:0] wb_code_q;
  logic [HALVES-1:0]                   wb_go;
  logic [HALVES-1:0]                   wb_load;
  logic [HALVES-1:0]                   wb_cancel;
  logic [HALVES-1:0]                   load_hit;
  logic [HALVES-1:0]                   held_hit;
  logic [HALVES-1:0]                   macro_ce;
  logic [HALVES-1:0]                   macro_we;
  logic [HALVES-1:0][MACRO_ADDR_W-1:0] macro_addr;
  logic [HALVES-1:0][     MACRO_W-1:0] macro_wdata;

  always_comb begin
    for (int h = 0; h < HALVES; h++) begin
      wb_go[h]    = wb_valid_q[h] && check && idle && !pending_q;
      load_hit[h] = 1'b0;
      held_hit[h] = merge_half[h] && row_q == wb_row_q[h];
      for (int r = 0; r < NUM_REQ; r++) begin
        load_hit[h] |= presented_write[r][h] && presented_row[r] == row_q;
        held_hit[h] |= presented_write[r][h] && presented_row[r] == wb_row_q[h];
      end
      wb_cancel[h] = wb_valid_q[h] && held_hit[h];
      wb_load[h]   = status[h].corrected && !merge_half[h] && !wb_valid_q[h] && !load_hit[h];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      wb_valid_q <= '0;
    end else begin
      for (int h = 0; h < HALVES; h++) begin
        if (wb_load[h]) begin
          wb_valid_q[h] <= 1'b1;
        end else if (wb_go[h] || wb_cancel[h]) begin
          wb_valid_q[h] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int h = 0; h < HALVES; h++) begin
      if (wb_load[h]) begin
        wb_row_q[h]  <= row_q;
        wb_code_q[h] <= fixed[h];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Macros
  // --------------------------------------------------------------------------
  // A write granted just before reset still completes its second cycle, because
  // the requester already saw its grant.
  always_comb begin
    for (int h = 0; h < HALVES; h++) begin
      if (pending_q) begin
        macro_ce[h]    = merge_write[h];
        macro_we[h]    = 1'b1;
        macro_addr[h]  = MACRO_ADDR_W'(row_q);
        macro_wdata[h] = merged_code[h];
      end else if (access && direct) begin
        macro_ce[h]    = half_full[h];
        macro_we[h]    = 1'b1;
        macro_addr[h]  = MACRO_ADDR_W'(row);
        macro_wdata[h] = direct_code[h];
      end else if (access) begin
        macro_ce[h]    = read_half[h];
        macro_we[h]    = 1'b0;
        macro_addr[h]  = MACRO_ADDR_W'(row);
        macro_wdata[h] = '0;
      end else begin
        macro_ce[h]    = wb_go[h];
        macro_we[h]    = 1'b1;
        macro_addr[h]  = MACRO_ADDR_W'(wb_row_q[h]);
        macro_wdata[h] = wb_code_q[h];
      end
    end
  end

  for (genvar h = 0; h < HALVES; h++) begin : g_half
    cas_ram_sp #(
        .DEPTH(MACRO_DEPTH),
        .WIDTH(MACRO_W)
    ) u_ram (
        .clk  (clk),
        .ce   (macro_ce[h]),
        .we   (macro_we[h]),
        .addr (macro_addr[h]),
        .wdata(macro_wdata[h]),
        .rdata(macro_rdata[h])
    );
  end

endmodule
