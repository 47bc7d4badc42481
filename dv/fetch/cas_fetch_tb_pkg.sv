// ============================================================================
// cas_fetch_tb_pkg.sv : program generator and fetch reference model
// ============================================================================
package cas_fetch_tb_pkg;
  import cas_pkg::*;

  // --------------------------------------------------------------------------
  // Encoding
  // --------------------------------------------------------------------------
  localparam int unsigned CODE_BASE = 32'h0004_0000;
  localparam int unsigned ISR_BASE = 32'h0004_F000;
  localparam int SREG_VALUES = 32;
  localparam int unsigned DENY_BASE = 32'h0004_E000;
  localparam int unsigned DENY_SIZE = 32'h80;

  function automatic bit [31:0] scalar_syl(bit [5:0] op, bit [21:0] fields);
    return {1'b0, 3'(CLS_S), op, fields};
  endfunction

  function automatic bit [31:0] other_syl(bit [2:0] cls, bit [27:0] payload);
    return {1'b0, cls, payload[27:0]};
  endfunction

  // --------------------------------------------------------------------------
  // Reference result of one bundle
  // --------------------------------------------------------------------------
  class bundle_ref;
    int unsigned        pc;
    int unsigned        next_pc;
    int unsigned        fallthrough;
    int                 nsyl;
    bit                 no_stop;
    bit          [31:0] syl         [MAX_SYL];
    bit          [ 7:0] tail;
    bit                 redirect;
    bit                 setup;
    bit                 setup_loop;
    bit                 setup_elem;
    int unsigned        setup_end;
    int unsigned        setup_count;
    bit                 loop_back;
    bit                 first_back;
    bit                 pending_back;
    bit                 short_exit;
    bit                 rett;
    bit                 fault;
  endclass

  // --------------------------------------------------------------------------
  // ISA-level model of the bundle sequence, written from the ISA text
  // --------------------------------------------------------------------------
  class fetch_ref;
    bit          [31:0] mem[int unsigned];
    int unsigned        start                [          2];
    int unsigned        finish               [          2];
    int unsigned        count                [          2];
    int unsigned        setup_count          [          2];
    bit                 active               [          2];
    bit                 elem                 [          2];
    bit                 by_register          [          2];
    bit                 short_exit;
    bit                 pending_back;
    int unsigned        pc;
    int unsigned        epc;
    bit                 in_isr;
    int unsigned        sreg                 [SREG_VALUES];
    int unsigned        visits[int unsigned];
    int unsigned        repeats[int unsigned];
    int unsigned        seed;
    bit                 deny;

    function new(int unsigned seed);
      this.seed = seed;
      reset();
    endfunction

    function void reset();
      for (int n = 0; n < 2; n++) begin
        start[n] = 0;
        finish[n] = 0;
        count[n] = 0;
        active[n] = 0;
        elem[n] = 0;
        setup_count[n] = 0;
        by_register[n] = 0;
      end
      in_isr = 0;
      visits.delete();
    endfunction

    function bit [31:0] word(int unsigned addr);
      return mem.exists(addr) ? mem[addr] : 32'h0;
    endfunction

    function bit [7:0] tail_mask(int unsigned a);
      bit [7:0] t = 8'hFF;
      for (int n = 0; n < 2; n++) begin
        if (active[n] && elem[n] && count[n] < 8 && a >= start[n] && a < finish[n]) begin
          t &= 8'((1 << count[n]) - 1);
        end
      end
      return t;
    endfunction

    // Branch outcome of the stand-in scalar slot, a hash of address and visit
    // A branch listed in repeats is taken on that many first visits and falls through after
    function bit outcome(int unsigned a, bit hint);
      int unsigned v = visits.exists(a) ? visits[a] : 0;
      int unsigned h = (a * 32'h9E37_79B1) ^ (v * 32'h85EB_CA6B) ^ seed;
      if (repeats.exists(a)) return v < repeats[a];
      h = h ^ (h >> 15);
      h = h * 32'h2C1B_3C6D;
      h = h ^ (h >> 12);
      return hint ? (h % 4 != 0) : (h % 4 == 0);
    endfunction

    // Loop evaluation after a bundle with no taken transfer
    function int unsigned evaluate(int unsigned fall, output bit back, output bit first);
      int unsigned next = fall;
      back  = 0;
      first = 0;
      for (int n = 1; n >= 0; n--) begin
        if (!back && active[n] && finish[n] == fall) begin
          int unsigned step = elem[n] ? 8 : 1;
          if (count[n] > step) begin
            first = (count[n] == setup_count[n]);
            pending_back = first && by_register[n];
            count[n] -= step;
            next = start[n];
            back = 1;
          end else begin
            count[n]  = 0;
            active[n] = 0;
            // Fetch learns a register count late, so it may run past the end of a loop of few
            // trips and refetch the exit
            if (by_register[n] &&
                (elem[n] ? (setup_count[n] + 7) / 8 : setup_count[n]) <= cas_fetch_pkg::PENDING_BACKS) begin
              short_exit = 1;
            end
          end
        end
      end
      return next;
    endfunction

    // Bundle at pc; commit=1 applies its effect on the model
    function bundle_ref step(bit commit);
      bundle_ref r = new();
      int unsigned saved_start[2], saved_finish[2], saved_count[2], saved_setup[2];
      bit saved_active[2], saved_elem[2], saved_by_register[2];
      bit found = 0;
      bit [31:0] s;
      bit [5:0] op;
      saved_start = start;
      saved_finish = finish;
      saved_count = count;
      saved_active = active;
      saved_elem = elem;
      saved_setup = setup_count;
      saved_by_register = by_register;
      short_exit = 0;
      pending_back = 0;
      r.pc = pc;
      r.nsyl = MAX_SYL;
      r.no_stop = 1;
      for (int k = 0; k < MAX_SYL; k++) r.syl[k] = 0;
      for (int k = 0; k < MAX_SYL; k++) begin
        r.syl[k] = word(pc + 4 * k);
        if (r.syl[k][31]) begin
          r.nsyl = k + 1;
          r.no_stop = 0;
          break;
        end
      end
      for (int k = 0; k < r.nsyl; k++) begin
        if (deny && pc + 4 * k >= DENY_BASE && pc + 4 * k < DENY_BASE + DENY_SIZE) r.fault = 1;
        if (pc + 4 * k < ITCM_BASE || pc + 4 * k >= ITCM_BASE + ITCM_SIZE) r.fault = 1;
      end
      r.tail = tail_mask(pc);
      r.fallthrough = pc + 4 * r.nsyl;
      s = 0;
      for (int k = 0; k < r.nsyl; k++) begin
        if (!found && r.syl[k][30:28] == 3'(CLS_S)) begin
          s = r.syl[k];
          found = 1;
        end
      end
      op = s[27:22];
      r.next_pc = r.fallthrough;
      if (found && (op == S_J || op == S_CALL)) begin
        r.redirect = 1;
        r.next_pc  = pc + 4 * int'($signed(s[21:0]));
      end else if (found && op >= S_BEQ && op <= (S_BGEU | S_BR_HINT) &&
                   (op <= S_BGEU || op >= (S_BEQ | S_BR_HINT))) begin
        if (outcome(pc, op[4])) begin
          r.redirect = 1;
          r.next_pc  = pc + 4 * int'($signed(s[11:0]));
        end else begin
          r.next_pc = evaluate(r.fallthrough, r.loop_back, r.first_back);
        end
        if (commit) visits[pc] = (visits.exists(pc) ? visits[pc] : 0) + 1;
      end else if (found && op == S_RETT) begin
        r.redirect = 1;
        r.rett = 1;
        r.next_pc = epc;
        if (commit) in_isr = 0;
      end else if (found && (op == S_LOOPI || op == S_LOOPR)) begin
        int n = int'(s[21]);
        r.setup = 1;
        r.setup_loop = s[21];
        r.setup_elem = s[20];
        r.setup_end = pc + 4 * s[9:0];
        r.setup_count = (op == S_LOOPI) ? 32'(s[19:10]) : sreg[s[16:12]];
        start[n] = r.fallthrough;
        finish[n] = r.setup_end;
        count[n] = r.setup_count;
        setup_count[n] = r.setup_count;
        by_register[n] = (op == S_LOOPR);
        elem[n] = r.setup_elem;
        active[n] = r.setup_count != 0;
        r.next_pc = active[n] ? start[n] : finish[n];
      end else begin
        r.next_pc = evaluate(r.fallthrough, r.loop_back, r.first_back);
      end
      r.short_exit = short_exit;
      r.pending_back = pending_back;
      if (commit) begin
        pc = r.next_pc;
      end else begin
        start = saved_start;
        finish = saved_finish;
        count = saved_count;
        active = saved_active;
        elem = saved_elem;
        setup_count = saved_setup;
        by_register = saved_by_register;
      end
      return r;
    endfunction

    function void interrupt();
      epc = pc;
      pc = ISR_BASE;
      in_isr = 1;
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Program generator
  // --------------------------------------------------------------------------
  class prog_gen;
    bit          [31:0] mem[int unsigned];
    int unsigned        addr;
    int unsigned        end_pc;
    int unsigned        sreg              [SREG_VALUES];
    int                 max_depth;
    int                 branch_pct;
    int                 loop_pct;
    int                 large_count;
    bit                 five_only;

    function new();
      addr = CODE_BASE;
      max_depth = 2;
      branch_pct = 15;
      loop_pct = 20;
      large_count = 40;
      five_only = 0;
      for (int i = 0; i < SREG_VALUES; i++) sreg[i] = 0;
    endfunction

    // One bundle of n syllables with an optional scalar syllable
    function void bundle(int n, bit has_scalar, bit [31:0] scalar);
      int pos = has_scalar ? $urandom_range(n - 1, 0) : -1;
      for (int k = 0; k < n; k++) begin
        bit [31:0] s;
        if (k == pos) s = scalar;
        else s = other_syl(3'($urandom_range(3, 1)), 28'($urandom));
        s[31] = (k == n - 1);
        mem[addr] = s;
        addr += 4;
      end
    endfunction

    function int length();
      return five_only ? 5 : $urandom_range(5, 1);
    endfunction

    function void straight();
      bit sc = 1'($urandom_range(1, 0));
      bundle(length(), sc, scalar_syl(S_ADD, 22'($urandom) & 22'h3FFF80));
    endfunction

    // Forward branch over a few bundles
    function void branch(int depth);
      int unsigned at = addr;
      int n = length();
      int skip = $urandom_range(3, 0);
      bit [5:0] op;
      int kind = $urandom_range(2, 0);
      bit [31:0] words[$];
      int unsigned target;
      // body placed after the branch bundle first, target patched after
      addr += 4 * n;
      for (int i = 0; i < skip; i++) straight();
      target = addr;
      addr   = at;
      if (kind == 0) op = S_J;
      else if (kind == 1) op = S_BEQ | 6'($urandom_range(5, 0));
      else op = (S_BEQ | S_BR_HINT) | 6'($urandom_range(5, 0));
      if (op == S_J) bundle(n, 1, scalar_syl(op, 22'((target - at) / 4)));
      else bundle(n, 1, scalar_syl(op, {10'($urandom), 12'((target - at) / 4)}));
      addr = target;
    endfunction

    function int unsigned pick_count(bit el);
      int c = $urandom_range(9, 0);
      if (c == 0) return 0;
      if (c == 1) return 1;
      if (c == 2) return 2;
      if (el) return $urandom_range(40, 3);
      if (c == 9) return $urandom_range(large_count, 3);
      return $urandom_range(6, 3);
    endfunction

    // Loop nest; returns nothing, leaves addr after the body
    function void loop_nest(int depth, int body_min, int body_max, bit end_with_inner);
      int unsigned at = addr;
      int n = $urandom_range(5, 1);
      bit el = ($urandom_range(3, 0) == 0);
      int unsigned cnt = pick_count(el);
      bit use_reg = ($urandom_range(4, 0) == 0);
      int items = $urandom_range(body_max, body_min);
      int unsigned finish;
      bit loop_id = (depth != 0);
      int r;
      addr += 4 * n;
      for (int i = 0; i < items; i++) begin
        int choice = $urandom_range(99, 0);
        if (depth + 1 < max_depth && choice < loop_pct) loop_nest(depth + 1, 1, 4, 0);
        else if (choice < loop_pct + branch_pct && i < items - 1) branch(depth);
        else straight();
      end
      if (end_with_inner && depth + 1 < max_depth) loop_nest(depth + 1, 1, 3, 0);
      else straight();
      finish = addr;
      addr   = at;
      if (use_reg) begin
        r = $urandom_range(SREG_VALUES - 1, 1);
        sreg[r] = cnt;
        bundle(n, 1, scalar_syl(S_LOOPR, {loop_id, el, 3'b0, 5'(r), 2'b0, 10'((finish - at) / 4)}));
      end else begin
        bundle(n, 1, scalar_syl(S_LOOPI, {loop_id, el, 10'(cnt), 10'((finish - at) / 4)}));
      end
      addr = finish;
    endfunction

    function void finish_program();
      end_pc = addr;
      bundle(1, 1, scalar_syl(S_J, 22'd0));
    endfunction

    function void isr(bit with_loop = 0);
      int unsigned saved = addr;
      addr = ISR_BASE;
      for (int i = 0; i < 3; i++) straight();
      if (with_loop) simple_loop(1'b1, 6, $urandom_range(5, 2));
      bundle(2, 1, scalar_syl(S_RETT, 22'd0));
      addr = saved;
    endfunction

    // Loop of a given body length in bundles and trip count, body without transfers
    function void simple_loop(bit loop_id, int unsigned cnt, int body);
      int unsigned at = addr;
      int unsigned finish;
      addr += 4;
      for (int i = 0; i < body; i++) straight();
      finish = addr;
      addr   = at;
      bundle(1, 1, scalar_syl(S_LOOPI, {loop_id, 1'b0, 10'(cnt), 10'((finish - at) / 4)}));
      addr = finish;
    endfunction

    // Loop whose count is read from register r
    function void register_loop(bit loop_id, bit el, int r, int unsigned cnt, int body);
      int unsigned at = addr;
      int unsigned finish;
      addr += 4;
      for (int i = 0; i < body; i++) straight();
      finish = addr;
      addr = at;
      sreg[r] = cnt;
      bundle(1, 1, scalar_syl(S_LOOPR, {loop_id, el, 3'b0, 5'(r), 2'b0, 10'((finish - at) / 4)}));
      addr = finish;
    endfunction

    // Outer loop 0 around a register-count loop 1 and a bundle on either side
    function void register_nest(int unsigned outer, bit el, int r, int unsigned cnt, int body);
      int unsigned at = addr;
      int unsigned finish;
      addr += 4;
      straight();
      register_loop(1'b1, el, r, cnt, body);
      straight();
      finish = addr;
      addr   = at;
      bundle(1, 1, scalar_syl(S_LOOPI, {1'b0, 1'b0, 10'(outer), 10'((finish - at) / 4)}));
      addr = finish;
    endfunction

    // Outer loop 1 around an inner loop 0 and one bundle after it, so that both ends fall in one
    // fetch window
    function void reverse_nest(int unsigned outer, int unsigned inner, int body);
      int unsigned at = addr;
      int unsigned finish;
      addr += 4;
      straight();
      simple_loop(1'b0, inner, body);
      straight();
      finish = addr;
      addr   = at;
      bundle(1, 1, scalar_syl(S_LOOPI, {1'b1, 1'b0, 10'(outer), 10'((finish - at) / 4)}));
      addr = finish;
    endfunction

    // Loop of straight bundles behind a setup bundle of random size; count is in trips or elements
    function void grid_loop(bit loop_id, bit el, int unsigned cnt, int body);
      int unsigned at = addr;
      int unsigned finish;
      int n = length();
      addr += 4 * n;
      for (int i = 0; i < body; i++) straight();
      finish = addr;
      addr   = at;
      bundle(n, 1, scalar_syl(S_LOOPI, {loop_id, el, 10'(cnt), 10'((finish - at) / 4)}));
      addr = finish;
    endfunction

    // Outer loop 0 around an inner loop 1, with a bundle before and after the inner loop when asked;
    // without the bundle after it both loops end on the same bundle
    function void grid_nest(int unsigned outer, bit el, int unsigned cnt, int body, bit leading,
                            bit trailing);
      int unsigned at = addr;
      int unsigned finish;
      int n = length();
      addr += 4 * n;
      if (leading) straight();
      grid_loop(1'b1, el, cnt, body);
      if (trailing) straight();
      finish = addr;
      addr   = at;
      bundle(n, 1, scalar_syl(S_LOOPI, {1'b0, 1'b0, 10'(outer), 10'((finish - at) / 4)}));
      addr = finish;
    endfunction

    // Outer loop 0 around an inner loop 1 and a few more bundles
    function void nest(int unsigned outer, int unsigned inner, int body);
      int unsigned at = addr;
      int unsigned finish;
      addr += 4;
      straight();
      simple_loop(1'b1, inner, body);
      straight();
      finish = addr;
      addr   = at;
      bundle(1, 1, scalar_syl(S_LOOPI, {1'b0, 1'b0, 10'(outer), 10'((finish - at) / 4)}));
      addr = finish;
    endfunction
  endclass

endpackage
