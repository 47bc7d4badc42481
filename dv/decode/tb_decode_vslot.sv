// ============================================================================
// tb_decode_vslot.sv : vector slot stand-in for the decode bench
// ============================================================================
module tb_decode_vslot
  import cas_pkg::*;
#(
    parameter bit IS_V1 = 1'b0
) (
    input  logic      clk,
    input  logic      en,
    input  v_issue_t  issue,
    output v_result_t result
);

  v_issue_t held;

  always_ff @(posedge clk) begin
    if (en) held <= issue;
  end

  function automatic logic [15:0] sat16(int value);
    if (value > 32767) return 16'h7FFF;
    if (value < -32768) return 16'h8000;
    return 16'(value);
  endfunction

  always_comb begin
    logic [5:0] opcode;
    logic       flag;
    int         a;
    int         b;
    opcode     = held.op[27:22];
    flag       = 1'b0;
    result     = '0;
    result.vd  = held.vd;
    result.vd1 = held.vd1;
    for (int i = 0; i < LANES; i++) begin
      a = int'($signed(held.va[16*i+:16]));
      b = int'($signed(held.vb[16*i+:16]));
      case (opcode)
        V_ADD:   if (held.mask[i]) result.vd[16*i+:16] = 16'(a + b);
        V_SUB:   if (held.mask[i]) result.vd[16*i+:16] = 16'(a - b);
        V_ADDS: begin
          if (held.mask[i]) begin
            result.vd[16*i+:16] = sat16(a + b);
            if (a + b > 32767 || a + b < -32768) flag = 1'b1;
          end
        end
        V_MOV:   if (held.mask[i]) result.vd[16*i+:16] = 16'(a);
        V_BCAST: if (held.mask[i]) result.vd[16*i+:16] = held.rs[15:0];
        V_SEL: begin
          if (held.tail[i]) result.vd[16*i+:16] = held.mask[i] ? 16'(a) : 16'(b);
        end
        V_CMPEQ: result.pd[i] = held.mask[i] && (a == b);
        V_RADD:  if (held.mask[i]) result.rd = result.rd + 32'(a);
        6'h20: begin
          if (!IS_V1 && held.mask[i]) begin
            if (i < 4) result.vd[32*i+:32] = 32'(a * b);
            else result.vd1[32*(i-4)+:32] = 32'(a * b);
          end
        end
        default: ;
      endcase
    end
    if (!IS_V1 && opcode == V0_VACS) begin
      cas_decode_tb_pkg::vacs_ref(held.va, held.vb, held.rs, int'(held.op[1:0]), result.vd,
                                  result.vd1, result.rd);
    end
    // Every lane of both outputs, as the unit returns them: the pipe keeps the disabled lanes
    if (!IS_V1 && opcode == V0_FFT4) begin
      logic [7:0] clamp;
      cas_decode_tb_pkg::fft4_ref(held.va, held.vd, held.vb, held.vd1, held.op[6:3], result.vd,
                                  result.vd1, clamp);
      flag = |(clamp & held.mask);
    end
    if ((IS_V1 && opcode == 6'h26) || (!IS_V1 && opcode == V0_EXTR)) begin
      result.rd = {{16{held.va[16*held.op[5:3]+15]}}, held.va[16*held.op[5:3]+:16]};
    end
    result.sat[STK_VALU] = flag;
  end

endmodule
