// ============================================================================
// cas_sys_pkg.sv : host port beat and response types
// ============================================================================
package cas_sys_pkg;

  // --------------------------------------------------------------------------
  // AXI encodings
  // --------------------------------------------------------------------------
  typedef enum logic [1:0] {
    RESP_OKAY   = 2'b00,
    RESP_EXOKAY = 2'b01,
    RESP_SLVERR = 2'b10,
    RESP_DECERR = 2'b11
  } axi_resp_e;

  typedef enum logic [1:0] {
    BURST_FIXED = 2'b00,
    BURST_INCR  = 2'b01,
    BURST_WRAP  = 2'b10,
    BURST_RSVD  = 2'b11
  } axi_burst_e;

  localparam int AXI_ID_W = 4;
  localparam int AXI_DATA_W = 32;
  localparam int AXI_STRB_W = AXI_DATA_W / 8;
  localparam int HOST_ADDR_W = 20;
  localparam int MAX_SIZE = 2;

  // --------------------------------------------------------------------------
  // One host beat on its way to a memory or the register bus
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic                   we;
    logic [HOST_ADDR_W-1:0] addr;
    logic [AXI_STRB_W-1:0]  lanes;
    logic [AXI_STRB_W-1:0]  strb;
    logic [AXI_DATA_W-1:0]  wdata;
    logic                   illegal;
    logic                   last;
    logic [AXI_ID_W-1:0]    id;
  } host_beat_t;

  typedef struct packed {
    logic                  we;
    axi_resp_e             resp;
    logic [AXI_DATA_W-1:0] rdata;
    logic                  last;
    logic [AXI_ID_W-1:0]   id;
  } host_done_t;

  // Worse of two responses, DECERR over SLVERR over OKAY
  function automatic axi_resp_e resp_merge(input axi_resp_e first, input axi_resp_e second);
    if (first == RESP_DECERR || second == RESP_DECERR) begin
      return RESP_DECERR;
    end
    if (first == RESP_SLVERR || second == RESP_SLVERR) begin
      return RESP_SLVERR;
    end
    return RESP_OKAY;
  endfunction

  // Byte lanes of a beat, as AXI assigns them for a narrow or unaligned start
  function automatic logic [AXI_STRB_W-1:0] beat_lanes(input logic [1:0] addr_low,
                                                       input logic [2:0] size);
    logic [AXI_STRB_W-1:0] container;
    logic [AXI_STRB_W-1:0] above_start;
    logic [           1:0] base;
    case (size)
      3'd0:    container = 4'b0001;
      3'd1:    container = 4'b0011;
      default: container = 4'b1111;
    endcase
    case (size)
      3'd0:    base = addr_low;
      3'd1:    base = {addr_low[1], 1'b0};
      default: base = 2'b00;
    endcase
    above_start = 4'b1111 << addr_low;
    return (container << base) & above_start;
  endfunction

endpackage
