// ============================================================================
// cas_tb_tests_arb.svh : DTCM wait and DMA share by an independent monitor
// ============================================================================

// ----------------------------------------------------------------------------
// Figures of the arbiter monitor
// ----------------------------------------------------------------------------
// One bank of a granted LS request, with the EX3 entry of its bundle
typedef struct {
  int          port;
  longint      bundle;
  int          wait_cycles;
  logic [31:0] addr;
  logic        rd;
  logic [7:0]  be;
  logic [63:0] wdata;
} cas_ls_bank_t;

// The monitor module writes one shared record, and the tests read it. Totals
// run from time 0, so a test takes its own snapshots around a window.
class cas_arb_record;
  localparam int REQUESTERS = cas_pkg::NUM_REQ;
  localparam int CHANNELS = 4;

  local static cas_arb_record shared;

  int          longest_wait  [REQUESTERS];
  longint      grants        [REQUESTERS];
  longint      bank_cycles   [REQUESTERS];
  longint      wide_grants   [REQUESTERS];
  longint      probe_cycles  [CHANNELS];
  longint      owner_cycles  [CHANNELS];
  longint      unowned_cycles;
  longint      disagreements;
  logic [31:0] first_disagreement;

  // LS grants, kept only while a test asks for them
  bit           ls_logging;
  cas_ls_bank_t ls_log        [$];

  // DTCM ranges that belong to one channel
  logic [31:0] range_base    [$];
  logic [31:0] range_size    [$];
  int          range_channel [$];

  static function cas_arb_record get();
    if (shared == null) shared = new();
    return shared;
  endfunction

  function void clear_longest();
    foreach (longest_wait[requester]) longest_wait[requester] = 0;
  endfunction

  function void own(int channel, logic [31:0] base, logic [31:0] size);
    range_base.push_back(base);
    range_size.push_back(size);
    range_channel.push_back(channel);
  endfunction

  function void clear_owners();
    range_base.delete();
    range_size.delete();
    range_channel.delete();
  endfunction

  function int owner(logic [31:0] addr);
    foreach (range_base[index]) begin
      if (addr - range_base[index] < range_size[index]) return range_channel[index];
    end
    return -1;
  endfunction

  // --------------------------------------------------------------------------
  // Called by the monitor
  // --------------------------------------------------------------------------
  function void note_wait(int requester, int cycles);
    if (cycles > longest_wait[requester]) longest_wait[requester] = cycles;
  endfunction

  // A wide grant spans more banks than the three of one port
  function void note_grant(int requester, int cycles, bit wide);
    grants[requester]++;
    bank_cycles[requester] += cycles;
    if (wide) wide_grants[requester]++;
  endfunction

  function void note_ls(int port, longint bundle, int wait_cycles, logic [31:0] addr, logic rd,
                        logic [7:0] be, logic [63:0] wdata);
    cas_ls_bank_t entry;
    entry.port        = port;
    entry.bundle      = bundle;
    entry.wait_cycles = wait_cycles;
    entry.addr        = addr;
    entry.rd          = rd;
    entry.be          = be;
    entry.wdata       = wdata;
    ls_log.push_back(entry);
  endfunction

  function void note_dma(logic [31:0] addr, int channel, int cycles);
    int by_addr = owner(addr);
    probe_cycles[channel] += cycles;
    if (range_base.size() == 0) return;
    if (by_addr < 0) begin
      unowned_cycles += cycles;
    end else begin
      owner_cycles[by_addr] += cycles;
      if (by_addr != channel) begin
        if (disagreements == 0) first_disagreement = addr;
        disagreements++;
      end
    end
  endfunction
endclass

class cas_arb_tests extends cas_loop_tests;

  function new(cas_env env, int seed);
    super.new(env, seed);
  endfunction

  // --------------------------------------------------------------------------
  // Full DMA load with skewed arbiter weights
  // --------------------------------------------------------------------------
  // The DMA and the host get weight 1 against 15 for both slots, so with the
  // reset bounds only urgency keeps their waits within 8 cycles.
  task automatic arb_skewed();
    int weights[REQUESTERS] = '{15, 15, 1, 1};
    foreach (weights[requester])
      env.host.poke(env.SYS + 32'(cas_pkg::SYS_ARB_WEIGHT) + 32'(4 * requester),
                    32'(weights[requester]));
    dma_load();
  endtask

  // --------------------------------------------------------------------------
  // Dispatch
  // --------------------------------------------------------------------------
  virtual task automatic run_test(string name, output bit known);
    known = 1;
    case (name)
      "arb_skewed": arb_skewed();
      default: super.run_test(name, known);
    endcase
  endtask
endclass
