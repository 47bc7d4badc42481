// ============================================================================
// cas_tb_dut.sv : design of either build, clock and probes
// ============================================================================
`timescale 1ns / 1ps

module cas_tb_dut #(
    parameter int HALF_PERIOD = 5
) (
    cas_tb_ctl_if ctl,
    cas_tb_axi_if axi,
    cas_tb_dma_if dma,
    output cas_pkg::trace_t trace,
    output logic dma_busy
);

  // --------------------------------------------------------------------------
  // Design
  // --------------------------------------------------------------------------
`ifdef CAS_TB_BUILD_N
  localparam int ROW_W = cas_pkg::DTCM_ROW_W_N;
`else
  localparam int ROW_W = cas_pkg::DTCM_ROW_W_M;
`endif

`ifdef CAS_TB_BUILD_N
  cas_top_n dut (
      .clk          (ctl.clk),
      .rst_n        (ctl.rst_n),
      .s_axi_awid   (axi.awid),
      .s_axi_awaddr (axi.awaddr),
      .s_axi_awlen  (axi.awlen),
      .s_axi_awsize (axi.awsize),
      .s_axi_awburst(axi.awburst),
      .s_axi_awvalid(axi.awvalid),
      .s_axi_awready(axi.awready),
      .s_axi_wdata  (axi.wdata),
      .s_axi_wstrb  (axi.wstrb),
      .s_axi_wlast  (axi.wlast),
      .s_axi_wvalid (axi.wvalid),
      .s_axi_wready (axi.wready),
      .s_axi_bid    (axi.bid),
      .s_axi_bresp  (axi.bresp),
      .s_axi_bvalid (axi.bvalid),
      .s_axi_bready (axi.bready),
      .s_axi_arid   (axi.arid),
      .s_axi_araddr (axi.araddr),
      .s_axi_arlen  (axi.arlen),
      .s_axi_arsize (axi.arsize),
      .s_axi_arburst(axi.arburst),
      .s_axi_arvalid(axi.arvalid),
      .s_axi_arready(axi.arready),
      .s_axi_rid    (axi.rid),
      .s_axi_rdata  (axi.rdata),
      .s_axi_rresp  (axi.rresp),
      .s_axi_rlast  (axi.rlast),
      .s_axi_rvalid (axi.rvalid),
      .s_axi_rready (axi.rready),
      .irq          (ctl.irq),
      .m_ahb_haddr  (dma.haddr),
      .m_ahb_htrans (dma.htrans),
      .m_ahb_hwrite (dma.hwrite),
      .m_ahb_hsize  (dma.hsize),
      .m_ahb_hburst (dma.hburst),
      .m_ahb_hprot  (dma.hprot),
      .m_ahb_hwdata (dma.hwdata),
      .m_ahb_hrdata (dma.hrdata),
      .m_ahb_hready (dma.hready),
      .m_ahb_hresp  (dma.hresp),
      .host_irq     (ctl.host_irq),
      .halted       (ctl.halted),
      .fault        (ctl.fault),
      .fault_addr   (ctl.fault_addr),
      .fault_synd   (ctl.fault_synd)
  );
`else
  cas_top_m dut (
      .clk          (ctl.clk),
      .rst_n        (ctl.rst_n),
      .s_axi_awid   (axi.awid),
      .s_axi_awaddr (axi.awaddr),
      .s_axi_awlen  (axi.awlen),
      .s_axi_awsize (axi.awsize),
      .s_axi_awburst(axi.awburst),
      .s_axi_awvalid(axi.awvalid),
      .s_axi_awready(axi.awready),
      .s_axi_wdata  (axi.wdata),
      .s_axi_wstrb  (axi.wstrb),
      .s_axi_wlast  (axi.wlast),
      .s_axi_wvalid (axi.wvalid),
      .s_axi_wready (axi.wready),
      .s_axi_bid    (axi.bid),
      .s_axi_bresp  (axi.bresp),
      .s_axi_bvalid (axi.bvalid),
      .s_axi_bready (axi.bready),
      .s_axi_arid   (axi.arid),
      .s_axi_araddr (axi.araddr),
      .s_axi_arlen  (axi.arlen),
      .s_axi_arsize (axi.arsize),
      .s_axi_arburst(axi.arburst),
      .s_axi_arvalid(axi.arvalid),
      .s_axi_arready(axi.arready),
      .s_axi_rid    (axi.rid),
      .s_axi_rdata  (axi.rdata),
      .s_axi_rresp  (axi.rresp),
      .s_axi_rlast  (axi.rlast),
      .s_axi_rvalid (axi.rvalid),
      .s_axi_rready (axi.rready),
      .irq          (ctl.irq),
      .m_axi_awid   (dma.awid),
      .m_axi_awaddr (dma.awaddr),
      .m_axi_awlen  (dma.awlen),
      .m_axi_awsize (dma.awsize),
      .m_axi_awburst(dma.awburst),
      .m_axi_awprot (dma.awprot),
      .m_axi_awvalid(dma.awvalid),
      .m_axi_awready(dma.awready),
      .m_axi_wdata  (dma.wdata),
      .m_axi_wstrb  (dma.wstrb),
      .m_axi_wlast  (dma.wlast),
      .m_axi_wvalid (dma.wvalid),
      .m_axi_wready (dma.wready),
      .m_axi_bid    (dma.bid),
      .m_axi_bresp  (dma.bresp),
      .m_axi_bvalid (dma.bvalid),
      .m_axi_bready (dma.bready),
      .m_axi_arid   (dma.arid),
      .m_axi_araddr (dma.araddr),
      .m_axi_arlen  (dma.arlen),
      .m_axi_arsize (dma.arsize),
      .m_axi_arburst(dma.arburst),
      .m_axi_arprot (dma.arprot),
      .m_axi_arvalid(dma.arvalid),
      .m_axi_arready(dma.arready),
      .m_axi_rid    (dma.rid),
      .m_axi_rdata  (dma.rdata),
      .m_axi_rresp  (dma.rresp),
      .m_axi_rlast  (dma.rlast),
      .m_axi_rvalid (dma.rvalid),
      .m_axi_rready (dma.rready),
      .host_irq     (ctl.host_irq),
      .halted       (ctl.halted),
      .fault        (ctl.fault),
      .fault_addr   (ctl.fault_addr),
      .fault_synd   (ctl.fault_synd)
  );
`endif

  // --------------------------------------------------------------------------
  // Probes
  // --------------------------------------------------------------------------
  // A synthesized netlist has none of these nets (CAS_TB_GATE), so the probes
  // are tied off and the tests judge the design at its ports alone.
`ifdef CAS_TB_GATE
  assign trace          = '0;
  assign ctl.arb_wait   = '0;
  assign ctl.arb_urgent = '0;
  assign ctl.ls_req     = '0;
  assign ctl.ls_gnt     = '0;
  assign ctl.fetch_wait = 1'b0;
  assign ctl.fetch_wait_line = '0;
  assign ctl.fetch_wait_lines = '0;
  assign ctl.fetch_push = 1'b0;
  assign ctl.fetch_flush = 1'b0;
  assign ctl.fetch_push_line = '0;
`else
  assign trace          = dut.u_dsp.u_core.trace;
  assign ctl.arb_wait   = dut.u_dsp.u_dtcm.wait_cycles;
  assign ctl.arb_urgent = dut.u_dsp.u_dtcm.urgent;
  assign ctl.ls_req = {dut.u_dsp.dtcm_ls1.req, dut.u_dsp.dtcm_ls0.req};
  assign ctl.ls_gnt = {
    dut.u_dsp.dtcm_ls1.req && dut.u_dsp.dtcm_ls1.gnt, dut.u_dsp.dtcm_ls0.req && dut.u_dsp.dtcm_ls0.gnt
  };
  assign ctl.fetch_wait = dut.u_dsp.u_core.u_fetch.u_line.f2_wait;
  assign ctl.fetch_wait_line = dut.u_dsp.u_core.u_fetch.u_line.f2_pc[31:5];
  assign ctl.fetch_wait_lines = dut.u_dsp.u_core.u_fetch.u_line.f2_wait_lines;
  assign ctl.fetch_push = dut.u_dsp.u_core.u_fetch.u_line.push_valid[0];
  assign ctl.fetch_flush = dut.u_dsp.u_core.u_fetch.u_line.redirect ||
      dut.u_dsp.u_core.u_fetch.u_line.restart || dut.u_dsp.u_core.u_fetch.u_line.park;
  assign ctl.fetch_push_line = dut.u_dsp.u_core.u_fetch.u_line.push_entry[0].line;
`endif

  // The arbiter monitor needs the requester ports, which a netlist lacks
`ifndef CAS_TB_GATE
  // DTCM requester ports, in the order of cas_pkg::REQ_LS0 to REQ_HOST
  localparam int REQUESTERS = cas_pkg::NUM_REQ;
  localparam int BANKS = cas_pkg::DTCM_BANKS;

  logic [REQUESTERS-1:0]                        arb_req;
  logic [REQUESTERS-1:0][BANKS-1:0]             arb_bank_sel;
  logic [REQUESTERS-1:0][BANKS-1:0][ROW_W-1:0]  arb_row;
  logic [REQUESTERS-1:0][BANKS-1:0][1:0]        arb_rd;
  logic [REQUESTERS-1:0][BANKS-1:0][      7:0]  arb_be;
  logic [REQUESTERS-1:0][BANKS-1:0][     63:0]  arb_wdata;
  logic [REQUESTERS-1:0]                        arb_gnt;

  assign arb_req = {
    dut.u_dsp.dtcm_host.req, dut.u_dsp.dtcm_dma.req, dut.u_dsp.dtcm_ls1.req, dut.u_dsp.dtcm_ls0.req
  };
  assign arb_bank_sel = {
    dut.u_dsp.dtcm_host.bank_sel,
    dut.u_dsp.dtcm_dma.bank_sel,
    dut.u_dsp.dtcm_ls1.bank_sel,
    dut.u_dsp.dtcm_ls0.bank_sel
  };
  assign arb_row = {
    dut.u_dsp.dtcm_host.row, dut.u_dsp.dtcm_dma.row, dut.u_dsp.dtcm_ls1.row, dut.u_dsp.dtcm_ls0.row
  };
  assign arb_rd = {
    dut.u_dsp.dtcm_host.rd, dut.u_dsp.dtcm_dma.rd, dut.u_dsp.dtcm_ls1.rd, dut.u_dsp.dtcm_ls0.rd
  };
  assign arb_be = {
    dut.u_dsp.dtcm_host.be, dut.u_dsp.dtcm_dma.be, dut.u_dsp.dtcm_ls1.be, dut.u_dsp.dtcm_ls0.be
  };
  assign arb_wdata = {
    dut.u_dsp.dtcm_host.wdata,
    dut.u_dsp.dtcm_dma.wdata,
    dut.u_dsp.dtcm_ls1.wdata,
    dut.u_dsp.dtcm_ls0.wdata
  };
  assign arb_gnt = {
    dut.u_dsp.dtcm_host.gnt, dut.u_dsp.dtcm_dma.gnt, dut.u_dsp.dtcm_ls1.gnt, dut.u_dsp.dtcm_ls0.gnt
  };

  // The EX3 load of the core and the channel held in the request stage of
  // the DMA requester are the only internal signals the monitor reads.
  cas_tb_arbmon #(
      .ROW_W(ROW_W)
  ) u_arbmon (
      .clk     (ctl.clk),
      .rst_n   (ctl.rst_n),
      .core_rst(dut.u_dsp.core_rst),
      .req     (arb_req),
      .bank_sel(arb_bank_sel),
      .row     (arb_row),
      .rd      (arb_rd),
      .be      (arb_be),
      .wdata   (arb_wdata),
      .gnt     (arb_gnt),
      .ls_enter(dut.u_dsp.u_core.u_lsu.ex3_load),
      .dma_chan(dut.u_dsp.u_dma.u_tcm.s2_chan_q)
  );
`endif

`ifdef CAS_TB_BUILD_N
  assign dma_busy = (dma.htrans !== 2'b00);
`else
  assign dma_busy = (dma.awvalid !== 1'b0) || (dma.wvalid !== 1'b0) || (dma.arvalid !== 1'b0);
`endif

  // --------------------------------------------------------------------------
  // Clock and cycle count
  // --------------------------------------------------------------------------
  initial begin
    ctl.clk = 1'b0;
    forever #(HALF_PERIOD) ctl.clk = !ctl.clk;
  end

  // --------------------------------------------------------------------------
  // Bit flips in the DTCM macro models
  // --------------------------------------------------------------------------
  // The flip lands between two rising edges, so it never meets a macro write
  // in the same step. A netlist holds its macros under other names.
`ifndef CAS_TB_GATE
  for (genvar b = 0; b < cas_pkg::DTCM_BANKS; b++) begin : g_flip_bank
    for (genvar h = 0; h < cas_pkg::DTCM_HALVES; h++) begin : g_flip_half
      always @(negedge ctl.clk) begin
        if (ctl.flip_req === 1'b1 && ctl.flip_bank == 3'(b) && ctl.flip_half == 1'(h)) begin
          dut.u_dsp.u_dtcm.g_bank[b].u_bank.g_half[h].u_ram.mem[ctl.flip_row][ctl.flip_bit] ^=
              1'b1;
        end
      end
    end
  end

  logic [38:0] peek_words[cas_pkg::DTCM_BANKS][cas_pkg::DTCM_HALVES];
  for (genvar b = 0; b < cas_pkg::DTCM_BANKS; b++) begin : g_peek_bank
    for (genvar h = 0; h < cas_pkg::DTCM_HALVES; h++) begin : g_peek_half
      assign peek_words[b][h] = dut.u_dsp.u_dtcm.g_bank[b].u_bank.g_half[h].u_ram.mem[ctl.peek_row];
    end
  end
  assign ctl.peek_word = peek_words[ctl.peek_bank][ctl.peek_half];
`else
  assign ctl.peek_word = 'x;
`endif

  initial ctl.cycle = 0;
  always @(posedge ctl.clk) ctl.cycle <= ctl.cycle + 1;

endmodule
