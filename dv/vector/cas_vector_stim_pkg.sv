// ============================================================================
// cas_vector_stim_pkg.sv : operand and encoding generators for vector benches
// ============================================================================
package cas_vector_stim_pkg;
  import cas_pkg::*;

  // --------------------------------------------------------------------------
  // Legal operations of each slot
  // --------------------------------------------------------------------------
  class vector_stim;
    int unsigned v0_ops[$];
    int unsigned v1_ops[$];
    logic [15:0] extremes[$] = '{
        16'h8000,
        16'h7FFF,
        16'h8001,
        16'hFFFF,
        16'h0000,
        16'h0001,
        16'h4000,
        16'hC000
    };

    function new();
      for (int opc = 'h00; opc <= 'h18; opc++) begin
        v0_ops.push_back(opc);
        v1_ops.push_back(opc);
      end
      for (int opc = 'h20; opc <= 'h29; opc++) begin
        v0_ops.push_back(opc);
        v1_ops.push_back(opc);
      end
      v0_ops.push_back('h19);
      v0_ops.push_back('h30);
      v0_ops.push_back('h32);
      for (int opc = 'h30; opc <= 'h35; opc++) v1_ops.push_back(opc);
      v1_ops.push_back('h38);
      v1_ops.push_back('h39);
    endfunction

    function int unsigned below(int unsigned limit);
      return $urandom % limit;
    endfunction

    // ------------------------------------------------------------------------
    // Operand values
    // ------------------------------------------------------------------------
    function logic [15:0] lane_value(int profile);
      case (profile)
        0: return 16'($urandom);
        1: return extremes[below(extremes.size())];
        2: return 16'(int'(below(128)) - 64);
        default: return (below(2) == 0) ? 16'($urandom) : extremes[below(extremes.size())];
      endcase
    endfunction

    function logic [VLEN-1:0] vector_value(int profile);
      logic [VLEN-1:0] v;
      for (int i = 0; i < LANES; i++) v[16*i+:16] = lane_value(profile);
      return v;
    endfunction

    function logic [VLEN-1:0] accumulator_value();
      logic [VLEN-1:0] v;
      for (int i = 0; i < 4; i++) begin
        case (below(
            4
        ))
          0: v[32*i+:32] = 32'h7FFF_0000 | 32'($urandom % 'h10000);
          1: v[32*i+:32] = 32'h8000_FFFF & ~32'($urandom % 'h10000);
          default: v[32*i+:32] = $urandom;
        endcase
      end
      return v;
    endfunction

    function logic [LANES-1:0] predicate_value();
      case (below(
          8
      ))
        0: return '0;
        1, 2, 3: return LANES'($urandom);
        default: return '1;
      endcase
    endfunction

    function logic [LANES-1:0] tail_value();
      if (below(4) == 0) return LANES'((1 << below(LANES)) - 1);
      return '1;
    endfunction

    // ------------------------------------------------------------------------
    // Encoding of the operand fields
    // ------------------------------------------------------------------------
    function logic [OPND_W-1:0] encode(int opc, int vd, int va, int vb, int f4, int pred);
      return {6'(opc), 5'(vd), 5'(va), 5'(vb), 4'(f4), 3'(pred)};
    endfunction

    function logic [OPND_W-1:0] legal_op(int slot, int opc);
      int vd = below(32);
      int va = below(32);
      int vb = below(32);
      int f4 = 0;
      int pred = below(8);
      if (slot == 0 && opc inside {['h20 : 'h26]}) vd &= ~1;
      if (slot == 0 && opc == 'h27) begin
        va &= ~1;
        vb = 0;
      end
      if (slot == 0 && opc == 'h32) begin
        vd &= ~1;
        va &= ~1;
        vb &= ~1;
      end
      if (opc inside {'h0B, 'h0C, 'h0D, 'h0E} || (slot == 0 && opc inside {['h27 : 'h30], 'h32}) ||
          (slot == 1 && opc inside {['h30 : 'h35]}))
        f4 = below(16);
      if (slot == 1 && opc inside {['h20 : 'h23]}) f4 = below(2);
      if ((slot == 1 && opc inside {['h24 : 'h27]}) || (slot == 0 && opc == 'h19)) f4 = below(8);
      if (slot == 1 && opc inside {['h33 : 'h35]}) vb = below(2);
      return encode(opc, vd, va, vb, f4, pred);
    endfunction

    // Full-scale butterfly inputs with random signs and small offsets, so that
    // the output parts sit near the 16-bit limits of every shift
    function void near_saturation(ref v_issue_t issue);
      logic [15:0] value;
      for (int i = 0; i < LANES; i++) begin
        for (int input_index = 0; input_index < 4; input_index++) begin
          value = 16'(32767 - int'(below(8)));
          if (below(2) == 0) value = -value;
          if (below(16) == 0) value = 16'h8000;
          case (input_index)
            0: issue.va[16*i+:16] = value;
            1: issue.vd[16*i+:16] = value;
            2: issue.vb[16*i+:16] = value;
            default: issue.vd1[16*i+:16] = value;
          endcase
        end
      end
    endfunction

    function v_issue_t random_issue(int slot, int opc);
      v_issue_t issue;
      logic [LANES-1:0] predicate;
      int profile = below(4);
      issue.valid = 1'b1;
      issue.op    = legal_op(slot, opc);
      issue.va    = vector_value(profile);
      issue.vb    = vector_value(below(4));
      issue.vd    = (below(2) == 0) ? accumulator_value() : vector_value(0);
      issue.vd1   = accumulator_value();
      issue.rs    = {lane_value(profile), lane_value(profile)};
      predicate   = predicate_value();
      issue.tail  = tail_value();
      issue.mask  = (opc == 'h0F) ? predicate : (predicate & issue.tail);
      if (slot == 0 && opc == 'h27) begin
        issue.va = accumulator_value();
        issue.vb = accumulator_value();
      end
      if (slot == 0 && opc == 'h32) begin
        issue.vd  = vector_value(profile);
        issue.vd1 = vector_value(below(4));
        if (below(4) == 0) near_saturation(issue);
      end
      if (slot == 1 && opc == 'h28 && below(2) == 0) begin
        for (int i = 0; i < LANES; i++) issue.vb[16*i+:16] = 16'(below(8));
      end
      return issue;
    endfunction

    function v_issue_t random_for_slot(int slot);
      int opc = (slot == 0) ? v0_ops[below(v0_ops.size())] : v1_ops[below(v1_ops.size())];
      return random_issue(slot, opc);
    endfunction

  endclass

endpackage
