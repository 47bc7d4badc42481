// ============================================================================
// cas_tb_ctl_if.sv : clock, reset and status pins seen by the bench
// ============================================================================
`timescale 1ns / 1ps

interface cas_tb_ctl_if;
  localparam int REQUESTERS = cas_pkg::NUM_REQ;

  logic                         clk;
  logic                         rst_n;
  logic   [          15:0]      irq;
  logic                         host_irq;
  logic                         halted;
  logic                         fault;
  logic   [          31:0]      fault_addr;
  logic   [          31:0]      fault_synd;
  longint                       cycle;

  // DTCM arbiter probes
  logic   [REQUESTERS-1:0][7:0] arb_wait;
  logic   [REQUESTERS-1:0]      arb_urgent;

  // Load-store DTCM ports, LS1 in bit 1: a request presented, and one granted
  logic   [           1:0]      ls_req;
  logic   [           1:0]      ls_gnt;

  // Line fetcher probes: a window read again for a line missing in the cache,
  // the first line of a window taken into the fetch queue, and a redirect or
  // restart of the line fetcher
  logic                         fetch_wait;
  logic   [          26:0]      fetch_wait_line;
  logic   [           1:0]      fetch_wait_lines;
  logic                         fetch_push;
  logic                         fetch_flush;
  logic   [          26:0]      fetch_push_line;

  // One bit of a DTCM macro word inverted at the next falling edge, a test
  // action on the SRAM model and never a port of the design
  logic                         flip_req;
  logic   [           2:0]      flip_bank;
  logic                         flip_half;
  logic   [          10:0]      flip_row;
  logic   [           5:0]      flip_bit;

  // One DTCM macro word as the SRAM model holds it, read by the bench to
  // compare the stored code words with the model's
  logic   [           2:0]      peek_bank;
  logic                         peek_half;
  logic   [          10:0]      peek_row;
  logic   [          38:0]      peek_word;
endinterface
