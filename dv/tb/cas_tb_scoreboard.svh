// ============================================================================
// cas_tb_scoreboard.svh : commit trace against the reference model
// ============================================================================

// Register writes are matched per register in program order, because loads
// write back after their bundle has committed. A queued write equal to the
// register's current value may be absent from the trace, so merges with an
// empty mask are not held against the design. Every traced write must still
// find a queued write of the same register, whatever its value.
class cas_scoreboard;
  cas_isa_model         model;
  cas_coverage          coverage;
  reg_write_t           s_queue          [32]         [$];
  reg_write_t           v_queue          [32]         [$];
  reg_write_t           p_queue          [ 8]         [$];
  logic         [ 31:0] s_seen           [32];
  logic         [127:0] v_seen           [32];
  logic         [  7:0] p_seen           [ 8];
  logic         [  4:0] sticky_queue     [ $];
  logic         [  4:0] sticky_seen;
  logic         [ 31:0] stop_pc;
  bit                   done;
  bit                   armed;
  int                   errors;
  int                   commits;
  int                   traps;
  int                   cause_count[int];
  int                   mark_index[logic       [31:0]][$];
  cas_commit            last;
  int                   max_errors;
  bit                   verbose;
  bit                   quiet;

  function new(cas_isa_model model, cas_coverage coverage);
    this.model    = model;
    this.coverage = coverage;
    max_errors    = 20;
    clear();
  endfunction

  function void clear();
    foreach (s_seen[index]) begin
      s_queue[index].delete();
      v_queue[index].delete();
      s_seen[index] = '0;
      v_seen[index] = '0;
    end
    foreach (p_seen[index]) begin
      p_queue[index].delete();
      p_seen[index] = '0;
    end
    sticky_queue.delete();
    sticky_seen = '0;
    done        = 0;
    armed       = 0;
    commits     = 0;
    traps       = 0;
    cause_count.delete();
  endfunction

  function void error(string text);
    errors++;
    if (errors <= max_errors) $display("[ERROR] scoreboard: %s", text);
  endfunction

  // Bundle addresses whose model bundle index is kept for cycle counts
  function void mark(logic [31:0] addr);
    mark_index[addr] = {};
  endfunction

  // --------------------------------------------------------------------------
  // One cycle of the trace
  // --------------------------------------------------------------------------
  function void sample (cas_pkg::trace_t trace);
    if (!armed) begin
      if (!quiet && (trace.commit || trace.trap)) begin
        error($sformatf("bundle %08h traced while no program runs", trace.pc));
      end
      return;
    end
    if (trace.commit || trace.trap) bundle(trace);
    foreach (trace.sw[index]) begin
      if (trace.sw[index].we) match_scalar(int'(trace.sw[index].addr), trace.sw[index].data);
    end
    foreach (trace.vw[index]) begin
      if (trace.vw[index].we) match_vector(int'(trace.vw[index].addr), trace.vw[index].data);
    end
    foreach (trace.pw[index]) begin
      if (trace.pw[index].we) match_pred(int'(trace.pw[index].addr), trace.pw[index].data);
    end
    if (trace.sticky_we) begin
      if (sticky_queue.size() > 0 && sticky_queue[0] == trace.sticky) begin
        void'(sticky_queue.pop_front());
      end else if (trace.sticky != sticky_seen) begin
        error($sformatf(
              "STICKY %05b traced, expected %s",
              trace.sticky,
              sticky_queue.size() ? $sformatf(
                  "%05b", sticky_queue[0]
              ) : "no change"
              ));
      end
      sticky_seen = trace.sticky;
    end
  endfunction

  function void bundle(cas_pkg::trace_t trace);
    cas_commit rec;
    if (done) begin
      error($sformatf("bundle %08h traced after the end of the program", trace.pc));
      return;
    end
    if (model.stopped) begin
      error($sformatf("bundle %08h traced after the model stopped on a double fault", trace.pc));
      return;
    end
    rec  = model.step();
    last = rec;
    if (verbose) $display("commit %s", rec.describe());
    commits++;
    if (mark_index.exists(rec.pc)) mark_index[rec.pc].push_back(model.bundles);
    if (rec.pc !== trace.pc) begin
      error($sformatf("pc %08h traced, model expects %08h (%s)", trace.pc, rec.pc, rec.describe()));
    end
    if (rec.trap !== trace.trap || rec.commit !== trace.commit) begin
      error($sformatf(
            "pc %08h traced commit %0d trap %0d cause %0d, model: %s",
            trace.pc,
            trace.commit,
            trace.trap,
            trace.cause,
            rec.describe()
            ));
    end else if (rec.trap && rec.cause !== trace.cause) begin
      error($sformatf("pc %08h traced cause %0d, model: %s", trace.pc, trace.cause, rec.describe()
            ));
    end else if (!rec.double_fault && rec.next_pc !== trace.next_pc) begin
      error($sformatf("pc %08h traced next %08h, model: %s", trace.pc, trace.next_pc, rec.describe()
            ));
    end
    if (rec.trap) begin
      traps++;
      cause_count[int'(rec.cause)] = cause_count.exists(int'(rec.cause)) ?
          cause_count[int'(rec.cause)] + 1 : 1;
    end
    foreach (rec.sw[index]) s_queue[rec.sw[index].addr].push_back(rec.sw[index]);
    foreach (rec.vw[index]) v_queue[rec.vw[index].addr].push_back(rec.vw[index]);
    foreach (rec.pw[index]) p_queue[rec.pw[index].addr].push_back(rec.pw[index]);
    if (rec.sticky_change) sticky_queue.push_back(rec.sticky);
    if (coverage != null) coverage.sample(rec);
    if (model.pc == stop_pc) done = 1;
  endfunction

  // --------------------------------------------------------------------------
  // Register writes
  // --------------------------------------------------------------------------
  function void match_scalar(int addr, logic [31:0] data);
    while (s_queue[addr].size() > 0) begin
      reg_write_t head = s_queue[addr].pop_front();
      if (head.any_value) begin
        // CYCLE and host-side registers: adopt the design's value
        if (s_queue[addr].size() == 0) model.r[addr] = data;
        s_seen[addr] = data;
        return;
      end
      if (head.data[31:0] === data) begin
        s_seen[addr] = data;
        return;
      end
      if (head.data[31:0] === s_seen[addr]) continue;
      error($sformatf("r%0d written %08h, model expects %08h", addr, data, head.data[31:0]));
      s_seen[addr] = data;
      return;
    end
    error($sformatf("r%0d written %08h with no write pending", addr, data));
  endfunction

  function void match_vector(int addr, logic [127:0] data);
    while (v_queue[addr].size() > 0) begin
      reg_write_t head = v_queue[addr].pop_front();
      if (head.data === data) begin
        v_seen[addr] = data;
        return;
      end
      if (head.data === v_seen[addr]) continue;
      error($sformatf("v%0d written %032h, model expects %032h", addr, data, head.data));
      v_seen[addr] = data;
      return;
    end
    error($sformatf("v%0d written %032h with no write pending", addr, data));
  endfunction

  // Writes to p0 are discarded, so only the register number is matched
  function void match_pred(int addr, logic [7:0] data);
    if (addr == 0) begin
      if (p_queue[0].size() > 0) void'(p_queue[0].pop_front());
      else error($sformatf("p0 written %02h with no write pending", data));
      return;
    end
    while (p_queue[addr].size() > 0) begin
      reg_write_t head = p_queue[addr].pop_front();
      if (head.data[7:0] === data) begin
        p_seen[addr] = data;
        return;
      end
      if (head.data[7:0] === p_seen[addr]) continue;
      error($sformatf("p%0d written %02h, model expects %02h", addr, data, head.data[7:0]));
      p_seen[addr] = data;
      return;
    end
    error($sformatf("p%0d written %02h with no write pending", addr, data));
  endfunction

  // Left-over writes must all be silent ones
  function void drain();
    for (int addr = 0; addr < 32; addr++) begin
      foreach (s_queue[addr][index]) begin
        if (s_queue[addr][index].data[31:0] !== s_seen[addr] && !s_queue[addr][index].any_value)
          error($sformatf("r%0d write of %08h never traced", addr, s_queue[addr][index].data[31:0]
                ));
      end
      foreach (v_queue[addr][index]) begin
        if (v_queue[addr][index].data !== v_seen[addr])
          error($sformatf("v%0d write of %032h never traced", addr, v_queue[addr][index].data));
      end
    end
    for (int addr = 1; addr < 8; addr++) begin
      foreach (p_queue[addr][index]) begin
        if (p_queue[addr][index].data[7:0] !== p_seen[addr])
          error($sformatf("p%0d write of %02h never traced", addr, p_queue[addr][index].data[7:0]));
      end
    end
    if (sticky_queue.size() > 0)
      error($sformatf("%0d STICKY changes never traced", sticky_queue.size()));
  endfunction
endclass
