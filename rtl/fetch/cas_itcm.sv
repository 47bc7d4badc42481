// ============================================================================
// cas_itcm.sv : instruction TCM macros and host port
// ============================================================================
module cas_itcm
  import cas_pkg::*;
  import cas_fetch_pkg::*;
(
    input  logic                                                     clk,
    input  logic                                                     rst,
    input  logic                                                     fetch_req,
    input  logic                  [ LINE_NUM_W-1:0]                  fetch_line,
    input  logic                                                     fetch_window,
    output logic                                                     fetch_gnt,
    output logic                  [            1:0][ITCM_LINE_W-1:0] fetch_data,
    output logic                                                     host_write,
    output logic                  [ITCM_ADDR_W-1:0]                  host_write_addr,
           cas_itcm_host_if.fetch                                    host
);

  localparam int WORD_SEL_W = 3;

  // --------------------------------------------------------------------------
  // Port arbitration
  // --------------------------------------------------------------------------
  logic host_turn;
  logic host_merge;
  logic host_take;

  assign host_take  = host.req && !host_merge && (!fetch_req || host_turn);
  assign fetch_gnt  = fetch_req && !host_merge && !host_take;
  assign host_write = host_merge;

  assign host.gnt   = (host_take && !host.we) || host_merge;

  always_ff @(posedge clk) begin
    if (rst) begin
      host_turn  <= 1'b0;
      host_merge <= 1'b0;
    end else begin
      host_merge <= host_take && host.we;
      if (host_take) begin
        host_turn <= 1'b0;
      end else if (fetch_gnt && host.req) begin
        host_turn <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Macro addresses
  // --------------------------------------------------------------------------
  logic [LINE_NUM_W-1:0] fetch_next;
  logic [LINE_NUM_W-1:0] even_line;
  logic [LINE_NUM_W-1:0] odd_line;
  logic [LINE_NUM_W-1:0] host_line;
  logic [WORD_SEL_W-1:0] host_word;

  assign fetch_next = fetch_line + LINE_NUM_W'(1);
  assign even_line  = fetch_line[0] ? fetch_next : fetch_line;
  assign odd_line   = fetch_line[0] ? fetch_line : fetch_next;
  assign host_line  = host.addr[ITCM_ADDR_W-1:5];
  assign host_word  = host.addr[4:2];

  logic unused_addr;
  assign unused_addr = ^{host.addr[1:0], even_line[0], odd_line[0]};

  logic [ITCM_MACROS-1:0]                  ce;
  logic [ITCM_MACROS-1:0]                  we;
  logic [ITCM_MACROS-1:0][MACRO_ROW_W-1:0] row;
  logic [ITCM_MACROS-1:0][ITCM_LINE_W-1:0] rdata;
  logic [ITCM_LINE_W-1:0]                  wdata;

  always_comb begin
    for (int m = 0; m < ITCM_MACROS; m++) begin
      ce[m]  = 1'b0;
      we[m]  = 1'b0;
      row[m] = '0;
    end
    if (host_take || host_merge) begin
      ce[{host_line[0], host_line[10:9]}]  = 1'b1;
      we[{host_line[0], host_line[10:9]}]  = host_merge;
      row[{host_line[0], host_line[10:9]}] = host_line[8:1];
    end else if (fetch_gnt) begin
      if (fetch_window || !fetch_line[0]) begin
        ce[{1'b0, even_line[10:9]}]  = 1'b1;
        row[{1'b0, even_line[10:9]}] = even_line[8:1];
      end
      if (fetch_window || fetch_line[0]) begin
        ce[{1'b1, odd_line[10:9]}]  = 1'b1;
        row[{1'b1, odd_line[10:9]}] = odd_line[8:1];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Macros
  // --------------------------------------------------------------------------
  for (genvar m = 0; m < ITCM_MACROS; m++) begin : g_macro
    cas_ram_sp #(
        .DEPTH(256),
        .WIDTH(ITCM_LINE_W)
    ) u_ram (
        .clk  (clk),
        .ce   (ce[m]),
        .we   (we[m]),
        .addr (row[m]),
        .wdata(wdata),
        .rdata(rdata[m])
    );
  end

  // --------------------------------------------------------------------------
  // Read data
  // --------------------------------------------------------------------------
  logic                   fetch_odd_q;
  logic [            1:0] even_macro_q;
  logic [            1:0] odd_macro_q;
  logic [            2:0] host_macro_q;
  logic [ WORD_SEL_W-1:0] host_word_q;
  logic [ITCM_ADDR_W-1:0] host_addr_q;
  logic                   host_read_q;
  logic [ITCM_LINE_W-1:0] even_data;
  logic [ITCM_LINE_W-1:0] odd_data;
  logic [ITCM_LINE_W-1:0] host_data;

  always_ff @(posedge clk) begin
    if (fetch_gnt) begin
      fetch_odd_q  <= fetch_line[0];
      even_macro_q <= even_line[10:9];
      odd_macro_q  <= odd_line[10:9];
    end
    if (host_take) begin
      host_macro_q <= {host_line[0], host_line[10:9]};
      host_word_q  <= host_word;
      host_addr_q  <= host.addr;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      host_read_q <= 1'b0;
    end else begin
      host_read_q <= host_take && !host.we;
    end
  end

  assign even_data       = rdata[{1'b0, even_macro_q}];
  assign odd_data        = rdata[{1'b1, odd_macro_q}];
  assign fetch_data[0]   = fetch_odd_q ? odd_data : even_data;
  assign fetch_data[1]   = fetch_odd_q ? even_data : odd_data;
  assign host_data       = rdata[host_macro_q];

  assign host_write_addr = host_addr_q;

  assign host.rvalid     = host_read_q;
  assign host.rdata      = host_data[host_word_q*32+:32];

  // --------------------------------------------------------------------------
  // Host write merge
  // --------------------------------------------------------------------------
  always_comb begin
    wdata = host_data;
    for (int b = 0; b < 4; b++) begin
      if (host.wstrb[b]) begin
        wdata[host_word_q*32+b*8+:8] = host.wdata[b*8+:8];
      end
    end
  end

endmodule
