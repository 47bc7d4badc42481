// ============================================================================
// cas_tb_tests_dma.svh : DMA scenarios with the system memory model
// ============================================================================
class cas_dma_tests extends cas_mem_tests;
  localparam int CHANNELS = 4;
  localparam logic [31:0] DMA = cas_pkg::CTRL_BASE + 32'h8000;
  localparam logic [11:0] DMA_CTRL = 12'h000;
  localparam logic [11:0] DMA_STATUS = 12'h004;
  localparam logic [11:0] DMA_DESC_PTR = 12'h008;
  localparam logic [11:0] DMA_CUR_DESC = 12'h00C;
  localparam logic [11:0] DMA_ERR_ADDR = 12'h010;
  localparam logic [11:0] DMA_DOMAIN = 12'h014;
  localparam logic [11:0] DMA_WEIGHT = 12'h018;
  localparam int CAUSE_ABORT = 1;
  localparam int CAUSE_MPU_DTCM = 5;
  localparam logic [31:0] DESC_AREA = 32'h0000_F000;
  localparam logic [31:0] DMA_AREA = 32'h0000_A000;
  localparam logic [31:0] SYSTEM_AREA = 32'h1000_0000;
  localparam int SHARE_START = 2000;
  localparam int SHARE_CYCLES = 10000;
  localparam int SHARE_SLICES = 10;
  localparam real SHARE_LIMIT = 0.10;

  typedef struct {
    logic [31:0] src;
    logic [31:0] dst;
    logic [31:0] row_len;
    logic [31:0] row_count;
    logic [31:0] src_stride;
    logic [31:0] dst_stride;
    bit          dir;
    bit          irq;
    bit          last;
    logic [31:0] next;
  } desc_t;

  // DTCM words the bench wrote as DMA sources
  logic   [31:0] dtcm_image[logic            [31:0]];

  // DMA share window, from the arbiter monitor
  longint        share_cycles       [  CHANNELS];
  longint        share_probe        [  CHANNELS];
  longint        share_bytes        [  CHANNELS];
  int            share_idle         [  CHANNELS];
  longint        share_grants       [REQUESTERS];
  longint        share_unowned;
  longint        share_disagreements;
  bit            share_loaded;

  function new(cas_env env, int seed);
    super.new(env, seed);
  endfunction

  // --------------------------------------------------------------------------
  // DMA page and descriptors
  // --------------------------------------------------------------------------
  function logic [31:0] chan_reg(int channel, logic [11:0] offset);
    return DMA + 32'(64 * channel) + 32'(offset);
  endfunction

  task automatic write_desc(logic [31:0] addr, desc_t desc);
    logic [31:0] words[$];
    words = '{
        desc.src,
        desc.dst,
        desc.row_len,
        {16'd0, desc.row_count[15:0]},
        desc.src_stride,
        desc.dst_stride,
        {29'd0, desc.last, desc.irq, desc.dir},
        desc.next
    };
    env.host.write_words(addr, words);
  endtask

  // Random source rows, in the DTCM through the host or in system memory
  task automatic fill_source(desc_t desc);
    for (int row = 0; row < int'(desc.row_count); row++) begin
      logic [31:0] base = desc.src + 32'(row) * desc.src_stride;
      logic [31:0] words[$];
      for (int word = 0; word < int'(desc.row_len) / 4; word++) words.push_back(env.host.next());
      if (desc.dir) begin
        for (int word = 0; word < words.size(); word += 2)
        env.sysmem.write64(base + 32'(4 * word), {words[word+1], words[word]}, 8'hFF);
      end else begin
        foreach (words[word]) dtcm_image[base+32'(4*word)] = words[word];
        env.host.write_words(base, words);
      end
    end
  endtask

  // Destination rows against the source rows
  task automatic check_desc(string what, desc_t desc);
    int mismatches = 0;
    for (int row = 0; row < int'(desc.row_count); row++) begin
      logic [31:0] source = desc.src + 32'(row) * desc.src_stride;
      logic [31:0] target = desc.dst + 32'(row) * desc.dst_stride;
      int count = int'(desc.row_len) / 4;
      if (desc.dir) begin
        logic [31:0] words[$];
        env.host.read_words(target, count, words);
        foreach (words[word]) begin
          logic [63:0] expected = env.sysmem.read64(source + 32'(4 * word));
          env.checks++;
          if (words[word] !== (word % 2 ? expected[63:32] : expected[31:0])) begin
            mismatches++;
            if (mismatches < 5)
              env.error($sformatf(
                        "%s: DTCM %08h holds %08h, source %08h has %08h",
                        what,
                        target + 32'(4 * word),
                        words[word],
                        source + 32'(4 * word),
                        word % 2 ? expected[63:32] : expected[31:0]
                        ));
          end
        end
      end else begin
        for (int word = 0; word < count; word += 2) begin
          logic [63:0] seen = env.sysmem.read64(target + 32'(4 * word));
          logic [63:0] expected = {
            dtcm_image[source+32'(4*word+4)], dtcm_image[source+32'(4*word)]
          };
          env.checks++;
          if (seen !== expected) begin
            mismatches++;
            if (mismatches < 5)
              env.error($sformatf(
                        "%s: system %08h holds %016h, DTCM %08h had %016h",
                        what,
                        target + 32'(4 * word),
                        seen,
                        source + 32'(4 * word),
                        expected
                        ));
          end
        end
      end
    end
    if (mismatches != 0) env.error($sformatf("%s: %0d words differ", what, mismatches));
  endtask

  task automatic setup_channel(int channel, logic [31:0] first, int weight, int domain);
    env.host.poke(chan_reg(channel, DMA_DESC_PTR), first);
    env.host.poke(chan_reg(channel, DMA_WEIGHT), 32'(weight));
    env.host.poke(chan_reg(channel, DMA_DOMAIN), 32'(domain));
  endtask

  task automatic start_channel(int channel);
    env.host.poke(chan_reg(channel, DMA_CTRL), 32'd1);
  endtask

  // Polls STATUS until BUSY falls
  task automatic wait_channel(int channel, int max_cycles, output logic [31:0] status);
    longint start = env.ctl.cycle;
    forever begin
      env.host.peek(chan_reg(channel, DMA_STATUS), status);
      if (status[0] !== 1'b1 || env.ctl.cycle - start > max_cycles) break;
      repeat (16) @(negedge env.ctl.clk);
    end
    if (status[0] !== 1'b0)
      env.error($sformatf(
                "channel %0d still busy after %0d cycles, STATUS %08h", channel, max_cycles, status
                ));
  endtask

  // MPU region written by the host and mirrored in the model
  task automatic host_region(int region, logic [31:0] base, logic [31:0] limit, logic [2:0] sup,
                             logic [23:0] user);
    logic [31:0] at = env.MPU + 32'h100 + 32'(16 * region);
    env.host.poke(at, {base[31:6], 6'd1});
    env.host.poke(at + 4, {limit[31:6], 6'd0});
    env.host.poke(at + 8, {29'd0, sup});
    env.host.poke(at + 12, {8'd0, user});
    env.model.rgn_base[region]  = {base[31:6], 6'd1};
    env.model.rgn_limit[region] = {limit[31:6], 6'd0};
    env.model.rgn_sup[region]   = {29'd0, sup};
    env.model.rgn_user[region]  = {8'd0, user};
  endtask

  // Largest wait of every requester against the bound
  function void judge_bounds(string name);
    string names[REQUESTERS] = '{"LS0", "LS1", "DMA", "host"};
    foreach (max_wait[requester]) begin
      $display("%s: %-4s longest wait %0d cycles", name, names[requester], max_wait[requester]);
      env.checks++;
      if (max_wait[requester] > WAIT_TARGET)
        env.error($sformatf(
                  "%s: %s waited %0d cycles, target %0d",
                  name,
                  names[requester],
                  max_wait[requester],
                  WAIT_TARGET
                  ));
    end
  endfunction

  // --------------------------------------------------------------------------
  // Channel shares under load
  // --------------------------------------------------------------------------
  // Every channel owns its descriptor and its DTCM rows, so the arbiter
  // monitor gives each DMA bank cycle to a channel by its address. The
  // channel probe of the DMA requester is only compared with that owner. The
  // window is cut into slices, and every channel must be granted in each one.
  task automatic measure_shares();
    cas_arb_record record = cas_arb_record::get();
    longint first_cycles[CHANNELS];
    longint first_probe[CHANNELS];
    longint first_bytes[CHANNELS];
    longint first_grants[REQUESTERS];
    longint first_unowned;
    longint first_disagreements;

    repeat (SHARE_START) @(negedge env.ctl.clk);
    first_cycles        = record.owner_cycles;
    first_probe         = record.probe_cycles;
    first_grants        = record.grants;
    first_unowned       = record.unowned_cycles;
    first_disagreements = record.disagreements;
    foreach (first_bytes[channel]) begin
      first_bytes[channel] = env.sysmem.bytes_by_range[channel];
      share_idle[channel]  = 0;
    end

    for (int slice = 0; slice < SHARE_SLICES; slice++) begin
      longint slice_cycles[CHANNELS];
      slice_cycles = record.owner_cycles;
      repeat (SHARE_CYCLES / SHARE_SLICES) @(negedge env.ctl.clk);
      foreach (slice_cycles[channel]) begin
        if (record.owner_cycles[channel] == slice_cycles[channel]) share_idle[channel]++;
      end
    end

    foreach (share_cycles[channel]) begin
      share_cycles[channel] = record.owner_cycles[channel] - first_cycles[channel];
      share_probe[channel]  = record.probe_cycles[channel] - first_probe[channel];
      share_bytes[channel]  = env.sysmem.bytes_by_range[channel] - first_bytes[channel];
    end
    foreach (share_grants[requester])
      share_grants[requester] = record.grants[requester] - first_grants[requester];
    share_unowned       = record.unowned_cycles - first_unowned;
    share_disagreements = record.disagreements - first_disagreements;
    share_loaded        = !load_stop;
  endtask

  // The expected share of a channel is its weight over the weights of the
  // busy channels. Channels not in busy must stay off the DTCM.
  function void judge_shares(string name, int weights[CHANNELS], bit busy[CHANNELS]);
    string names[REQUESTERS] = '{"LS0", "LS1", "DMA", "host"};
    cas_arb_record record = cas_arb_record::get();
    longint total = 0;
    int weight_sum = 0;

    env.checks++;
    if (!share_loaded)
      env.error($sformatf(
                "%s: the core stopped before the %0d-cycle window ended", name, SHARE_CYCLES));
    foreach (share_grants[requester]) begin
      $display("%s: %-4s granted %0d times in the window", name, names[requester],
               share_grants[requester]);
      env.checks++;
      if (share_grants[requester] == 0)
        env.error($sformatf("%s: %s idle in the share window", name, names[requester]));
    end
    env.checks++;
    if (share_unowned != 0)
      env.error($sformatf(
                "%s: %0d DMA bank cycles outside every channel's range", name, share_unowned));
    env.checks++;
    if (share_disagreements != 0)
      env.error($sformatf(
                "%s: channel probe and address owner differ on %0d grants, first at %08h",
                name,
                share_disagreements,
                record.first_disagreement
                ));

    foreach (weights[channel]) begin
      total += share_cycles[channel];
      if (busy[channel]) weight_sum += weights[channel];
    end
    env.checks++;
    if (total == 0 || weight_sum == 0) begin
      env.error($sformatf("%s: no DMA bank cycles in the window", name));
      return;
    end

    $display("%s: DMA bank cycles %0d of %0d", name, total, SHARE_CYCLES);
    foreach (weights[channel]) begin
      real share = real'(share_cycles[channel]) / real'(total);
      real target = busy[channel] ? real'(weights[channel]) / real'(weight_sum) : 0.0;
      real deviation = busy[channel] ? (share - target) / target : share;
      $display(
          "%s: channel %0d weight %0d bank cycles %0d (probe %0d), share %.3f, target %.3f, deviation %.1f %%, %0d bytes moved",
          name, channel, weights[channel], share_cycles[channel], share_probe[channel], share,
          target, 100.0 * deviation, share_bytes[channel]);
      env.checks++;
      if (deviation > SHARE_LIMIT || deviation < -SHARE_LIMIT)
        env.error($sformatf("%s: channel %0d share %.3f, target %.3f", name, channel, share, target
                  ));
      env.checks++;
      if (busy[channel] && share_idle[channel] != 0)
        env.error($sformatf(
                  "%s: channel %0d had no bank cycle in %0d of %0d slices",
                  name,
                  channel,
                  share_idle[channel],
                  SHARE_SLICES
                  ));
    end
  endfunction

  // --------------------------------------------------------------------------
  // Gathers and scatters in the LS log
  // --------------------------------------------------------------------------
  // The banks of one LS request share the port and the EX3 entry count of
  // their bundle, and a request whose banks lie in an engine window is a
  // gather or a scatter, as no other access of the load stream goes there.
  typedef struct {
    int         port;
    int         engine;
    bit         rd;
    int         banks;
    logic [7:0] be;
    int         wait_cycles;
  } qpp_request_t;

  function int window_of(logic [31:0] addr);
    foreach (qpp_start[engine]) begin
      logic [31:0] first = {qpp_start[engine].base[31:3], 3'b000};
      if (addr - first < 32'(8 * qpp_start[engine].k)) return engine;
    end
    return -1;
  endfunction

  function void qpp_requests(output qpp_request_t requests[longint]);
    cas_arb_record record = cas_arb_record::get();
    foreach (record.ls_log[index]) begin
      int port = record.ls_log[index].port - cas_pkg::REQ_LS0;
      longint key = 2 * record.ls_log[index].bundle + longint'(port);
      int engine = window_of(record.ls_log[index].addr);
      if (engine < 0) continue;
      if (!requests.exists(key)) begin
        requests[key].port        = port;
        requests[key].engine      = engine;
        requests[key].rd          = record.ls_log[index].rd;
        requests[key].banks       = 0;
        requests[key].be          = '0;
        requests[key].wait_cycles = record.ls_log[index].wait_cycles;
      end
      requests[key].banks++;
      requests[key].be |= record.ls_log[index].be;
    end
  endfunction

  // Every slot must have gathered and scattered, each request must take one
  // bank for each lane its predicate enables, and at least one scatter must
  // have taken all eight banks, each a read-modify-write
  function void judge_qpp(string name);
    string kinds[2] = '{"scatters", "gathers"};
    qpp_request_t requests[longint];
    int count[2][2];
    int longest[2][2];
    int full[2];
    int wrong = 0;
    qpp_requests(requests);
    foreach (count[port, kind]) begin
      count[port][kind]   = 0;
      longest[port][kind] = 0;
    end
    full = '{0, 0};
    foreach (requests[key]) begin
      qpp_request_t request = requests[key];
      count[request.port][request.rd]++;
      if (request.wait_cycles > longest[request.port][request.rd])
        longest[request.port][request.rd] = request.wait_cycles;
      if (request.banks == cas_pkg::DTCM_BANKS) full[request.rd]++;
      if (request.banks != qpp_lanes[request.port][request.rd]) begin
        if (wrong == 0)
          env.error($sformatf("%s: LS%0d %s took %0d banks for %0d enabled lanes", name,
                              request.port, request.rd ? "gather" : "scatter", request.banks,
                              qpp_lanes[request.port][request.rd]));
        wrong++;
      end
    end
    env.checks++;
    if (wrong != 0)
      env.error($sformatf("%s: %0d gathers and scatters took other banks than their lanes",
                          name, wrong));
    foreach (count[port, kind]) begin
      $display("%s: LS%0d %0d %s of %0d lanes, longest wait %0d cycles", name, port,
               count[port][kind], kinds[kind], qpp_lanes[port][kind], longest[port][kind]);
      env.checks++;
      if (count[port][kind] == 0)
        env.error($sformatf("%s: LS%0d made no %s", name, port, kinds[kind]));
    end
    $display("%s: %0d scatters and %0d gathers on all eight banks", name, full[0], full[1]);
    env.checks++;
    if (full[0] == 0) env.error($sformatf("%s: no scatter took all eight banks", name));
  endfunction

  // --------------------------------------------------------------------------
  // Load target with the DMA
  // --------------------------------------------------------------------------
  // Channels 0 and 2 fill the DTCM and channels 1 and 3 drain it, each on a
  // descriptor that names itself as the next, so all four stay busy until
  // they are aborted.
  task automatic dma_saturate(int weights[CHANNELS], output desc_t descs[CHANNELS]);
    cas_arb_record record = cas_arb_record::get();
    record.clear_owners();
    foreach (descs[channel]) begin
      logic [31:0] dtcm = DMA_AREA + 32'(32'h800 * channel);
      logic [31:0] system = SYSTEM_AREA + 32'(32'h1_0000 * channel);
      desc_t desc;
      desc.dir                       = (channel % 2 == 0);
      desc.src                       = desc.dir ? system : dtcm;
      desc.dst                       = desc.dir ? dtcm : system;
      desc.row_len                   = 128;
      desc.row_count                 = 16;
      desc.src_stride                = desc.dir ? 256 : 128;
      desc.dst_stride                = desc.dir ? 128 : 256;
      desc.irq                       = 0;
      desc.last                      = 0;
      desc.next                      = DESC_AREA + 32'(32 * channel);
      descs[channel]                 = desc;
      fill_source(desc);
      own_channel(channel, desc, dtcm, system, weights[channel]);
    end
    env.dma_used = 1;
  endtask

  // The descriptor, registers and byte count of a channel whose source rows
  // are in place, and the DTCM it owns in the arbiter monitor
  task automatic own_channel(int channel, desc_t desc, logic [31:0] dtcm, logic [31:0] system,
                             int weight);
    cas_arb_record record = cas_arb_record::get();
    env.sysmem.range_base[channel] = system;
    env.sysmem.range_size[channel] = 32'h1_0000;
    write_desc(desc.next, desc);
    setup_channel(channel, desc.next, weight, 0);
    record.own(channel, dtcm, 32'h800);
    record.own(channel, desc.next, 32'd32);
  endtask

  // Polls a channel after its ABORT until it has stopped with cause ABORT
  task automatic expect_aborted(int channel);
    logic [31:0] status;
    wait_channel(channel, 20000, status);
    env.expect_equal($sformatf("channel %0d STATUS after ABORT", channel), status, {
                     20'd0, 4'(CAUSE_ABORT), 8'h04});
  endtask

  // Every channel aborted, then its rows checked. A channel is aborted only
  // after it has moved two passes of its descriptor, because the rows of a
  // pass cut short are checked too, and only a complete earlier pass makes
  // them right.
  task automatic dma_release(string name, desc_t descs[CHANNELS]);
    longint start = env.ctl.cycle;
    foreach (descs[channel]) begin
      longint pass = longint'(descs[channel].row_len) * longint'(descs[channel].row_count);
      while (env.sysmem.bytes_by_range[channel] < 2 * pass && env.ctl.cycle - start < 100000)
        @(negedge env.ctl.clk);
      env.checks++;
      if (env.sysmem.bytes_by_range[channel] < 2 * pass)
        env.error($sformatf("%s: channel %0d moved only %0d bytes", name, channel,
                            env.sysmem.bytes_by_range[channel]));
    end
    foreach (descs[channel]) env.host.poke(chan_reg(channel, DMA_CTRL), 32'd2);
    foreach (descs[channel]) begin
      expect_aborted(channel);
      check_desc($sformatf("%s channel %0d", name, channel), descs[channel]);
    end
  endtask

  task automatic dma_load();
    int weights[CHANNELS] = '{1, 2, 3, 4};
    bit busy[CHANNELS] = '{1, 1, 1, 1};
    desc_t descs[CHANNELS];
    cas_arb_record record = cas_arb_record::get();
    cas_prog prog = frame();
    bit reached;
    int outer = 6;
    void'($value$plusargs("outer=%d", outer));
    load_stream(prog, outer, 1);
    finish(prog);
    edge_data();
    qpp_start_data();
    dma_saturate(weights, descs);

    record.ls_log.delete();
    record.ls_logging = 1;
    load_stop         = 0;
    watch_stop = 0;
    env.load_program(prog);
    foreach (descs[channel]) start_channel(channel);
    env.begin_run(prog);
    fork
      begin
        bit left_halt;
        env.wait_stop(600000, left_halt);
        watch_stop = 1;
        load_stop  = 1;
        env.end_run(prog, 600000, left_halt, reached);
      end
      host_load(HOST_AREA, 64, 0);
      watch_arbiter();
      measure_shares();
    join

    record.ls_logging = 0;
    dma_release("dma_load", descs);
    if (env.build_m)
      $display(
          "dma_load: system memory held up to %0d reads and %0d writes outstanding",
          env.sysmem.max_reads,
          env.sysmem.max_writes
      );
    judge_waits("dma_load", SHARE_CYCLES);
    judge_shares("dma_load", weights, busy);
    judge_qpp("dma_load");
    if (reached) env.compare_state();
  endtask

  // --------------------------------------------------------------------------
  // Shares under load with one channel far above the others
  // --------------------------------------------------------------------------
  // Channels 0 and 2 move data from the DTCM to system memory and channels 1
  // and 3 the other way, under the core load of dma_load. Each channel runs
  // one descriptor of 64 rows of 256 bytes (skew_rows) that names itself as
  // the next, with the stride 0 on its DTCM side, so a pass is long and the
  // DTCM rows stay small. The weight of 15 goes in turn to channel 0, 2, 1
  // and 3, so it lies twice on a channel of each direction, and each setting
  // judges every channel's share over its own window from 2,000 cycles after
  // its write. The host sends single words to random addresses of SKEW_HOST_AREA,
  // each once the last is answered, and writes the new weights between two of
  // them. The core never reaches that area, so the model takes the host's
  // writes as they are made.
  localparam logic [31:0] SKEW_HOST_AREA = 32'h0000_7000;
  localparam int SKEW_HOST_WORDS = 512;
  localparam int SKEW_ROW = 256;

  int skew_rows = 64;
  int skew_weights[CHANNELS];
  bit skew_due;

  task automatic skew_host();
    host_writes = 0;
    host_reads  = 0;
    while (!load_stop) begin
      logic [31:0] addr = SKEW_HOST_AREA + 32'(4 * (env.host.next() % SKEW_HOST_WORDS));
      logic [31:0] value;
      logic [1:0] resp;
      if (skew_due) begin
        foreach (skew_weights[channel])
          env.host.poke(chan_reg(channel, DMA_WEIGHT), 32'(skew_weights[channel]));
        skew_due = 0;
      end else if (env.host.next() % 2 == 0) begin
        value = env.host.next();
        env.host.write32(addr, value, resp);
        env.expect_equal($sformatf("skewed host write %08h response", addr), resp, RESP_OKAY);
        env.model.set_dtcm_word(addr, value);
        host_writes++;
      end else begin
        env.host.read32(addr, value, resp);
        env.expect_equal($sformatf("skewed host read %08h response", addr), resp, RESP_OKAY);
        if (env.model.word_known(addr))
          env.expect_equal($sformatf("skewed host read %08h", addr), value,
                           env.model.get_dtcm_word(addr));
        host_reads++;
      end
    end
  endtask

  // Every system row of a channel holds the same 256 bytes, so the DTCM row
  // of a channel that fills the DTCM is known however far its pass went
  task automatic skew_saturate(int weights[CHANNELS], output desc_t descs[CHANNELS]);
    cas_arb_record record = cas_arb_record::get();
    record.clear_owners();
    foreach (descs[channel]) begin
      logic [31:0] dtcm = DMA_AREA + 32'(32'h800 * channel);
      logic [31:0] system = SYSTEM_AREA + 32'(32'h1_0000 * channel);
      logic [31:0] words[$];
      desc_t desc;
      desc.dir        = channel % 2 == 1;
      desc.src        = desc.dir ? system : dtcm;
      desc.dst        = desc.dir ? dtcm : system;
      desc.row_len    = SKEW_ROW;
      desc.row_count  = skew_rows;
      desc.src_stride = desc.dir ? SKEW_ROW : 0;
      desc.dst_stride = desc.dir ? 0 : SKEW_ROW;
      desc.irq        = 0;
      desc.last       = 0;
      desc.next       = DESC_AREA + 32'(32 * channel);
      descs[channel]  = desc;
      for (int word = 0; word < SKEW_ROW / 4; word++) words.push_back(env.host.next());
      if (desc.dir) begin
        for (int row = 0; row < skew_rows; row++) begin
          for (int word = 0; word < words.size(); word += 2)
          env.sysmem.write64(system + 32'(SKEW_ROW * row + 4 * word), {
                             words[word+1], words[word]}, 8'hFF);
        end
      end else begin
        foreach (words[word]) dtcm_image[dtcm+32'(4*word)] = words[word];
        env.host.write_words(dtcm, words);
      end
      own_channel(channel, desc, dtcm, system, weights[channel]);
    end
    env.dma_used = 1;
  endtask

  // Every channel aborted. The bursts of a channel go to the bus in order and
  // a write on the bus completes, so the rows written whole are the first of
  // the pass. Read data that the abort drops stays in the pool, which holds
  // less than two rows, so four rows read leave the DTCM row written whole.
  task automatic skew_release(desc_t descs[CHANNELS]);
    foreach (descs[channel]) env.host.poke(chan_reg(channel, DMA_CTRL), 32'd2);
    foreach (descs[channel]) begin
      desc_t desc = descs[channel];
      longint bytes = env.sysmem.bytes_by_range[channel];
      int rows = bytes / SKEW_ROW > skew_rows ? skew_rows : int'(bytes / SKEW_ROW);
      logic [31:0] words[$];
      int mismatches = 0;
      expect_aborted(channel);
      env.checks++;
      if (rows < 4) env.error($sformatf("dma_share_skewed: channel %0d moved %0d bytes", channel,
                                        bytes));
      if (desc.dir) begin
        env.host.read_words(desc.dst, SKEW_ROW / 4, words);
        foreach (words[word]) begin
          logic [63:0] expected = env.sysmem.read64(desc.src + 32'(4 * (word & ~1)));
          env.checks++;
          if (words[word] !== (word % 2 ? expected[63:32] : expected[31:0])) mismatches++;
        end
      end else begin
        for (int row = 0; row < rows; row++) begin
          for (int word = 0; word < SKEW_ROW / 4; word += 2) begin
            logic [63:0] seen = env.sysmem.read64(desc.dst + 32'(SKEW_ROW * row + 4 * word));
            env.checks++;
            if (seen !== {dtcm_image[desc.src+32'(4*word+4)], dtcm_image[desc.src+32'(4*word)]})
              mismatches++;
          end
        end
      end
      if (mismatches != 0)
        env.error($sformatf("dma_share_skewed: channel %0d has %0d words that differ", channel,
                            mismatches));
    end
  endtask

  task automatic dma_share_skewed();
    int settings[4][CHANNELS] = '{'{15, 1, 1, 1}, '{1, 1, 15, 1}, '{1, 15, 1, 1}, '{1, 1, 1, 15}};
    bit busy[CHANNELS] = '{1, 1, 1, 1};
    desc_t descs[CHANNELS];
    cas_prog prog = frame();
    bit reached;
    int outer = 8;
    void'($value$plusargs("outer=%d", outer));
    void'($value$plusargs("skew_rows=%d", skew_rows));
    load_stream(prog, outer, 0);
    finish(prog);
    edge_data();
    skew_saturate(settings[0], descs);

    load_stop  = 0;
    watch_stop = 0;
    skew_due   = 0;
    env.load_program(prog);
    foreach (descs[channel]) start_channel(channel);
    env.begin_run(prog);
    fork
      begin
        bit left_halt;
        env.wait_stop(800000, left_halt);
        watch_stop = 1;
        load_stop  = 1;
        env.end_run(prog, 800000, left_halt, reached);
      end
      skew_host();
      watch_arbiter();
      foreach (settings[setting]) begin
        string name = $sformatf("dma_share_skewed %0d,%0d,%0d,%0d", settings[setting][0],
                                settings[setting][1], settings[setting][2], settings[setting][3]);
        if (setting > 0) begin
          skew_weights = settings[setting];
          skew_due     = 1;
          wait (!skew_due);
        end
        measure_shares();
        judge_shares(name, settings[setting], busy);
      end
    join

    skew_release(descs);
    judge_waits("dma_share_skewed", 2 * SHARE_CYCLES);
    if (reached) env.compare_state();
  endtask

  // --------------------------------------------------------------------------
  // Descriptor store then START in the next bundle
  // --------------------------------------------------------------------------
  // The host leaves an old descriptor in place and saturates bank 0 with
  // FIXED bursts. The core overwrites word 0 with a new source, beside a
  // store of the other slot to bank 0 so that one of the two must wait, and
  // starts the channel one bundle later. The channel must fetch the new word.
  task automatic dma_store_order();
    desc_t descs[CHANNELS];
    cas_prog prog = frame();
    bit reached;
    logic [31:0] status;

    prog.add_ref(cas_enc::loopi(0, 0, 300, 0), "warm_end", FIX_END);
    prog.stop();
    prog.one(cas_enc::i("ADDI", 22, 22, 1));
    prog.label("warm_end");
    prog.li(1, DESC_AREA);
    prog.li(2, chan_reg(0, DMA_CTRL));
    prog.li(4, 32'h0000_9800);
    prog.one(cas_enc::u("MOVI", 12, 1));
    foreach (descs[channel]) begin
      desc_t desc;
      desc_t stale;
      desc.dir        = 1;
      desc.src        = SYSTEM_AREA + 32'h5_0000 + 32'(32'h1000 * channel);
      desc.dst        = DMA_AREA + 32'(32'h400 * channel);
      desc.row_len    = 64;
      desc.row_count  = 4;
      desc.src_stride = 128;
      desc.dst_stride = 64;
      desc.irq        = 0;
      desc.last       = 1;
      desc.next       = 0;
      stale           = desc;
      stale.src       = SYSTEM_AREA + 32'h4_0000 + 32'(32'h1000 * channel);
      descs[channel]  = desc;
      fill_source(stale);
      fill_source(desc);
      write_desc(DESC_AREA + 32'(64 * channel), stale);
      setup_channel(channel, DESC_AREA + 32'(64 * channel), 1, 0);

      prog.li(10, desc.src);
      prog.li(11, desc.dst);
      if (channel % 2 == 0) prog.add(cas_enc::m_imm("SD", 10, 1, 0));
      prog.add(cas_enc::m_imm("SW", 12, 4, 0));
      if (channel % 2 == 1) prog.add(cas_enc::m_imm("SD", 10, 1, 0));
      prog.stop();
      prog.one(cas_enc::m_imm("SW", 12, 2, 0));
      prog.one(cas_enc::i("ADDI", 1, 1, 64));
      prog.one(cas_enc::i("ADDI", 2, 2, 64));
      prog.one(cas_enc::i("ADDI", 4, 4, 64));
    end
    finish(prog);

    env.dma_used = 1;
    load_stop    = 0;
    watch_stop   = 0;
    env.load_program(prog);
    env.begin_run(prog);
    fork
      begin
        bit left_halt;
        env.wait_stop(100000, left_halt);
        watch_stop = 1;
        load_stop  = 1;
        env.end_run(prog, 100000, left_halt, reached);
      end
      host_load(HOST_AREA, 64, 1);
      watch_arbiter();
    join

    foreach (descs[channel]) begin
      wait_channel(channel, 20000, status);
      env.expect_equal($sformatf("channel %0d STATUS", channel), status, 32'h2);
      check_desc($sformatf("dma_store_order channel %0d", channel), descs[channel]);
    end
    $display("dma_store_order: %0d host write and %0d host read bursts on bank 0", host_writes,
             host_reads);
    env.checks++;
    if (host_writes < 2) env.error("dma_store_order: host load too light");
    judge_bounds("dma_store_order");
    if (reached) env.compare_state();
  endtask

  // --------------------------------------------------------------------------
  // MPU region shrunk under a channel in flight
  // --------------------------------------------------------------------------
  // Channel 0 in domain 1 fills 4 KiB at 0xC000 from slow system memory. The
  // core starts it, waits a random number of bundles and cuts the region to
  // its first 256 bytes. Rows are written in address order, so every word
  // from the denied one up must keep its marker.
  task automatic dma_mpu_reprogram();
    localparam logic [31:0] REGION = 32'h0000_C000;
    localparam logic [31:0] KEPT = 32'h0000_0100;
    localparam logic [31:0] SIZE = 32'h0000_1000;
    cas_prog prog = frame();
    desc_t desc;
    bit reached;
    logic [31:0] status;
    logic [31:0] err_addr;
    logic [31:0] value;
    logic [31:0] markers[$];
    logic [31:0] words[$];
    int spin = gen.range(1, 150);

    env.sysmem.latency_min = 30;
    env.sysmem.latency_max = 60;
    desc.dir               = 1;
    desc.src               = SYSTEM_AREA + 32'h8000;
    desc.dst               = REGION;
    desc.row_len           = 64;
    desc.row_count         = SIZE / 64;
    desc.src_stride        = 64;
    desc.dst_stride        = 64;
    desc.irq               = 0;
    desc.last              = 1;
    desc.next              = 0;
    fill_source(desc);
    for (int word = 0; word < int'(SIZE) / 4; word++) markers.push_back(32'hDEAD_0000 | 32'(word));
    env.host.write_words(REGION, markers);
    write_desc(DESC_AREA, desc);
    setup_channel(0, DESC_AREA, 1, 1);

    host_region(0, 32'h0, 32'hFFFF_FFC0, 3'b111, 24'o00000007);
    host_region(1, REGION, REGION + SIZE - 64, 3'b000, 24'o00000030);
    host_region(2, DESC_AREA, DESC_AREA, 3'b000, 24'o00000010);
    host_region(3, SYSTEM_AREA, SYSTEM_AREA + 32'hF_FFC0, 3'b000, 24'o00000010);
    env.host.poke(env.MPU + 32'(cas_pkg::MPU_CTRL), 32'd1);
    env.model.mpu_ctrl = 32'd1;

    prog.li(2, chan_reg(0, DMA_CTRL));
    prog.one(cas_enc::u("MOVI", 12, 1));
    prog.li(3, env.MPU + 32'h114);
    prog.li(13, REGION + KEPT - 64);
    prog.one(cas_enc::m_imm("SW", 12, 2, 0));
    prog.add_ref(cas_enc::loopi(0, 0, spin, 0), "spin_end", FIX_END);
    prog.stop();
    prog.one(cas_enc::i("ADDI", 22, 22, 1));
    prog.label("spin_end");
    prog.one(cas_enc::m_imm("SW", 13, 3, 0));
    finish(prog);

    env.dma_used = 1;
    env.run_and_compare(prog, 100000);
    wait_channel(0, 50000, status);
    env.host.peek(chan_reg(0, DMA_ERR_ADDR), err_addr);
    $display("dma_mpu_reprogram: %0d spin bundles, STATUS %08h, ERR_ADDR %08h", spin, status,
             err_addr);
    env.expect_equal("channel 0 STATUS", status, {20'd0, 4'(CAUSE_MPU_DTCM), 8'h04});
    env.checks++;
    if (err_addr < REGION + KEPT || err_addr >= REGION + SIZE || err_addr[2:0] != 0)
      env.error($sformatf("ERR_ADDR %08h is not a word of the removed part", err_addr));
    env.host.read_words(REGION, int'(SIZE) / 4, words);
    foreach (words[word]) begin
      logic [31:0] addr = REGION + 32'(4 * word);
      logic [63:0] source = env.sysmem.read64(desc.src + 32'(4 * word));
      logic [31:0] expected = (addr < err_addr) ? (word % 2 ? source[63:32] : source[31:0]) :
          markers[word];
      env.expect_equal($sformatf("DTCM %08h after the cut", addr), words[word], expected);
    end
    env.host.peek(env.SYS + 32'(cas_pkg::SYS_HIRQ_STATUS), value);
    env.expect_equal("HIRQ_STATUS DMA_ERR and DMA_DONE", value & 32'h0000_0FF0, 32'h0000_0100);
  endtask

  // --------------------------------------------------------------------------
  // Chains with IRQ bits and the host interrupt
  // --------------------------------------------------------------------------
  // Channel n runs three descriptors with IRQ bits n: none, first, last, all.
  task automatic dma_done_irq();
    logic [2:0] irq_bits[CHANNELS] = '{3'b000, 3'b001, 3'b100, 3'b111};
    cas_prog prog = frame();
    logic [31:0] status;
    logic [31:0] value;
    finish(prog);
    env.dma_used = 1;
    env.host.poke(env.SYS + 32'(cas_pkg::SYS_HIRQ_ENABLE), 32'h0000_0FF0);
    for (int channel = 0; channel < CHANNELS; channel++) begin
      desc_t chain[3];
      logic [31:0] first = DESC_AREA + 32'(32'h100 * channel);
      bit any_irq = (irq_bits[channel] != 0);
      foreach (chain[link]) begin
        desc_t desc;
        logic [31:0] dtcm = DMA_AREA + 32'(32'h800 * channel) + 32'(32'h200 * link);
        logic [31:0] system = SYSTEM_AREA + 32'h2_0000 + 32'(32'h1000 * channel) +
            32'(32'h400 * link);
        desc.dir        = gen.chance(50);
        desc.src        = desc.dir ? system : dtcm;
        desc.dst        = desc.dir ? dtcm : system;
        desc.row_len    = 32'(8 * gen.range(1, 8));
        desc.row_count  = 32'(gen.range(1, 4));
        desc.src_stride = 64;
        desc.dst_stride = 64;
        desc.irq        = irq_bits[channel][link];
        desc.last       = (link == 2);
        desc.next       = (link == 2) ? 32'h0 : first + 32'(32 * (link + 1));
        chain[link]     = desc;
        fill_source(desc);
        write_desc(first + 32'(32 * link), desc);
      end
      env.host.poke(env.SYS + 32'(cas_pkg::SYS_HIRQ_STATUS), 32'h0000_0FF0);
      env.expect_equal($sformatf("host_irq before channel %0d", channel), env.ctl.host_irq, 1'b0);
      setup_channel(channel, first, 1, 0);
      start_channel(channel);
      wait_channel(channel, 20000, status);
      env.expect_equal($sformatf("channel %0d STATUS", channel), status, 32'h2);
      env.host.peek(chan_reg(channel, DMA_CUR_DESC), value);
      env.expect_equal($sformatf("channel %0d CUR_DESC", channel), value, first + 32'd64);
      env.host.peek(env.SYS + 32'(cas_pkg::SYS_HIRQ_STATUS), value);
      env.expect_equal($sformatf("HIRQ_STATUS after channel %0d", channel), value & 32'h0FF0,
                       any_irq ? 32'h10 << channel : 32'h0);
      env.expect_equal($sformatf("host_irq after channel %0d", channel), env.ctl.host_irq, any_irq);
      env.host.poke(env.SYS + 32'(cas_pkg::SYS_HIRQ_STATUS), 32'h0000_0FF0);
      env.host.peek(env.SYS + 32'(cas_pkg::SYS_HIRQ_STATUS), value);
      env.expect_equal($sformatf("HIRQ_STATUS cleared after channel %0d", channel),
                       value & 32'h0FF0, 32'h0);
      env.expect_equal($sformatf("host_irq cleared after channel %0d", channel), env.ctl.host_irq,
                       1'b0);
      foreach (chain[link])
      check_desc($sformatf("dma_done_irq channel %0d link %0d", channel, link), chain[link]);
    end
    env.run_and_compare(prog);
  endtask

  // A scatter of Q0 in LS0, whose BASE puts every lane in bytes 2 and 3
  static function bit q0_scatter(qpp_request_t request);
    return request.port == 0 && request.engine == 0 && !request.rd && request.be == 8'h0C;
  endfunction

  // --------------------------------------------------------------------------
  // Scatter beside LS and DMA traffic on its banks
  // --------------------------------------------------------------------------
  // Q0 walks stride 8 from element 0 of a window whose BASE is halfword 1 of
  // its element slots, so every trip scatters to the next eight slots, one a
  // bank, and r1, r4, r5 and r6 follow lanes 0, 2, 3 and 5. The bundle after
  // the scatter writes halfword 0 of the lane 0 slot, a read-modify-write of
  // the word the scatter has just written, and reads the lane 3 word. A VST
  // later overwrites the scattered halfwords of lanes 6 and 7, and an LD reads
  // lane 2. Q1 gathers and scatters on the interleaver of K = 1,008 between.
  // The DMA and INCR host bursts use every bank throughout.
  task automatic qpp_scatter_traffic();
    localparam logic [31:0] SLOTS = 32'h0000_3000;
    localparam int TRIPS = 60;
    int weights[CHANNELS] = '{1, 2, 3, 4};
    desc_t descs[CHANNELS];
    cas_arb_record record = cas_arb_record::get();
    cas_prog prog = frame();
    qpp_request_t requests[longint];
    int scatters = 0;
    int scatters_waited = 0;
    int followers = 0;
    int followers_waited = 0;
    int longest = 0;
    bit reached;

    edge_values(prog);
    random_predicates(prog);
    qpp_start[0] = qpp_stride(SLOTS + 32'd2, 0, 512);
    qpp_start[1] = qpp_ascending(QPP_WINDOW[1], gen.range(0, 1007), 1008, 55, 84);
    qpp_setup(prog);
    prog.li(1, SLOTS);
    prog.li(4, SLOTS + 32'd16);
    prog.li(5, SLOTS + 32'd24);
    prog.li(6, SLOTS + 32'd44);
    prog.li(7, 32'h0000_2000);
    prog.li(8, 32'h0000_2400);
    prog.li(21, 32'(gen.range(0, 255)));

    prog.add_ref(cas_enc::loopi(0, 0, TRIPS, 0), "scatter_trips", FIX_END);
    prog.stop();
    prog.add(cas_enc::vstq(2, 0, 3));
    prog.add(cas_enc::v0("VADD", 2, 2, 1));
    prog.add(cas_enc::v1("VXOR", 3, 3, 2));
    prog.add(cas_enc::i("ADDI", 21, 21, 37));
    prog.stop();
    prog.add(cas_enc::m_imm("SH", 21, 1, 32));
    prog.add(cas_enc::m_imm("LW", 11, 5, 16));
    prog.add(cas_enc::v1("VADD", 4, 4, 3));
    prog.stop();
    prog.add(cas_enc::vldq(8, 1, 5));
    prog.add(cas_enc::qgetp(9, 0));
    prog.add(cas_enc::pmov(3, 21));
    prog.stop();
    prog.add(cas_enc::m_imm("VST", 3, 6, 4));
    prog.add(cas_enc::m_imm("LD", 12, 4, 8));
    prog.stop();
    prog.add(cas_enc::qgeth(10, 0));
    prog.add(cas_enc::vstq(4, 1, 6));
    prog.add(cas_enc::r("XOR", 14, 11, 12));
    prog.stop();
    prog.add(cas_enc::m_imm("LW", 15, 7, 1));
    prog.add(cas_enc::m_imm("SW", 14, 8, 1));
    prog.add(cas_enc::r("ADD", 21, 21, 15));
    prog.stop();
    prog.label("scatter_trips");
    finish(prog);
    edge_data();
    qpp_start_data();
    dma_saturate(weights, descs);

    record.ls_log.delete();
    record.ls_logging = 1;
    load_stop         = 0;
    watch_stop        = 0;
    env.load_program(prog);
    foreach (descs[channel]) start_channel(channel);
    env.begin_run(prog);
    fork
      begin
        bit left_halt;
        env.wait_stop(200000, left_halt);
        watch_stop = 1;
        load_stop  = 1;
        env.end_run(prog, 200000, left_halt, reached);
      end
      host_load(HOST_AREA, 64, 0);
      watch_arbiter();
    join
    record.ls_logging = 0;
    dma_release("qpp_scatter_traffic", descs);

    // Scatters of Q0, told from the SH and VST of the window by their byte
    // enables, and the requests of the bundle after each
    qpp_requests(requests);
    foreach (requests[key]) begin
      if (!q0_scatter(requests[key])) continue;
      scatters++;
      if (requests[key].wait_cycles > 0) scatters_waited++;
    end
    foreach (record.ls_log[index]) begin
      longint previous = 2 * (record.ls_log[index].bundle - 1);
      int wait_cycles = record.ls_log[index].wait_cycles;
      if (!requests.exists(previous) || !q0_scatter(requests[previous])) continue;
      followers++;
      if (wait_cycles > 0) followers_waited++;
      if (wait_cycles > longest) longest = wait_cycles;
    end
    $display("qpp_scatter_traffic: %0d scatters in LS0, %0d waited", scatters, scatters_waited);
    $display("qpp_scatter_traffic: %0d banks requested by the next bundle, %0d waited, longest %0d",
             followers, followers_waited, longest);
    judge_bounds("qpp_scatter_traffic");
    env.checks++;
    if (scatters < TRIPS / 2)
      env.error($sformatf("qpp_scatter_traffic: only %0d scatters of %0d trips", scatters, TRIPS));
    env.checks++;
    if (scatters_waited == 0) env.error("qpp_scatter_traffic: no scatter waited for its banks");
    env.checks++;
    if (followers_waited == 0)
      env.error("qpp_scatter_traffic: no access after a scatter waited for its bank");
    env.checks++;
    if (host_writes < 2) env.error("qpp_scatter_traffic: host load too light");
    env.checks++;
    if (env.sb.traps != 0)
      env.error($sformatf("qpp_scatter_traffic: %0d traps in a program with none", env.sb.traps));
    if (reached) env.compare_state();
  endtask

  // --------------------------------------------------------------------------
  // Dispatch
  // --------------------------------------------------------------------------
  virtual task automatic run_test(string name, output bit known);
    known = 1;
    case (name)
      "dma_load": dma_load();
      "dma_share_skewed": dma_share_skewed();
      "dma_store_order": dma_store_order();
      "dma_mpu_reprogram": dma_mpu_reprogram();
      "dma_done_irq": dma_done_irq();
      "qpp_scatter_traffic": qpp_scatter_traffic();
      default: super.run_test(name, known);
    endcase
  endtask
endclass
