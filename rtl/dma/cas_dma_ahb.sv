// ============================================================================
// cas_dma_ahb.sv : system-bus port to AHB5 32-bit master
// ============================================================================
module cas_dma_ahb
  import cas_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst,
           cas_sysbus_if.slave              sysbus,
    output logic               [ADDR_W-1:0] m_ahb_haddr,
    output logic               [       1:0] m_ahb_htrans,
    output logic                            m_ahb_hwrite,
    output logic               [       2:0] m_ahb_hsize,
    output logic               [       2:0] m_ahb_hburst,
    output logic               [       3:0] m_ahb_hprot,
    output logic               [      31:0] m_ahb_hwdata,
    input  logic               [      31:0] m_ahb_hrdata,
    input  logic                            m_ahb_hready,
    input  logic                            m_ahb_hresp
);

  localparam logic [1:0] TRANS_IDLE = 2'b00;
  localparam logic [1:0] TRANS_NONSEQ = 2'b10;
  localparam logic [1:0] TRANS_SEQ = 2'b11;
  localparam logic [2:0] SIZE_32 = 3'b010;
  localparam logic [2:0] BURST_INCR = 3'b001;
  localparam logic [2:0] BURST_INCR8 = 3'b101;
  localparam int BEAT_W = 4;

  // --------------------------------------------------------------------------
  // Burst state
  // --------------------------------------------------------------------------
  logic              busy_q;
  logic              write_q;
  logic [SYS_ID_W-1:0] id_q;
  logic [       2:0] prot_q;
  logic [ADDR_W-1:0] base_q;
  logic [BEAT_W-1:0] last_beat_q;
  logic              addr_active_q;
  logic [BEAT_W-1:0] addr_beat_q;
  logic              data_active_q;
  logic [BEAT_W-1:0] data_beat_q;
  logic              err_q;
  logic              flush_q;
  logic [      31:0] low_half_q;
  logic              prefer_write_q;
  logic              wait_data_q;

  logic              take_read;
  logic              take_write;
  logic              data_done;
  logic              burst_done;
  logic              data_err;
  logic              err_first;
  logic              word_done;
  logic              flush_last;

  // A refill goes ahead of the next DMA burst, read or write
  logic refill_waits;

  assign refill_waits = sysbus.ar_valid && sysbus.ar_id == SYS_ID_REFILL;
  assign take_write = !rst && !busy_q && sysbus.aw_valid && !refill_waits &&
      (prefer_write_q || !sysbus.ar_valid);
  assign take_read = !rst && !busy_q && sysbus.ar_valid && !take_write;

  assign sysbus.ar_ready = take_read;
  assign sysbus.aw_ready = take_write;

  assign data_done = data_active_q && m_ahb_hready;
  assign data_err = data_done && m_ahb_hresp;
  assign err_first = data_active_q && !m_ahb_hready && m_ahb_hresp;
  assign word_done = data_done && data_beat_q[0];

  // An ERROR ends the burst. The transfer already in its address phase is
  // cancelled by driving IDLE in the second cycle of the response, and the
  // write words not yet sent are taken from the engine without a transfer.
  assign flush_last = flush_q && sysbus.w_valid && sysbus.w_last;
  assign burst_done = write_q ? (word_done && sysbus.w_last) || flush_last :
      data_done && (data_beat_q == last_beat_q || m_ahb_hresp);

  // --------------------------------------------------------------------------
  // Address phase
  // --------------------------------------------------------------------------
  assign m_ahb_haddr = base_q + (ADDR_W'(addr_beat_q) << 2);
  assign m_ahb_htrans = !addr_active_q ? TRANS_IDLE :
      (addr_beat_q == '0) ? TRANS_NONSEQ : TRANS_SEQ;
  assign m_ahb_hwrite = write_q;
  assign m_ahb_hsize = SIZE_32;
  // A refill is one line of eight words, and HPROT[0] tells data from an opcode
  assign m_ahb_hburst = (id_q == SYS_ID_REFILL) ? BURST_INCR8 : BURST_INCR;
  assign m_ahb_hprot = {2'b00, prot_q[0], !prot_q[2]};

  logic unused_prot;
  assign unused_prot = prot_q[1];

  always_ff @(posedge clk) begin
    if (rst) begin
      busy_q         <= 1'b0;
      write_q        <= 1'b0;
      id_q           <= '0;
      prot_q         <= '0;
      base_q         <= '0;
      last_beat_q    <= '0;
      addr_active_q  <= 1'b0;
      addr_beat_q    <= '0;
      data_active_q  <= 1'b0;
      data_beat_q    <= '0;
      err_q          <= 1'b0;
      flush_q        <= 1'b0;
      prefer_write_q <= 1'b0;
      wait_data_q    <= 1'b0;
    end else begin
      if (take_read || take_write) begin
        busy_q         <= 1'b1;
        write_q        <= take_write;
        id_q           <= take_write ? sysbus.aw_id : sysbus.ar_id;
        prot_q         <= take_write ? sysbus.aw_prot : sysbus.ar_prot;
        base_q         <= take_write ? sysbus.aw_addr : sysbus.ar_addr;
        last_beat_q    <= {take_write ? sysbus.aw_len : sysbus.ar_len, 1'b1};
        addr_active_q  <= !take_write;
        wait_data_q    <= take_write;
        addr_beat_q    <= '0;
        err_q          <= 1'b0;
        flush_q        <= 1'b0;
        prefer_write_q <= !take_write;
      end else if (wait_data_q) begin
        // A write starts once its first data beat is there. The engine then
        // keeps the following beats ready faster than the bus takes them.
        if (sysbus.w_valid) begin
          wait_data_q   <= 1'b0;
          addr_active_q <= 1'b1;
        end
      end else begin
        if (m_ahb_hready) begin
          data_active_q <= addr_active_q;
          data_beat_q   <= addr_beat_q;
          if (addr_active_q) begin
            addr_active_q <= addr_beat_q != last_beat_q;
            addr_beat_q   <= addr_beat_q + BEAT_W'(1);
          end
        end
        if (err_first) begin
          addr_active_q <= 1'b0;
        end
        if (data_err) begin
          err_q   <= 1'b1;
          flush_q <= write_q && !(word_done && sysbus.w_last);
        end
        if (burst_done) begin
          busy_q  <= 1'b0;
          flush_q <= 1'b0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Data phase
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (data_done && !data_beat_q[0]) begin
      low_half_q <= m_ahb_hrdata;
    end
  end

  assign m_ahb_hwdata = data_beat_q[0] ? sysbus.w_data[63:32] : sysbus.w_data[31:0];
  assign sysbus.w_ready = !rst && write_q && (word_done || flush_q);

  // A read that fails on a low half ends there with one word marked in error
  assign sysbus.r_valid = !rst && !write_q && data_done && (data_beat_q[0] || m_ahb_hresp);
  assign sysbus.r_id = id_q;
  assign sysbus.r_data = {m_ahb_hrdata, low_half_q};
  assign sysbus.r_last = burst_done;
  assign sysbus.r_err = m_ahb_hresp;

  assign sysbus.b_valid = !rst && write_q && burst_done;
  assign sysbus.b_id = id_q;
  assign sysbus.b_err = err_q || (data_done && m_ahb_hresp);

  // A taken burst counts as checked but not performed until its last beat,
  // so an MPU write waits for it
  assign sysbus.held = busy_q;

endmodule
