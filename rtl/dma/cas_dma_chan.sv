// ============================================================================
// cas_dma_chan.sv : one DMA channel, descriptor walk and bursts
// ============================================================================
module cas_dma_chan
  import cas_pkg::*;
  import cas_dma_pkg::*;
#(
    parameter int              ROW_W = DTCM_ROW_W_M,
    parameter logic [CH_W-1:0] CHAN  = '0
) (
    input  logic                    clk,
    input  logic                    rst,
    input  logic                    start,
    input  logic                    abort,
    input  logic       [ADDR_W-1:0] desc_ptr,
    input  dma_event_t              tcm_event,
    input  dma_event_t              read_event,
    input  dma_event_t              write_event,
    // The buffer address is for the staging array only
    /* verilator lint_off UNUSEDSIGNAL */
    input  dma_ret_t                ret,
    /* verilator lint_on UNUSEDSIGNAL */
    output dma_op_t                 desc_op,
    input  logic                    desc_take,
    output dma_burst_t              burst,
    output logic                    dir,
    input  logic                    burst_take,
    input  logic                    quiet,
    output logic                    stop,
    output logic                    busy,
    output logic                    done_flag,
    output logic                    error_flag,
    output dma_cause_e              cause,
    output logic       [ADDR_W-1:0] cur_desc,
    output logic       [ADDR_W-1:0] err_addr,
    output logic                    done_pulse,
    output logic                    err_pulse
);

  localparam int TCM_SIZE_W = ROW_W + 6;
  localparam logic [ADDR_W:0] TCM_SIZE = (ADDR_W + 1)'(1) << TCM_SIZE_W;
  localparam logic [ADDR_W-1:0] DESC_LAST_OFFSET = ADDR_W'(DESC_BYTES - 1);
  localparam int WORDS_W = ADDR_W - 3;

  typedef enum logic [2:0] {
    ST_IDLE   = 3'd0,
    ST_FETCH  = 3'd1,
    ST_DECODE = 3'd2,
    ST_CHECK  = 3'd3,
    ST_BURST  = 3'd4,
    ST_WAIT   = 3'd5,
    ST_STOP   = 3'd6,
    ST_RANGE  = 3'd7
  } state_e;

  state_e                            state_q;
  logic       [DESC_WORDS-1:0][63:0] desc_q;
  logic       [ DESC_WORD_W:0]       issued_q;
  logic       [ DESC_WORD_W:0]       received_q;
  logic       [    ADDR_W-1:0]       cur_desc_q;
  logic                              done_q;
  logic                              error_q;
  dma_cause_e                        cause_q;
  logic       [    ADDR_W-1:0]       err_addr_q;

  // Walk state
  logic       [    ADDR_W-1:0]       src_row_q;
  logic       [    ADDR_W-1:0]       dst_row_q;
  logic       [    ADDR_W-1:0]       src_q;
  logic       [    ADDR_W-1:0]       dst_q;
  logic       [   WORDS_W-1:0]       words_q;
  logic       [    ROWS_W-1:0]       rows_q;

  // --------------------------------------------------------------------------
  // Descriptor fields
  // --------------------------------------------------------------------------
  logic       [    ADDR_W-1:0]       d_src;
  logic       [    ADDR_W-1:0]       d_dst;
  logic       [    ADDR_W-1:0]       d_len;
  logic       [    ROWS_W-1:0]       d_rows;
  logic       [    ADDR_W-1:0]       d_src_stride;
  logic       [    ADDR_W-1:0]       d_dst_stride;
  logic       [          31:0]       d_ctrl;
  logic       [    ADDR_W-1:0]       d_next;

  assign d_src        = desc_q[0][31:0];
  assign d_dst        = desc_q[0][63:32];
  assign d_len        = desc_q[1][31:0];
  assign d_rows       = desc_q[1][32+:ROWS_W];
  assign d_src_stride = desc_q[2][31:0];
  assign d_dst_stride = desc_q[2][63:32];
  assign d_ctrl       = desc_q[3][31:0];
  assign d_next       = desc_q[3][63:32];
  assign dir          = d_ctrl[CTRL_DIR];

  // --------------------------------------------------------------------------
  // Descriptor checks
  // --------------------------------------------------------------------------
  logic [ADDR_W:0] desc_end;
  logic            ptr_bad;
  logic            format_bad;

  assign desc_end = {1'b0, cur_desc_q} + {1'b0, DESC_LAST_OFFSET};
  assign ptr_bad = cur_desc_q[2:0] != '0 || desc_end >= TCM_SIZE;
  assign format_bad = d_src[2:0] != '0 || d_dst[2:0] != '0 || d_len[2:0] != '0 ||
      d_src_stride[2:0] != '0 || d_dst_stride[2:0] != '0 || d_len == '0 || d_rows == '0;

  // Row range, taken row by row as the walk reaches each row
  logic [ADDR_W-1:0] tcm_row;
  logic [ADDR_W-1:0] sys_row;
  logic [  ADDR_W:0] tcm_row_end;
  logic [  ADDR_W:0] sys_row_end;
  logic              tcm_row_bad;
  logic              sys_row_bad;

  assign tcm_row = dir ? dst_q : src_q;
  assign sys_row = dir ? src_q : dst_q;
  assign tcm_row_end = {1'b0, tcm_row} + {1'b0, d_len} - (ADDR_W + 1)'(1);
  assign sys_row_end = {1'b0, sys_row} + {1'b0, d_len} - (ADDR_W + 1)'(1);
  assign tcm_row_bad = tcm_row_end >= TCM_SIZE;
  assign sys_row_bad = sys_row < WIN_SIZE || sys_row_end[ADDR_W];

  // --------------------------------------------------------------------------
  // Next burst
  // --------------------------------------------------------------------------
  logic [  BEAT_W:0] room;
  logic [  BEAT_W:0] beats;
  logic              row_end;
  logic [ADDR_W-1:0] step;

  assign room = (BEAT_W + 1)'(BLOCK_BEATS) - {1'b0, sys_row[5:3]};
  assign beats = (words_q < WORDS_W'(room)) ? (BEAT_W + 1)'(words_q) : room;
  assign row_end = words_q == WORDS_W'(beats);
  assign step = ADDR_W'(beats) << 3;

  always_comb begin
    burst          = '0;
    burst.valid    = state_q == ST_BURST;
    burst.tcm_addr = tcm_row;
    burst.sys_addr = sys_row;
    burst.len      = BEAT_W'(beats - (BEAT_W + 1)'(1));
  end

  always_comb begin
    desc_op          = '0;
    desc_op.valid    = state_q == ST_FETCH && !ptr_bad && issued_q < (DESC_WORD_W + 1)'(DESC_WORDS);
    desc_op.kind     = OP_DESC;
    desc_op.addr     = cur_desc_q + (ADDR_W'(issued_q) << 3);
    desc_op.word     = issued_q[DESC_WORD_W-1:0];
    desc_op.buf_addr = '0;
  end

  // --------------------------------------------------------------------------
  // Errors, first one kept
  // --------------------------------------------------------------------------
  dma_event_t self_event;
  dma_event_t fault;
  logic       active;
  logic       range_bad;

  // A bad row is met in ST_CHECK. The channel then waits in ST_RANGE until
  // the transfers of the rows before it are done, and only an error or an
  // abort met meanwhile discards them. The RANGE cause is kept either way.
  assign active = state_q != ST_IDLE && state_q != ST_STOP;
  assign range_bad = state_q == ST_CHECK && (tcm_row_bad || sys_row_bad);

  always_comb begin
    self_event = '0;
    if (abort) begin
      self_event = '{valid: 1'b1, cause: DMA_CAUSE_ABORT, addr: cur_desc_q};
    end else if (state_q == ST_FETCH && ptr_bad) begin
      self_event = '{valid: 1'b1, cause: DMA_CAUSE_DESC_PTR, addr: cur_desc_q};
    end else if (state_q == ST_DECODE && format_bad) begin
      self_event = '{valid: 1'b1, cause: DMA_CAUSE_FORMAT, addr: cur_desc_q};
    end else if (state_q == ST_CHECK && tcm_row_bad) begin
      self_event = '{valid: 1'b1, cause: DMA_CAUSE_RANGE, addr: tcm_row};
    end else if (state_q == ST_CHECK && sys_row_bad) begin
      self_event = '{valid: 1'b1, cause: DMA_CAUSE_RANGE, addr: sys_row};
    end

    if (tcm_event.valid) begin
      fault = tcm_event;
    end else if (read_event.valid) begin
      fault = read_event;
    end else if (write_event.valid) begin
      fault = write_event;
    end else begin
      fault = self_event;
    end
  end

  // --------------------------------------------------------------------------
  // State machine
  // --------------------------------------------------------------------------
  logic desc_ret;

  assign desc_ret = ret.valid && ret.chan == CHAN && ret.kind == OP_DESC && state_q == ST_FETCH;

  always_ff @(posedge clk) begin
    if (rst) begin
      state_q    <= ST_IDLE;
      issued_q   <= '0;
      received_q <= '0;
      cur_desc_q <= '0;
      done_q     <= 1'b0;
      error_q    <= 1'b0;
      cause_q    <= DMA_CAUSE_NONE;
      err_addr_q <= '0;
      src_row_q  <= '0;
      dst_row_q  <= '0;
      src_q      <= '0;
      dst_q      <= '0;
      words_q    <= '0;
      rows_q     <= '0;
      desc_q     <= '0;
      done_pulse <= 1'b0;
      err_pulse  <= 1'b0;
    end else begin
      done_pulse <= 1'b0;
      err_pulse  <= 1'b0;

      if (desc_take) begin
        issued_q <= issued_q + (DESC_WORD_W + 1)'(1);
      end
      if (desc_ret) begin
        desc_q[ret.word] <= ret.data;
        received_q <= received_q + (DESC_WORD_W + 1)'(1);
      end

      if (active && fault.valid) begin
        if (state_q != ST_RANGE) begin
          cause_q    <= fault.cause;
          err_addr_q <= fault.addr;
        end
        if (fault.cause == DMA_CAUSE_RANGE && range_bad) begin
          state_q <= ST_RANGE;
        end else begin
          state_q <= ST_STOP;
        end
      end else begin
        case (state_q)
          ST_IDLE: begin
            if (start) begin
              state_q    <= ST_FETCH;
              cur_desc_q <= desc_ptr;
              issued_q   <= '0;
              received_q <= '0;
              done_q     <= 1'b0;
              error_q    <= 1'b0;
              cause_q    <= DMA_CAUSE_NONE;
              err_addr_q <= '0;
            end
          end

          ST_FETCH: begin
            if (desc_ret && received_q == (DESC_WORD_W + 1)'(DESC_WORDS - 1)) begin
              state_q <= ST_DECODE;
            end
          end

          ST_DECODE: begin
            state_q   <= ST_CHECK;
            src_row_q <= d_src;
            dst_row_q <= d_dst;
            src_q     <= d_src;
            dst_q     <= d_dst;
            words_q   <= d_len[ADDR_W-1:3];
            rows_q    <= d_rows;
          end

          ST_CHECK: begin
            state_q <= ST_BURST;
          end

          ST_BURST: begin
            if (burst_take) begin
              if (!row_end) begin
                src_q   <= src_q + step;
                dst_q   <= dst_q + step;
                words_q <= words_q - WORDS_W'(beats);
              end else if (rows_q == ROWS_W'(1)) begin
                state_q <= ST_WAIT;
              end else begin
                state_q   <= ST_CHECK;
                src_row_q <= src_row_q + d_src_stride;
                dst_row_q <= dst_row_q + d_dst_stride;
                src_q     <= src_row_q + d_src_stride;
                dst_q     <= dst_row_q + d_dst_stride;
                words_q   <= d_len[ADDR_W-1:3];
                rows_q    <= rows_q - ROWS_W'(1);
              end
            end
          end

          // A descriptor completes only once every write it made is done
          ST_WAIT: begin
            if (quiet) begin
              done_pulse <= d_ctrl[CTRL_IRQ];
              if (d_ctrl[CTRL_LAST]) begin
                state_q <= ST_IDLE;
                done_q  <= 1'b1;
              end else begin
                state_q    <= ST_FETCH;
                cur_desc_q <= d_next;
                issued_q   <= '0;
                received_q <= '0;
              end
            end
          end

          ST_STOP, ST_RANGE: begin
            if (quiet) begin
              state_q   <= ST_IDLE;
              error_q   <= 1'b1;
              err_pulse <= 1'b1;
            end
          end

          default: state_q <= ST_IDLE;
        endcase
      end
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign stop       = state_q == ST_STOP;
  assign busy       = state_q != ST_IDLE;
  assign done_flag  = done_q;
  assign error_flag = error_q;
  assign cause      = cause_q;
  assign cur_desc   = cur_desc_q;
  assign err_addr   = err_addr_q;

endmodule
