// ============================================================================
// cas_tb_scoreboard.svh : commit trace against the reference model
// ============================================================================

// An interrupt entry in the trace is judged against the model and the
// bench's own record of the stimulus, then applied to the model. A source
// counts as possibly pending in a cycle if its line was high, its event was
// latched in the model, or the bench had armed an event whose time it cannot
// see (a DMA transfer in flight). Selection works on registered state, the
// external lines pass a synchronizer, and a committed write reaches the
// selection two cycles later, so the entry is judged over the last
// IRQ_WINDOW cycles. Each condition of the taken source (pending, enabled
// above the level, STATUS.IE set) must have held in one of them, not
// necessarily the same one, and no source that beats it may have been surely
// eligible, with IE set, in all of them.
//
// The entry is also judged in its own cycle, as the ISA and the
// Microarchitecture time it. The offer of cycle c is selected from the
// controller state after the commits of cycle c-2 and from the lines as the
// bench left them in cycle c-3, because the lines pass two synchronizer flops
// and the offer is registered. It is withheld after an IRQ page write by the
// core or an entry in cycle c-1, and STATUS.IE counts as left by the commits
// of cycle c-1. An entry in cycle c must be of a source that can win that
// offer, under IE, and not withheld. A bundle that commits or faults in
// cycle c while a source is surely offered under IE fails, unless it makes
// a control-register access, because such a bundle may be held in EX2 or
// synchronize fetch, and the ISA lets the interrupt wait for both. An armed
// event, and the two cycles after it is disarmed, leave its source possibly
// pending. While the host writes the IRQ page and for IRQ_HOST_SETTLE cycles
// after, the offer is unknown and only the window check applies.
//
// A source that stays surely eligible with STATUS.IE set must be taken
// within IRQ_TAKE_BOUND cycles. Only cycles that commit or trap a bundle are
// counted, because the pipeline holds (a control-register access in EX2, a
// DTCM refusal, a refetch, a halt) show as cycles without a bundle and the
// interrupt waits for them. While the model waits in WFI every cycle counts.
// A WFI with IE clear must let the next bundle commit within WFI_WAKE_BOUND
// cycles of a source becoming eligible. The ISA gives no figure for that
// wake, so the bound is the bench's own choice of twice the latency.
//
// Register writes are matched per register in program order, because loads
// write back after their bundle has committed. A queued write equal to the
// register's current value may be absent from the trace, so merges with an
// empty mask are not held against the design. Every traced write must still
// find a queued write of the same register, whatever its value.
//
// A DATA_ERROR entry is judged against the failing accesses the model has
// recorded (Instruction Set, section 9.7). Its report reaches the commit
// stage at a time the bench does not see, so each failing access waits in
// a queue with the count of bundles committed since. Once that count reaches
// ERROR_BOUND, the B + 2 of the ISA with the reset SYS_ARB_BOUND, the access
// must stop the core at the next commit point if it was made with IE at 0,
// and otherwise must be taken at the next commit point with IE at 1, ahead
// of any interrupt. An entry may carry the TVAL of any failing access that
// may still be pending, up to the first one that surely is. The accesses it
// may have merged stay behind as possible ones, which a later entry may take
// and which are dropped once a commit with IE at 1 shows they were merged.
// The LS0 and LS1 requests of one bundle that both fail count as one access
// with two TVAL values, and stay behind as a possible one after an entry,
// because a request granted a cycle after the other reports on its own.
class cas_scoreboard;
  localparam int ERROR_BOUND = cas_pkg::ARB_BOUND_RST + 2;
  localparam int IRQ_LATENCY = 8;
  localparam int IRQ_WINDOW = IRQ_LATENCY;
  localparam int IRQ_TAKE_BOUND = IRQ_LATENCY;
  localparam int WFI_WAKE_BOUND = 2 * IRQ_LATENCY;
  localparam int IRQ_HISTORY = 2 * IRQ_WINDOW;
  localparam logic [31:0] IRQ_PAGE = cas_pkg::CTRL_BASE + 32'h6000;
  localparam int LINE_DELAY = 3;
  localparam int IRQ_HOST_SETTLE = 3;

  // The offer the controller shows in one cycle
  typedef struct {
    bit          known;
    bit          valid;
    int          winner;
    logic [25:0] possible;
    bit          withheld;
    bit          ie;
  } offer_t;

  typedef struct {
    longint      cycle;
    int          source;
    logic [31:0] pc;
    logic [31:0] next_pc;
    logic [3:0]  level_before;
    int          depth;
    bit          masked_tail;
    bit          loop_end;
    bit          wfi_wake;
    bit          after_tvec;
    int          scenario;
    longint      handler_cycle;
  } irq_event_t;

  typedef struct {
    logic [31:0] tvals[$];
    bit          ie;
    bit          maybe;
    int          age;
  } error_event_t;

  cas_isa_model         model;
  cas_coverage          coverage;
  error_event_t         error_queue      [$];
  int                   data_errors;
  int                   error_kinds      [6];
  int                   error_choices;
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

  // Interrupt stimulus and history
  longint               now;
  logic         [ 25:0] irq_armed;
  logic         [ 25:0] irq_claimed;
  logic         [ 25:0] sure_history     [IRQ_HISTORY];
  logic         [ 25:0] pending_history  [IRQ_HISTORY];
  logic         [ 25:0] allowed_history  [IRQ_HISTORY];
  bit                   ie_history       [IRQ_HISTORY];
  int                   history_fill;
  int                   history_head;
  int                   eligible_cycles;
  bit                   irq_check_off;
  int                   scenario;
  longint               tvec_cycle;
  logic         [ 31:0] tvec_seen;
  logic         [ 31:0] return_pc;
  bit                   return_watch;
  irq_event_t           irq_log          [$];
  int                   irq_pops;

  // Exact entry cycle
  bit                   line_base        [16];
  longint               line_cycle       [16]         [$];
  bit                   line_value       [16]         [$];
  logic         [ 25:0] armed_before     [ 2];
  offer_t               offer_now;
  offer_t               offer_next;
  int                   host_irq_writes;
  longint               host_irq_done;
  int                   exact_entries;
  int                   exact_commits;

  function new(cas_isa_model model, cas_coverage coverage);
    this.model    = model;
    this.coverage = coverage;
    max_errors    = 20;
    irq_armed     = '0;
    irq_claimed   = '0;
    host_irq_writes = 0;
    host_irq_done   = -1000;
    foreach (line_base[line]) line_base[line] = 1'b0;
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
    error_queue.delete();
    data_errors = 0;
    error_choices = 0;
    foreach (error_kinds[kind]) error_kinds[kind] = 0;
    irq_log.delete();
    history_fill    = 0;
    history_head    = 0;
    eligible_cycles = 0;
    irq_pops        = 0;
    exact_entries   = 0;
    exact_commits   = 0;
    offer_now.known  = 0;
    offer_next.known = 0;
    return_watch    = 0;
    tvec_cycle      = -1000;
    tvec_seen       = (model != null) ? model.tvec : '0;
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
    bit was_waiting;
    if (!armed) begin
      if (!quiet && (trace.commit || trace.trap)) begin
        error($sformatf("bundle %08h traced while no program runs", trace.pc));
      end
      history_fill = 0;
      return;
    end
    record_history();
    offer_now  = offer_next;
    offer_next = select_next();
    was_waiting = model.waiting;
    if (trace.intr) irq_entry(trace);
    else if (trace.trap && !trace.commit && trace.cause == cas_pkg::CAUSE_DATA_ERROR) begin
      data_error_entry(trace);
    end else if (trace.commit || trace.trap) begin
      if (was_waiting && !done) wfi_wake();
      bundle(trace);
    end
    if (!done) begin
      exact_miss(trace, was_waiting);
      take_bound(trace, was_waiting);
    end
    offer_next.withheld = trace.intr || irq_page_write(trace);
    offer_next.ie       = model.ie;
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
    error_due("bundle", trace.pc);
    begin
      bit ie_before = model.ie;
      rec = model.step();
      if (rec != null) errors_after(rec, ie_before);
    end
    last = rec;
    if (verbose) $display("%0d commit %s", now, rec.describe());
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
    if (irq_log.size() > 0 && irq_log[$].handler_cycle < 0 && rec.pc == irq_log[$].next_pc)
      irq_log[$].handler_cycle = now;
    if (return_watch && rec.pc == return_pc) begin
      return_watch = 0;
      if (rec.trap && rec.cause != cas_pkg::CAUSE_TRAP && coverage != null)
        coverage.sample_irq_context(cas_coverage::CTX_FAULT);
    end
    if (rec.irq_pop) begin
      irq_pops++;
      return_pc    = rec.next_pc;
      return_watch = 1;
    end
    if (model.tvec != tvec_seen) begin
      tvec_seen  = model.tvec;
      tvec_cycle = now;
    end
    if (rec.trap) count_trap(rec.cause);
    foreach (rec.sw[index]) s_queue[rec.sw[index].addr].push_back(rec.sw[index]);
    foreach (rec.vw[index]) v_queue[rec.vw[index].addr].push_back(rec.vw[index]);
    foreach (rec.pw[index]) p_queue[rec.pw[index].addr].push_back(rec.pw[index]);
    if (rec.sticky_change) sticky_queue.push_back(rec.sticky);
    if (coverage != null) coverage.sample(rec);
    if (model.pc == stop_pc) done = 1;
  endfunction

  function void count_trap(cas_pkg::cause_e cause);
    traps++;
    cause_count[int'(cause)] = cause_count.exists(int'(cause)) ? cause_count[int'(cause)] + 1 : 1;
  endfunction

  // --------------------------------------------------------------------------
  // DATA_ERROR
  // --------------------------------------------------------------------------
  // A bundle or an interrupt entry in place of a DATA_ERROR that is due
  function void error_due(string what, logic [31:0] pc);
    foreach (error_queue[index]) begin
      error_event_t event_entry = error_queue[index];
      if (event_entry.maybe || event_entry.age < ERROR_BOUND) continue;
      if (!event_entry.ie) begin
        error($sformatf(
              "%s at %08h traced %0d bundles after an access with IE 0 read an uncorrectable half",
              what, pc, event_entry.age));
        event_entry.maybe = 1;
      end else if (model.ie) begin
        error($sformatf("%s at %08h traced under IE 1 %0d bundles after a failing access, TVAL %08h",
              what, pc, event_entry.age, event_entry.tvals[0]));
        event_entry.maybe = 1;
      end
      error_queue[index] = event_entry;
    end
  endfunction

  // The failing accesses of a bundle join the queue. A commit with IE at 1
  // shows that a possible access old enough to have been taken was merged.
  function void errors_after(cas_commit rec, bit ie_before);
    if (rec.commit) begin
      for (int index = error_queue.size() - 1; index >= 0; index--) begin
        if (error_queue[index].maybe && ie_before && error_queue[index].age >= ERROR_BOUND)
          error_queue.delete(index);
      end
      foreach (error_queue[index]) error_queue[index].age++;
    end
    if (rec.data_error) begin
      error_event_t event_entry;
      event_entry.tvals = rec.error_tvals;
      event_entry.ie    = rec.error_ie;
      event_entry.maybe = 0;
      event_entry.age   = 0;
      error_queue.push_back(event_entry);
      foreach (error_kinds[kind]) if (rec.error_kinds[kind]) error_kinds[kind]++;
      if (verbose) $display("%0d failing access at %08h, TVAL %p, IE %0d", now, rec.pc,
                            rec.error_tvals, rec.error_ie);
    end
  endfunction

  function void data_error_entry(cas_pkg::trace_t trace);
    cas_commit   rec;
    logic [31:0] tvals[$];
    bit          stop;
    int          first = -1;
    bit          any_stop = 0;
    // As for an interrupt, the entry may replace the end bundle, and the
    // handler returns to it
    done = 0;
    if (model.stopped) begin
      error($sformatf("DATA_ERROR traced at %08h after the model stopped", trace.pc));
      return;
    end
    stop = (trace.next_pc === trace.pc) && (model.tvec !== trace.pc);
    foreach (error_queue[index]) begin
      if (!error_queue[index].ie) any_stop = 1;
      if (error_queue[index].ie && first < 0) begin
        foreach (error_queue[index].tvals[choice]) begin
          tvals.push_back(error_queue[index].tvals[choice]);
        end
        if (!error_queue[index].maybe) first = index;
      end
    end
    if (stop) begin
      if (!any_stop) begin
        error($sformatf("core stopped on a DATA_ERROR at %08h with no failing access of IE 0",
                        trace.pc));
      end
      tvals = '{32'h0};
      foreach (error_queue[index]) if (!error_queue[index].ie) tvals = error_queue[index].tvals;
    end else begin
      if (tvals.size() == 0) begin
        error($sformatf("DATA_ERROR taken at %08h with no failing access pending", trace.pc));
        tvals.push_back(32'h0);
      end
      if (!model.ie) error($sformatf("DATA_ERROR taken at %08h with STATUS.IE 0", trace.pc));
    end
    data_errors++;
    if (tvals.size() > 1) error_choices++;
    rec  = model.data_error(tvals, stop);
    last = rec;
    commits++;
    if (verbose) $display("%0d DATA_ERROR %s, TVAL one of %p", now, rec.describe(), tvals);
    if (trace.pc !== rec.pc) begin
      error($sformatf("DATA_ERROR traced at pc %08h, model expects %08h", trace.pc, rec.pc));
    end
    if (!stop && trace.next_pc !== rec.next_pc) begin
      error($sformatf("DATA_ERROR traced next %08h, model: %s", trace.next_pc, rec.describe()));
    end
    count_trap(rec.cause);
    if (stop) begin
      error_queue.delete();
      return;
    end

    // Taken: the accesses up to the first sure one are gone, and the others
    // may have been merged into it
    begin
      bit before_sure = 0;
      for (int index = error_queue.size() - 1; index >= 0; index--) begin
        if (!error_queue[index].ie) continue;
        if (first >= 0 && index < first) begin
          before_sure = 1;
          error_queue.delete(index);
          first--;
        end
      end
      // Two requests of one bundle that failed report on their own when
      // granted in different cycles, so the other one may follow
      if (first >= 0 && !before_sure && error_queue[first].tvals.size() == 1)
        error_queue.delete(first);
      foreach (error_queue[index]) if (error_queue[index].ie) error_queue[index].maybe = 1;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Interrupt stimulus
  // --------------------------------------------------------------------------
  // An armed source may become pending at a time the bench cannot see. The
  // bench disarms it once the event is over, and the event is latched in the
  // model then unless an entry has already claimed it.
  function void arm(int source);
    irq_armed[source]   = 1'b1;
    irq_claimed[source] = 1'b0;
  endfunction

  function void disarm(int source, bit occurred);
    irq_armed[source] = 1'b0;
    if (occurred && !irq_claimed[source]) model.irq_latched[source] = 1'b1;
  endfunction

  function void irq_reset();
    irq_armed    = '0;
    irq_claimed  = '0;
    history_fill = 0;
  endfunction

  // The lines as the bench drives them, with the cycle of each change. Two
  // changes in one cycle leave only the last value.
  function void line_set(int line, bit value, longint cycle);
    while (line_cycle[line].size() > 0 && cycle - line_cycle[line][0] > IRQ_HISTORY) begin
      line_base[line] = line_value[line].pop_front();
      void'(line_cycle[line].pop_front());
    end
    if (line_cycle[line].size() > 0 && line_cycle[line][$] == cycle) begin
      void'(line_cycle[line].pop_back());
      void'(line_value[line].pop_back());
    end
    if (value == (line_value[line].size() > 0 ? line_value[line][$] : line_base[line])) return;
    line_cycle[line].push_back(cycle);
    line_value[line].push_back(value);
  endfunction

  function logic [15:0] lines_at(longint cycle);
    logic [15:0] lines;
    foreach (line_base[line]) begin
      lines[line] = line_base[line];
      foreach (line_cycle[line][index]) if (line_cycle[line][index] <= cycle)
        lines[line] = line_value[line][index];
    end
    return lines;
  endfunction

  // Host accesses to the IRQ page, which reach the controller at a time the
  // bench does not see
  function void host_irq_begin();
    host_irq_writes++;
  endfunction

  function void host_irq_end();
    host_irq_writes--;
    host_irq_done = now;
  endfunction

  // The offer of the next cycle, from the state after this cycle's
  // predecessor. Its IE and withholding are added once this cycle is applied.
  function offer_t select_next();
    offer_t      offer;
    logic [25:0] uncertain = irq_armed | armed_before[0] | armed_before[1];
    logic [25:0] sure = {model.irq_latched[24:16], lines_at(now - longint'(LINE_DELAY) + 1)};
    logic [25:0] maybe = model.irq_eligible(uncertain & ~sure);
    armed_before[1] = armed_before[0];
    armed_before[0] = irq_armed;
    offer.known    = history_fill >= LINE_DELAY && host_irq_writes == 0 &&
        now - host_irq_done > IRQ_HOST_SETTLE && !irq_check_off;
    offer.winner   = model.irq_winner(model.irq_eligible(sure));
    offer.valid    = offer.winner >= 0;
    offer.possible = '0;
    if (offer.valid) offer.possible[offer.winner] = 1'b1;
    for (int source = 0; source < cas_pkg::IRQ_SOURCES; source++) begin
      if (maybe[source] && (!offer.valid || beats(source, offer.winner)))
        offer.possible[source] = 1'b1;
    end
    offer.withheld = 0;
    offer.ie       = 0;
    return offer;
  endfunction

  function bit irq_page_write(cas_pkg::trace_t trace);
    if (trace.intr || !trace.commit || last == null) return 0;
    foreach (last.access[slot]) begin
      if (last.access[slot].valid && last.access[slot].store && last.access[slot].control &&
          last.access[slot].addr[31:12] == IRQ_PAGE[31:12])
        return 1;
    end
    return 0;
  endfunction

  function bit control_access(cas_commit rec);
    foreach (rec.access[slot]) if (rec.access[slot].valid && rec.access[slot].control) return 1;
    return 0;
  endfunction

  // A bundle resolved, or a wait kept, while a source was surely offered
  function void exact_miss(cas_pkg::trace_t trace, bit was_waiting);
    bit resolved = !trace.intr && (trace.commit || trace.trap);
    if (!offer_now.known || !offer_now.valid || !offer_now.ie || offer_now.withheld ||
        model.stopped || trace.intr)
      return;
    if (resolved && last != null && control_access(last)) return;
    if (!resolved && !was_waiting) return;
    exact_commits++;
    error($sformatf(
          "source %0d offered under IE in cycle %0d, but %s",
          offer_now.winner,
          now,
          resolved ? $sformatf("the bundle at %08h was not replaced", trace.pc) :
              "the core went on waiting"
          ));
  endfunction

  function void record_history();
    logic [25:0] sure = model.irq_pending();
    history_head                  = (history_head + 1) % IRQ_HISTORY;
    sure_history[history_head]    = model.irq_eligible(sure);
    pending_history[history_head] = sure | irq_armed;
    allowed_history[history_head] = model.irq_eligible('1);
    ie_history[history_head]      = model.ie;
    if (history_fill < IRQ_HISTORY) history_fill++;
  endfunction

  function int history_index(int age);
    return (history_head - age + IRQ_HISTORY) % IRQ_HISTORY;
  endfunction

  function bit beats(int rival, int source);
    logic [3:0] rival_prio = model.irq_priority(rival);
    logic [3:0] source_prio = model.irq_priority(source);
    return rival_prio > source_prio || (rival_prio == source_prio && rival < source);
  endfunction

  // --------------------------------------------------------------------------
  // Interrupt entry
  // --------------------------------------------------------------------------
  function void irq_entry(cas_pkg::trace_t trace);
    int source = int'(trace.irq_source);
    int depth = (history_fill < IRQ_WINDOW + 1) ? history_fill : IRQ_WINDOW + 1;
    bit possible = 0;
    int rival = -1;
    irq_event_t entry;
    cas_commit rec;
    // The model stops at the end bundle, but an entry can still be made
    // before that bundle reaches EX2. The handler returns to it, and its
    // breakpoint halts the core then, so the run goes on until that return.
    done = 0;
    if (model.stopped) begin
      error($sformatf("interrupt %0d traced after the model stopped on a double fault", source));
      return;
    end
    if (source >= cas_pkg::IRQ_SOURCES) begin
      error($sformatf("interrupt of source %0d, which does not exist", source));
      return;
    end
    error_due($sformatf("interrupt %0d", source), trace.pc);

    // Legal at this point
    begin
      bit was_pending = 0;
      bit was_allowed = 0;
      bit had_ie = 0;
      for (int age = 0; age < depth; age++) begin
        int index = history_index(age);
        if (pending_history[index][source]) was_pending = 1;
        if (allowed_history[index][source]) was_allowed = 1;
        if (ie_history[index]) had_ie = 1;
      end
      possible = was_pending && was_allowed && had_ie;
    end
    for (int other = 0; other < cas_pkg::IRQ_SOURCES; other++) begin
      bit always_sure = (depth > IRQ_WINDOW);
      if (other == source || !beats(other, source)) continue;
      for (int age = 0; age < depth; age++) begin
        int index = history_index(age);
        if (!ie_history[index] || !sure_history[index][other]) always_sure = 0;
      end
      if (always_sure && rival < 0) rival = other;
    end
    if (!possible) begin
      error($sformatf(
            "interrupt %0d at pc %08h not eligible in the last %0d cycles: IE %0d, pending %07h, enable %07h, priority %0d, level %0d",
            source,
            trace.pc,
            depth,
            model.ie,
            model.irq_pending() | irq_armed,
            model.irq_enable,
            model.irq_priority(source),
            model.irq_level
            ));
    end
    if (rival >= 0) begin
      error($sformatf(
            "interrupt %0d (priority %0d) taken while source %0d (priority %0d) was eligible throughout",
            source,
            model.irq_priority(source),
            rival,
            model.irq_priority(rival)
            ));
    end

    // Its own cycle
    if (offer_now.known) begin
      exact_entries++;
      if (offer_now.withheld || !offer_now.ie || !offer_now.possible[source]) begin
        error($sformatf(
              "interrupt %0d in cycle %0d against the offer of that cycle: %s, IE %0d, may win %07h",
              source,
              now,
              offer_now.withheld ? "withheld" : "not withheld",
              offer_now.ie,
              offer_now.possible
              ));
      end
    end

    // Apply it
    if (irq_armed[source] && !model.irq_latched[source]) begin
      model.irq_latched[source] = 1'b1;
      irq_claimed[source]       = 1'b1;
    end
    entry.cycle        = now;
    entry.source       = source;
    entry.level_before = model.irq_level;
    entry.wfi_wake     = model.waiting;
    entry.after_tvec   = (now - tvec_cycle <= IRQ_WINDOW);
    entry.scenario     = scenario;
    entry.handler_cycle = -1;
    rec                = model.interrupt(source);
    last               = rec;
    commits++;
    entry.pc          = rec.pc;
    entry.next_pc     = rec.next_pc;
    entry.depth       = model.irq_stack.size();
    entry.masked_tail = rec.in_loop;
    entry.loop_end    = rec.loop_end;
    irq_log.push_back(entry);
    eligible_cycles = 0;
    if (verbose) $display("%0d interrupt %s", now, rec.describe());
    if (trace.pc !== rec.pc) begin
      error($sformatf("interrupt %0d traced at pc %08h, model expects %08h", source, trace.pc,
                      rec.pc));
    end
    if (trace.commit !== 1'b0 || trace.trap !== 1'b1) begin
      error($sformatf("interrupt %0d traced with commit %0d trap %0d", source, trace.commit,
                      trace.trap));
    end
    if (trace.next_pc !== rec.next_pc) begin
      error($sformatf("interrupt %0d traced next %08h, model: %s", source, trace.next_pc,
                      rec.describe()));
    end
    if (coverage != null) coverage.sample_irq(entry.source, entry.depth, entry.masked_tail,
                                               entry.loop_end, entry.wfi_wake, entry.after_tvec,
                                               entry.scenario);
  endfunction

  // A WFI with IE clear wakes only for an eligible source. A test that
  // halts the core in WFI clears the model's wait itself.
  function void wfi_wake();
    int depth = (history_fill < IRQ_WINDOW + 1) ? history_fill : IRQ_WINDOW + 1;
    logic [25:0] was_pending = '0;
    logic [25:0] was_allowed = '0;
    bit possible;
    for (int age = 0; age < depth; age++) begin
      was_pending |= pending_history[history_index(age)];
      was_allowed |= allowed_history[history_index(age)];
    end
    possible = (was_pending & was_allowed) != 0;
    foreach (error_queue[index]) if (error_queue[index].ie) possible = 1;
    if (!possible) error($sformatf("core left WFI at %08h with no eligible source", model.pc));
    else if (coverage != null) coverage.sample_irq_context(cas_coverage::CTX_WFI);
  endfunction

  // An eligible source left untaken for longer than the bound
  function void take_bound(cas_pkg::trace_t trace, bit was_waiting);
    bit counted = trace.commit || trace.trap || was_waiting;
    bit due = (model.ie || was_waiting) && sure_history[history_head] != 0 &&
        (ie_history[history_head] || was_waiting) && !model.stopped;
    if (trace.intr || !due || irq_check_off) begin
      eligible_cycles = 0;
      return;
    end
    if (counted) eligible_cycles++;
    if (eligible_cycles > ((was_waiting && !ie_history[history_head]) ? WFI_WAKE_BOUND :
                           IRQ_TAKE_BOUND)) begin
      error($sformatf(
            "source %0d eligible for %0d counted cycles without an entry (IE %0d, WFI %0d, pc %08h)",
            model.irq_winner(sure_history[history_head]),
            eligible_cycles,
            model.ie,
            was_waiting,
            model.pc
            ));
      eligible_cycles = 0;
    end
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
      begin
        bit alternative = 0;
        for (int index = 0; index < head.alts; index++) begin
          if (head.alt[index] === data) alternative = 1;
        end
        if (alternative) begin
          // A TRAP_TVAL read of the other failing request: the model follows
          if (s_queue[addr].size() == 0) model.r[addr] = data;
          if (model.tval === head.data[31:0]) model.tval = data;
          s_seen[addr] = data;
          return;
        end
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
