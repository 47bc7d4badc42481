// ============================================================================
// tb_lsu.sv : load-store unit and MPU testbench top
// ============================================================================
module tb_lsu
  import cas_pkg::*;
  import cas_lsu_tb_pkg::*;
#(
    parameter bit BUILD_M = 1'b1
);

  localparam int ROW_W = BUILD_M ? DTCM_ROW_W_M : DTCM_ROW_W_N;
  localparam int unsigned DTCM_SIZE = BUILD_M ? DTCM_SIZE_M : DTCM_SIZE_N;

  localparam int HALF_PERIOD = 5;
  localparam int WATCHDOG = 2000;
  localparam int SUPER_BUNDLES = 15000;
  localparam int USER_BUNDLES = 10000;
  localparam int USER_DOMAIN = 2;
  localparam int QPP_BUNDLES = 6000;
  localparam int QPP_DEBUG_WRITES = 40;

  // --------------------------------------------------------------------------
  // Clock, reset and units
  // --------------------------------------------------------------------------
  logic clk;
  logic rst;

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = !clk;
  end

  cas_dtcm_if #(.ROW_W(ROW_W)) dtcm_if[2] ();
  cas_mpu_if mpu_if[5] ();
  cas_regbus_if core_rb ();
  cas_regbus_if mpu_rb ();

  ls_issue_t [ 1:0]              issue;
  logic                          ex1_adv;
  logic                          ex2_commit;
  logic                          flush;
  ls_ex2_t   [ 1:0]              ex2;
  logic                          hold;
  logic                          stall;
  logic                          sync;
  ld_tag_t   [ 1:0][LD_TAGS-1:0] ld_tags;
  ls_wb_t    [ 1:0]              wb;
  logic                          pending;
  trap_req_t                     trap_req;
  trap_sts_t                     trap_sts;
  logic                          host_pending;
  logic                          dma_pending;
  logic                          mpu_lock;
  logic                          mpu_changed;
  logic                          fault;
  logic      [31:0]              fault_addr;
  logic      [31:0]              fault_synd;
  logic                          dbg_qpp_we;
  logic      [ 4:0]              dbg_qpp_idx;
  logic      [31:0]              dbg_qpp_wdata;
  logic      [31:0]              dbg_qpp_rdata;

  cas_lsu #(
      .BUILD_M(BUILD_M),
      .ROW_W  (ROW_W)
  ) u_lsu (
      .clk       (clk),
      .rst       (rst),
      .issue     (issue),
      .ex1_adv   (ex1_adv),
      .ex2_commit(ex2_commit),
      .flush     (flush),
      .priv      (trap_sts.priv),
      .domain    (trap_sts.domain),
      .ex2       (ex2),
      .hold      (hold),
      .stall     (stall),
      .sync      (sync),
      .ld_tags   (ld_tags),
      .wb        (wb),
      .pending   (pending),
      .mpu_ls0   (mpu_if[0]),
      .mpu_ls1   (mpu_if[1]),
      .dtcm_ls0  (dtcm_if[0]),
      .dtcm_ls1  (dtcm_if[1]),
      .core_rb      (core_rb),
      .dbg_qpp_we   (dbg_qpp_we),
      .dbg_qpp_idx  (dbg_qpp_idx),
      .dbg_qpp_wdata(dbg_qpp_wdata),
      .dbg_qpp_rdata(dbg_qpp_rdata)
  );

  cas_mpu u_mpu (
      .clk         (clk),
      .rst         (rst),
      .core_rst    (rst),
      .mpu_rb      (mpu_rb),
      .fetch       (mpu_if[2]),
      .ls0         (mpu_if[0]),
      .ls1         (mpu_if[1]),
      .dma         (mpu_if[3]),
      .host        (mpu_if[4]),
      .trap_req    (trap_req),
      .trap_sts    (trap_sts),
      .ls_pending  (pending),
      .host_pending(host_pending),
      .dma_pending (dma_pending),
      .mpu_lock    (mpu_lock),
      .mpu_changed (mpu_changed),
      .fault       (fault),
      .fault_addr  (fault_addr),
      .fault_synd  (fault_synd)
  );

  // --------------------------------------------------------------------------
  // Errors and counters
  // --------------------------------------------------------------------------
  ref_model    model;
  int unsigned errors;
  string       first_error;
  int unsigned count_commit;
  int unsigned count_fault     [cause_e];
  int unsigned count_refused;
  int unsigned count_merge;
  int unsigned count_skid;
  int unsigned count_drain;
  int unsigned count_ctrl;
  int unsigned count_load;
  int unsigned count_lookup;
  int unsigned count_mpu_write;
  int unsigned count_directed;
  int unsigned count_status;
  int unsigned count_qpp_access;
  int unsigned count_qpp_partial;
  int unsigned count_qpp_readback;
  int unsigned count_qpp_commit_flush;
  int unsigned count_qpp_debug;

  function automatic void fail(string text);
    if (errors == 0) first_error = text;
    errors++;
    if (errors <= 20) $display("[%0t] ERROR %s", $time, text);
  endfunction

  // --------------------------------------------------------------------------
  // DTCM responder with random refusals
  // --------------------------------------------------------------------------
  logic         [1:0]                            gnt;
  logic         [1:0]                            rvalid;
  logic         [1:0][DTCM_BANKS-1:0][     63:0] rdata;
  int unsigned                                   refuse_pct;
  byte unsigned                                  dtcm_mem   [DTCM_BYTES];

  logic         [1:0]                            d_req;
  logic         [1:0][DTCM_BANKS-1:0]            d_sel;
  logic         [1:0][DTCM_BANKS-1:0][ROW_W-1:0] d_row;
  logic         [1:0][DTCM_BANKS-1:0][      1:0] d_rd;
  logic         [1:0][DTCM_BANKS-1:0][      7:0] d_be;
  logic         [1:0][DTCM_BANKS-1:0][     63:0] d_wdata;

  for (genvar port = 0; port < 2; port++) begin : g_dtcm
    assign dtcm_if[port].gnt    = gnt[port];
    assign dtcm_if[port].rvalid = rvalid[port];
    assign dtcm_if[port].rdata  = rdata[port];
    assign dtcm_if[port].rerr   = '0;
    assign d_req[port]          = dtcm_if[port].req;
    assign d_sel[port]          = dtcm_if[port].bank_sel;
    assign d_row[port]          = dtcm_if[port].row;
    assign d_rd[port]           = dtcm_if[port].rd;
    assign d_be[port]           = dtcm_if[port].be;
    assign d_wdata[port]        = dtcm_if[port].wdata;
  end

  // Fetch, DMA and host lookups driven by the bench
  logic        [2:0]       lk_valid;
  logic        [2:0][31:0] lk_first;
  logic        [2:0][31:0] lk_last;
  mpu_access_e [2:0]       lk_access;
  logic        [2:0]       lk_priv;
  logic        [2:0][ 2:0] lk_domain;
  logic        [2:0]       lk_allow;

  for (genvar port = 0; port < 3; port++) begin : g_lookup
    assign mpu_if[port+2].valid      = lk_valid[port];
    assign mpu_if[port+2].addr_first = lk_first[port];
    assign mpu_if[port+2].addr_last  = lk_last[port];
    assign mpu_if[port+2].window     = 1'b0;
    assign mpu_if[port+2].access     = lk_access[port];
    assign mpu_if[port+2].priv       = lk_priv[port];
    assign mpu_if[port+2].domain     = lk_domain[port];
    assign lk_allow[port]            = mpu_if[port+2].allow;
  end

  function automatic logic [DTCM_BANKS-1:0] read_banks(logic [DTCM_BANKS-1:0][1:0] halves);
    for (int b = 0; b < DTCM_BANKS; b++) read_banks[b] = |halves[b];
  endfunction

  function automatic int unsigned word_addr(int unsigned bank, logic [ROW_W-1:0] row);
    return (row * DTCM_BANKS + bank) * 8;
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      rvalid <= '0;
    end else begin
      for (int port = 0; port < 2; port++) begin
        rvalid[port] <= d_req[port] && gnt[port] && |(d_sel[port] & read_banks(d_rd[port]));
        for (int bank = 0; bank < DTCM_BANKS; bank++) begin
          if (d_req[port] && gnt[port] && d_sel[port][bank]) begin
            for (int n = 0; n < 8; n++) begin
              rdata[port][bank][8*n+:8] <= dtcm_mem[word_addr(bank, d_row[port][bank])+n];
            end
          end
        end
      end
      for (int port = 0; port < 2; port++) begin
        for (int bank = 0; bank < DTCM_BANKS; bank++) begin
          if (d_req[port] && gnt[port] && d_sel[port][bank]) begin
            for (int n = 0; n < 8; n++) begin
              if (d_be[port][bank][n]) begin
                dtcm_mem[word_addr(bank, d_row[port][bank])+n] = d_wdata[port][bank][8*n+:8];
              end
            end
          end
        end
      end
    end
  end

  task automatic drive_grants();
    for (int port = 0; port < 2; port++) begin
      gnt[port] = d_req[port] && ($urandom_range(99) >= refuse_pct);
    end
    // One owner a bank, as the arbiter guarantees
    if (gnt[0] && gnt[1] && |(d_sel[0] & d_sel[1])) gnt[1] = 1'b0;
    for (int port = 0; port < 2; port++) begin
      if (d_req[port] && !gnt[port]) count_refused++;
    end
  endtask

  // --------------------------------------------------------------------------
  // Register bus: MPU and TRAP pages to the MPU, a loop page model, the rest refused
  // --------------------------------------------------------------------------
  logic [31:0] loop_reg   [LOOP_WORDS];
  logic        loop_busy;
  logic        host_sel;
  logic        host_req;
  logic        host_we;
  logic [15:0] host_addr;
  logic [31:0] host_wdata;
  logic [ 3:0] core_page;
  logic        loop_err;
  logic        bus_accept;
  logic        bus_promise;

  assign core_page     = core_rb.addr[15:12];
  assign loop_err      = core_rb.addr[11:0] >= 12'(4 * LOOP_WORDS);

  assign mpu_rb.req    = host_sel ? host_req : core_rb.req && core_page inside {4'h4, 4'h5, 4'h6};
  assign mpu_rb.we     = host_sel ? host_we : core_rb.we;
  assign mpu_rb.addr   = host_sel ? host_addr : core_rb.addr;
  assign mpu_rb.wdata  = host_sel ? host_wdata : core_rb.wdata;
  assign mpu_rb.priv   = host_sel ? 1'b0 : core_rb.priv;
  assign mpu_rb.host   = host_sel;
  assign mpu_rb.commit = host_sel ? 1'b1 : core_rb.commit;

  always_comb begin
    if (core_page inside {4'h4, 4'h5, 4'h6}) begin
      core_rb.ready = mpu_rb.ready && !host_sel;
      core_rb.err   = mpu_rb.err;
      core_rb.rdata = mpu_rb.rdata;
    end else if (core_page == 4'h3) begin
      core_rb.ready = !loop_busy;
      core_rb.err   = core_rb.req && loop_err;
      core_rb.rdata = loop_err ? '0 : loop_reg[core_rb.addr[4:2]];
    end else begin
      core_rb.ready = 1'b1;
      core_rb.err   = core_rb.req;
      core_rb.rdata = '0;
    end
  end

  // A write answered ready without error is promised the next cycle, as the
  // system arbiter does. Nothing on this side may then refuse it.
  assign bus_accept = core_rb.req && core_rb.ready && !core_rb.err && core_rb.we && !bus_promise;

  always @(posedge clk) begin
    bus_promise <= !rst && bus_accept;
  end

  assign core_rb.promise = bus_promise;

  always @(posedge clk) begin
    if (rst) begin
      loop_busy <= 1'b0;
      for (int i = 0; i < LOOP_WORDS; i++) loop_reg[i] <= '0;
    end else begin
      loop_busy <= $urandom_range(3) == 0 && !bus_accept;
      if (core_rb.req && core_rb.we && core_rb.ready && core_rb.commit && !core_rb.err &&
          core_page == 4'h3) begin
        loop_reg[core_rb.addr[4:2]] <= core_rb.wdata;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  bundle_t        stream    [$];
  bit      [31:0] next_pc;
  bit      [31:0] last_base;
  int unsigned    commit_flush_pct;

  function automatic int unsigned roll(int unsigned top);
    return $urandom_range(top);
  endfunction

  function automatic bit [5:0] pick_opcode();
    int unsigned choice;
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < 18) return LS_VLD;
    if (pick < 36) return LS_VST;
    choice = roll(9);
    case (choice)
      0: return LS_LB;
      1: return LS_LBU;
      2: return LS_LH;
      3: return LS_LHU;
      4: return LS_LW;
      5: return LS_LD;
      6: return LS_SB;
      7: return LS_SH;
      8: return LS_SW;
      default: return LS_SD;
    endcase
  endfunction

  function automatic bit [15:0] ctrl_offset(bit store);
    int unsigned choice;
    bit [11:0] loop_offset;
    bit [11:0] mpu_offset;
    bit [11:0] trap_offset;
    loop_offset = 12'($urandom_range(4 * LOOP_WORDS + 3)) & ~12'd3;
    mpu_offset = store ? 12'h1F0 | 12'($urandom_range(3) * 4) : 12'($urandom_range(511)) & ~12'd3;
    trap_offset = store ? (($urandom_range(1) == 0) ? 12'h018 : 12'h008) :
        12'($urandom_range(31)) & ~12'd3;
    choice = roll(9);
    case (choice)
      0, 1, 2, 3: return {4'h3, loop_offset};
      4: return {4'h4, mpu_offset};
      5, 6: return {4'h5, trap_offset};
      7: return {4'h0, 12'h004};
      8: return {4'h7, 12'h000};
      default: return {4'h8, 12'h010};
    endcase
  endfunction

  function automatic syl_t random_syl(bit near);
    int unsigned choice;
    syl_t        syl;
    int unsigned area;
    int unsigned align;
    syl.valid  = 1'b1;
    syl.opcode = pick_opcode();
    syl.rt     = 5'($urandom);
    syl.amode  = 2'($urandom);
    syl.imm7   = 7'($urandom);
    syl.cimm   = 1'($urandom);
    syl.sdata  = {$urandom, $urandom};
    syl.vdata  = {$urandom, $urandom, $urandom, $urandom};
    choice     = roll(9);
    case (choice)
      0, 1, 2: syl.mask = 8'hFF;
      3:       syl.mask = 8'h00;
      4, 5:    syl.mask = 8'((1 << $urandom_range(7)) - 1);
      default: syl.mask = 8'($urandom);
    endcase
    syl.inc = (syl.amode == 2'd3) ? 32'(1 << $urandom_range(7)) : 32'($signed(8'($urandom)));
    syl.desc = {16'(op_size(syl.opcode) * $urandom_range(4, 64)), 16'($urandom)};

    area = near ? 100 : $urandom_range(99);
    if (area < 35) begin
      syl.base = 32'h1000 + $urandom_range(255);
    end else if (area < 50) begin
      syl.base = 32'h1FE0 + $urandom_range(63);
    end else if (area < 58) begin
      syl.base = DTCM_SIZE - 32 + $urandom_range(47);
    end else if (area < 68) begin
      syl.base = $urandom_range(DTCM_SIZE - 1);
    end else if (area < 85) begin
      syl.opcode = ($urandom_range(1) == 0) ? LS_LW : LS_SW;
      syl.base   = {12'h000, 4'hF, ctrl_offset(op_store(syl.opcode))};
    end else if (area < 90) begin
      syl.base = ITCM_BASE + $urandom_range(255);
    end else if (area < 93) begin
      syl.base = 32'h0010_0000 + $urandom_range(255);
    end else if (area < 100) begin
      syl.base = 32'h1000 + $urandom_range(255);
    end else begin
      syl.base = last_base + 32'($signed(5'($urandom)));
    end

    // Mostly aligned, so that accesses get past the first check
    align = op_align(syl.opcode);
    if ($urandom_range(9) != 0 && !(area >= 68 && area < 85)) begin
      syl.base = syl.base & ~(align - 1);
    end

    // Small circular buffers around the base, so that steps land on both edges
    if (syl.amode == 2'd2 && $urandom_range(1) == 0) begin
      int unsigned length;
      int unsigned below;
      length = $urandom_range(2, 6);
      below = $urandom_range(length - 1);
      syl.desc = {
        16'(length * op_size(syl.opcode)), 16'(syl.base[15:0] - 16'(below * op_size(syl.opcode)))
      };
      syl.imm7[6:2] = 5'($signed(length - below) - 5'($urandom_range(2)));
      if (!syl.cimm) syl.inc = 32'($signed(syl.imm7[6:2])) * op_size(syl.opcode);
    end
    last_base = syl.base;
    return syl;
  endfunction

  function automatic bundle_t random_bundle();
    int unsigned choice;
    bundle_t bundle;
    bundle.kind = BUNDLE_NORMAL;
    bundle.pc   = next_pc;
    next_pc += 12;
    bundle.slot[0].valid = 1'b0;
    bundle.slot[1].valid = 1'b0;
    choice = roll(9);
    case (choice)
      0: ;
      1, 2: bundle.slot[$urandom_range(1)] = random_syl(1'b0);
      default: begin
        bundle.slot[0] = random_syl(1'b0);
        bundle.slot[1] = random_syl($urandom_range(2) == 0);
      end
    endcase
    return bundle;
  endfunction

  function automatic bundle_t ctrl_bundle(bit [15:0] offset, bit [31:0] data);
    bundle_t bundle;
    bundle.kind = BUNDLE_NORMAL;
    bundle.pc   = next_pc;
    next_pc += 4;
    bundle.slot[0]        = '{default: '0};
    bundle.slot[1]        = '{default: '0};
    bundle.slot[0].valid  = 1'b1;
    bundle.slot[0].opcode = LS_SW;
    bundle.slot[0].base   = {16'h000F, offset};
    bundle.slot[0].sdata  = 64'(data);
    return bundle;
  endfunction

  function automatic bundle_t mode_bundle(bundle_kind_e kind);
    bundle_t bundle;
    bundle.kind = kind;
    bundle.pc   = next_pc;
    next_pc += 4;
    bundle.slot[0] = '{default: '0};
    bundle.slot[1] = '{default: '0};
    return bundle;
  endfunction

  function automatic syl_t make_syl(bit [5:0] opcode, bit [31:0] base, bit [7:0] mask);
    syl_t syl;
    syl        = '{default: '0};
    syl.valid  = 1'b1;
    syl.opcode = opcode;
    syl.rt     = 5'd6;
    syl.imm7   = 7'd1;
    syl.base   = base;
    syl.mask   = mask;
    syl.sdata  = {$urandom, $urandom};
    syl.vdata  = {$urandom, $urandom, $urandom, $urandom};
    return syl;
  endfunction

  // A bundle whose outcome is also stated here, independent of the model
  task automatic directed(syl_t first, syl_t second, cause_e cause);
    bundle_t bundle;
    bundle.kind         = BUNDLE_NORMAL;
    bundle.pc           = next_pc;
    bundle.slot[0]      = first;
    bundle.slot[1]      = second;
    bundle.directed     = 1'b1;
    bundle.expect_cause = cause;
    next_pc += 8;
    stream.push_back(bundle);
  endtask

  task automatic directed_user();
    syl_t none;
    none = '{default: '0};
    directed(make_syl(LS_VLD, 32'h1FF8, 8'hFF), none, CAUSE_LOAD_FAULT);
    directed(make_syl(LS_VLD, 32'h1FF8, 8'h0F), none, CAUSE_NONE);
    directed(make_syl(LS_VST, 32'h1FF2, 8'h7F), none, CAUSE_NONE);
    directed(make_syl(LS_VST, 32'h1FF2, 8'hFF), none, CAUSE_STORE_FAULT);
    directed(make_syl(LS_VST, 32'h1FF1, 8'h01), none, CAUSE_MISALIGNED);
    directed(make_syl(LS_VST, 32'h1FF1, 8'h00), none, CAUSE_NONE);
    directed(make_syl(LS_LW, 32'h0FFC, 8'h00), none, CAUSE_NONE);
    directed(make_syl(LS_SW, 32'h0FFC, 8'h00), none, CAUSE_STORE_FAULT);
    directed(make_syl(LS_VLD, 32'h0FF8, 8'hFF), none, CAUSE_NONE);
    directed(make_syl(LS_LD, 32'h1FFC, 8'h00), none, CAUSE_MISALIGNED);
    directed(make_syl(LS_VST, 32'h1100, 8'hFF), make_syl(LS_VLD, 32'h1104, 8'hFF), CAUSE_NONE);
    directed(make_syl(LS_SD, 32'h1108, 8'h00), make_syl(LS_SW, 32'h110C, 8'h00), CAUSE_NONE);
    directed(make_syl(LS_VLD, 32'h1100, 8'hFF), make_syl(LS_LD, 32'h1108, 8'h00), CAUSE_NONE);
    directed(make_syl(LS_LW, 32'hF3000, 8'h00), make_syl(LS_LW, 32'hF3004, 8'h00),
             CAUSE_MMIO_FAULT);
    directed(make_syl(LS_SW, 32'hF3008, 8'h00), make_syl(LS_LW, 32'hF3008, 8'h00),
             CAUSE_MMIO_FAULT);
    directed(make_syl(LS_LW, 32'hF3004, 8'h00), none, CAUSE_NONE);
    directed(make_syl(LS_LW, 32'hF5018, 8'h00), none, CAUSE_PRIVILEGED);
    directed(make_syl(LS_LW, 32'hF3002, 8'h00), none, CAUSE_MISALIGNED);
  endtask

  task automatic directed_supervisor();
    syl_t none;
    none = '{default: '0};
    directed(make_syl(LS_SW, 32'hF41F4, 8'h00), make_syl(LS_VLD, 32'h1100, 8'h01),
             CAUSE_MPU_CONFLICT);
    directed(make_syl(LS_SW, 32'hF41F4, 8'h00), make_syl(LS_VLD, 32'h1100, 8'h00), CAUSE_NONE);
    directed(make_syl(LS_VLD, DTCM_SIZE - 8, 8'h0F), none, CAUSE_NONE);
    directed(make_syl(LS_VLD, DTCM_SIZE - 8, 8'h1F), none, CAUSE_LOAD_FAULT);
    directed(make_syl(LS_VST, 32'h1FFA, 8'hFF), none, CAUSE_STORE_FAULT);
    directed(make_syl(LS_VLD, 32'h1FFA, 8'hFF), none, CAUSE_NONE);
    directed(make_syl(LS_LW, ITCM_BASE, 8'h00), none, CAUSE_LOAD_FAULT);
    directed(make_syl(LS_SW, 32'h0010_0000, 8'h00), none, CAUSE_STORE_FAULT);
    directed(make_syl(LS_LH, 32'hF5018, 8'h00), none, CAUSE_LOAD_FAULT);
    directed(make_syl(LS_LW, 32'hF5020, 8'h00), none, CAUSE_MMIO_FAULT);
    directed(make_syl(LS_LW, 32'hF7000, 8'h00), none, CAUSE_MMIO_FAULT);
    directed(make_syl(LS_LW, 32'hF5018, 8'h00), make_syl(LS_LB, 32'h1000, 8'h00), CAUSE_NONE);

    // Every trap register written and read back
    stream.push_back(ctrl_bundle(16'h5000, 32'h0004_1237));
    stream.push_back(ctrl_bundle(16'h5004, 32'h8000_0FE9));
    stream.push_back(ctrl_bundle(16'h5010, 32'h0004_0803));
    stream.push_back(ctrl_bundle(16'h5014, 32'h0000_0005));
    for (int offset = 0; offset <= 'h18; offset += 4) begin
      directed(make_syl(LS_LW, 32'hF5000 + offset, 8'h00), none, CAUSE_NONE);
    end
    stream.push_back(ctrl_bundle(16'h5014, 32'h0000_0000));
  endtask

  function automatic ls_issue_t to_issue(syl_t syl);
    ls_issue_t issued;
    issued       = '0;
    issued.valid = syl.valid;
    issued.op    = {syl.opcode, syl.rt, 5'd0, syl.amode, syl.imm7, 3'd0};
    if (op_qpp(syl.opcode)) begin
      issued.op = {syl.opcode, syl.rt, 10'd0, syl.q, 6'd0};
    end else if (syl.amode == 2'd2) begin
      issued.op[4] = syl.cimm;
      issued.op[3] = 1'b0;
    end
    issued.base  = syl.base;
    issued.desc  = syl.desc;
    issued.inc   = syl.inc;
    issued.sdata = syl.sdata;
    issued.vdata = syl.vdata;
    issued.mask  = syl.mask;
    return issued;
  endfunction

  // --------------------------------------------------------------------------
  // Decode stand-in: EX1 and EX2, commit, trap
  // --------------------------------------------------------------------------
  bundle_t     ex1_bundle;
  bit          ex1_valid;
  bundle_t     ex2_bundle;
  bit          ex2_valid;
  wb_exp_t     expected    [2][$];
  int unsigned idle_cycles;

  function automatic cause_e dut_bundle_cause(output bit [31:0] value);
    cause_e order[7];
    order = '{
        CAUSE_PRIVILEGED,
        CAUSE_MISALIGNED,
        CAUSE_QPP_FAULT,
        CAUSE_LOAD_FAULT,
        CAUSE_STORE_FAULT,
        CAUSE_MMIO_FAULT,
        CAUSE_MPU_CONFLICT
    };
    value = '0;
    foreach (order[i]) begin
      for (int s = 0; s < 2; s++) begin
        if (ex2_bundle.slot[s].valid && ex2[s].fault && ex2[s].cause == order[i]) begin
          value = ex2[s].tval;
          return order[i];
        end
      end
    end
    return CAUSE_NONE;
  endfunction

  task automatic step();
    cause_e        want;
    cause_e        got;
    bit     [31:0] want_tval;
    bit     [31:0] got_tval;
    bit            leave;

    @(negedge clk);
    issue[0] = ex1_valid ? to_issue(ex1_bundle.slot[0]) : '0;
    issue[1] = ex1_valid ? to_issue(ex1_bundle.slot[1]) : '0;
    drive_grants();
    // The other requesters start nothing new while a write is promised
    if ($urandom_range(63) == 0 && (host_pending || !bus_promise)) host_pending = !host_pending;
    if ($urandom_range(63) == 0 && (dma_pending || !bus_promise)) dma_pending = !dma_pending;
    random_lookups();
    #1;

    ex2_commit = 1'b0;
    flush      = 1'b0;
    trap_req   = '0;
    leave      = ex2_valid && !hold && !stall;
    if (leave) begin
      want = model.bundle_check(ex2_bundle, want_tval);
      got  = dut_bundle_cause(got_tval);
      if (ex2_bundle.directed) begin
        count_directed++;
        if (want != ex2_bundle.expect_cause) begin
          fail($sformatf(
               "pc %h: model gives %s, directed case states %s",
               ex2_bundle.pc,
               want.name(),
               ex2_bundle.expect_cause.name()
               ));
        end
      end
      if (got != want || (got != CAUSE_NONE && got_tval != want_tval)) begin
        fail($sformatf(
             "pc %h: fault %s tval %h, expected %s tval %h",
             ex2_bundle.pc,
             got.name(),
             got_tval,
             want.name(),
             want_tval
             ));
      end
      if (want != CAUSE_NONE) begin
        count_fault[want]++;
        flush          = 1'b1;
        trap_req.trap  = 1'b1;
        trap_req.fault = 1'b1;
        trap_req.cause = want;
        trap_req.epc   = ex2_bundle.pc;
        trap_req.tval  = want_tval;
        model.trap_entry(ex2_bundle.pc, want, want_tval);
        if (ex1_valid) stream.push_front(ex1_bundle);
        stream.push_front(mode_bundle(BUNDLE_RETT));
        ex1_valid = 1'b0;
        ex2_valid = 1'b0;
      end else begin
        ex2_commit = 1'b1;
        count_commit++;
        for (int s = 0; s < 2; s++) begin
          // QPP syllables write no base register
          if (ex2_bundle.slot[s].valid && !op_qpp(ex2_bundle.slot[s].opcode) &&
              ex2[s].ptr != new_base(ex2_bundle.slot[s])) begin
            fail($sformatf(
                 "pc %h slot %0d: pointer %h, expected %h",
                 ex2_bundle.pc,
                 s,
                 ex2[s].ptr,
                 new_base(
                     ex2_bundle.slot[s]
                 )
                 ));
          end
        end
        if (u_lsu.merge) count_merge++;
        if (core_rb.req) count_ctrl++;
        for (int s = 0; s < 2; s++) begin
          if (ex2_bundle.slot[s].valid && op_qpp_access(ex2_bundle.slot[s].opcode)) begin
            count_qpp_access++;
            if (ex2_bundle.slot[s].mask != 8'hFF) count_qpp_partial++;
          end
          if (ex2_bundle.slot[s].valid && ex2_bundle.slot[s].opcode inside {LS_QGETB, LS_QGETP,
                                                                           LS_QGETH}) begin
            count_qpp_readback++;
          end
        end
        // A committing bundle may also flush, as a taken branch or a TRAP does
        if (roll(99) < commit_flush_pct) begin
          flush = 1'b1;
          if (bundle_has_qpp(ex2_bundle)) count_qpp_commit_flush++;
          if (ex1_valid) stream.push_front(ex1_bundle);
          ex1_valid = 1'b0;
        end
        model.commit(ex2_bundle, expected);
        if (ex2_bundle.kind == BUNDLE_RETT) begin
          trap_req.rett = 1'b1;
          model.trap_return();
        end else if (ex2_bundle.kind == BUNDLE_TRAP) begin
          trap_req.trap  = 1'b1;
          trap_req.cause = CAUSE_TRAP;
          trap_req.epc   = ex2_bundle.pc + 4;
          trap_req.tval  = 32'h5A;
          model.trap_entry(ex2_bundle.pc + 4, CAUSE_TRAP, 32'h5A);
        end
        ex2_valid = 1'b0;
      end
    end
    if (stall) count_skid++;
    if (core_rb.req && core_rb.we && core_page == 4'h4 && !core_rb.ready && pending) count_drain++;

    // Now and then EX1 waits a cycle after EX2 has emptied
    ex1_adv = !flush && !stall && !ex2_valid && $urandom_range(15) != 0;
    if (ex1_adv) begin
      ex2_bundle = ex1_bundle;
      ex2_valid  = ex1_valid;
      ex1_valid  = stream.size() != 0;
      if (ex1_valid) ex1_bundle = stream.pop_front();
    end
    idle_cycles = (ex2_commit || flush) ? 0 : idle_cycles + 1;
  endtask

  // --------------------------------------------------------------------------
  // Write-back checks
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst) begin
      if (u_mpu.mpu_write) count_mpu_write++;
      for (int s = 0; s < 2; s++) begin
        if (wb[s].valid) begin
          wb_exp_t want;
          bit [127:0] keep;
          count_load++;
          if (expected[s].size() == 0) begin
            fail($sformatf("slot %0d: unexpected write-back of r%0d", s, wb[s].rd));
          end else begin
            want = expected[s].pop_front();
            keep = want.vec ? '1 : want.pair ? 128'({64{1'b1}}) : 128'({32{1'b1}});
            if (wb[s].rd != want.rd || wb[s].vec != want.vec || wb[s].pair != want.pair ||
                (wb[s].data & keep) != (want.data & keep)) begin
              fail($sformatf(
                   "slot %0d: write-back %0d %h, expected %0d %h",
                   s,
                   wb[s].rd,
                   wb[s].data & keep,
                   want.rd,
                   want.data & keep
                   ));
            end
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Other lookup ports against the byte-wise reference
  // --------------------------------------------------------------------------
  bit [2:0] lookup_want;

  // The DMA port answers at the edge after its lookup
  localparam int DMA_LOOKUP = 1;

  longint edges;
  longint dma_asked_edge = -2;
  bit     dma_want;

  always @(posedge clk) edges <= edges + 1;

  task automatic random_lookups();
    for (int port = 0; port < 3; port++) begin
      bit [31:0] first;
      bit [31:0] span;
      first = ($urandom_range(3) == 0) ? $urandom_range(DTCM_SIZE - 1) :
          32'h1F80 + $urandom_range(255);
      span = $urandom_range(63);
      lk_valid[port] = 1'b1;
      lk_first[port] = first;
      lk_last[port] = first + span;
      lk_access[port] = mpu_access_e'($urandom_range(2));
      lk_priv[port] = (port == 0) ? 1'($urandom) : 1'b0;
      lk_domain[port] = 3'($urandom);
      lookup_want[port] = model.range_allowed(first, first + span, int'(lk_access[port]),
                                              lk_priv[port], lk_domain[port]);
    end
    #1;
    if (edges == dma_asked_edge + 1) begin
      count_lookup++;
      if (lk_allow[DMA_LOOKUP] != dma_want) begin
        fail($sformatf("lookup port %0d: allow %0d one cycle after the lookup, expected %0d",
                       DMA_LOOKUP, lk_allow[DMA_LOOKUP], dma_want));
      end
    end
    dma_want       = lookup_want[DMA_LOOKUP];
    dma_asked_edge = edges;
    for (int port = 0; port < 3; port++) begin
      if (port == DMA_LOOKUP) continue;
      count_lookup++;
      if (lk_allow[port] != lookup_want[port]) begin
        fail($sformatf(
             "lookup port %0d %h..%h access %0d: allow %0d, expected %0d",
             port,
             lk_first[port],
             lk_last[port],
             lk_access[port],
             lk_allow[port],
             lookup_want[port]
             ));
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // QPP stimulus
  // --------------------------------------------------------------------------
  // Valid engine states keep every residue mod 8 apart: K and E are multiples
  // of 8, the lanes of P hold eight different residues and all lanes of H
  // share one. Some setups break each rule, so that every check is reached.
  bit [12:0] gen_k[2];

  function automatic bit bundle_has_qpp(bundle_t bundle);
    return (bundle.slot[0].valid && op_qpp(bundle.slot[0].opcode)) ||
        (bundle.slot[1].valid && op_qpp(bundle.slot[1].opcode));
  endfunction

  function automatic bit [12:0] below_k(bit q);
    return (gen_k[q] >= 8) ? 13'(8 * $urandom_range(gen_k[q] / 8 - 1)) : 13'($urandom);
  endfunction

  function automatic syl_t qpp_syl(bit [5:0] opcode, bit q);
    syl_t syl;
    syl        = '{default: '0};
    syl.valid  = 1'b1;
    syl.opcode = opcode;
    syl.q      = q;
    syl.rt     = 5'($urandom);
    syl.mask   = 8'hFF;
    syl.vdata  = {$urandom, $urandom, $urandom, $urandom};
    case (opcode)
      LS_VLDQ, LS_VSTQ: begin
        case (roll(9))
          0, 1, 2, 3, 4: syl.mask = 8'hFF;
          5:             syl.mask = 8'h00;
          default:       syl.mask = 8'($urandom);
        endcase
      end
      LS_QSETB: begin
        bit [12:0] k;
        bit [12:0] e;
        int unsigned choice;
        k = 13'(8 * $urandom_range(1, 256));
        choice = roll(39);
        if (choice == 0) k = '0;
        if (choice == 1) k = 13'($urandom_range(1, 2047));
        gen_k[q] = k;
        e = (roll(9) == 0) ? 13'($urandom_range(k)) : below_k(q);
        syl.base = 32'($urandom_range(0, (DTCM_SIZE - 8 * int'(k)) / 2)) * 2;
        choice = roll(19);
        if (choice == 0) syl.base[0] = 1'b1;
        if (choice == 1) syl.base = DTCM_SIZE - 8 * int'(k) + 2 * $urandom_range(4, 12);
        if (choice == 2) syl.base = 32'h0004_0000 + 32'($urandom_range(255)) * 2;
        syl.desc = {3'($urandom), e, 3'($urandom), k};
      end
      LS_QSETP, LS_QSETH: begin
        bit [2:0] order[$];
        bit [2:0] shift;
        for (int lane = 0; lane < 8; lane++) order.push_back(3'(lane));
        order.shuffle();
        shift = 3'($urandom);
        for (int lane = 0; lane < 8; lane++) begin
          bit [12:0] value;
          value = below_k(q) | 13'((opcode == LS_QSETP) ? order[lane] : shift);
          if (roll(199) == 0) value = 13'($urandom);
          syl.vdata[16*lane+:16] = {3'($urandom), value};
        end
      end
      LS_QGETB: syl.rt[0] = 1'b0;
      default: ;
    endcase
    return syl;
  endfunction

  function automatic bundle_t qpp_bundle();
    bundle_t bundle;
    bit      q;
    int      slot;
    bundle.kind = BUNDLE_NORMAL;
    bundle.pc   = next_pc;
    next_pc += 8;
    bundle.slot[0].valid = 1'b0;
    bundle.slot[1].valid = 1'b0;
    q = 1'($urandom);
    slot = $urandom_range(1);
    case (roll(19))
      0, 1, 2, 3, 4, 5, 6, 7: begin
        bundle.slot[slot] = qpp_syl(($urandom_range(1) == 0) ? LS_VLDQ : LS_VSTQ, q);
        case (roll(3))
          0: bundle.slot[1-slot] = qpp_syl(LS_QGETB + 6'($urandom_range(2)), !q);
          1: bundle.slot[1-slot] = qpp_syl(LS_QSETP + 6'($urandom_range(1)), !q);
          default: ;
        endcase
      end
      8, 9, 10: begin
        bundle.slot[slot] = qpp_syl(LS_QGETB + 6'($urandom_range(2)), q);
        if (roll(1) == 0) bundle.slot[1-slot] = random_syl(1'b0);
      end
      11, 12: bundle.slot[slot] = qpp_syl(LS_QSETB, q);
      13, 14: begin
        bundle.slot[slot] = qpp_syl(LS_QSETP + 6'($urandom_range(1)), q);
        if (roll(1) == 0) bundle.slot[1-slot] = qpp_syl(LS_QSETP + 6'($urandom_range(1)), !q);
      end
      default: bundle = random_bundle();
    endcase
    return bundle;
  endfunction

  function automatic bundle_t qpp_setup(bit [5:0] opcode, bit q);
    bundle_t bundle;
    bundle         = mode_bundle(BUNDLE_NORMAL);
    bundle.slot[0] = qpp_syl(opcode, q);
    return bundle;
  endfunction

  task automatic qpp_debug_check(string where);
    for (int index = 0; index < 32; index++) begin
      @(negedge clk);
      dbg_qpp_idx = 5'(index);
      #1;
      if (dbg_qpp_rdata != model.qpp_debug_read(5'(index))) begin
        fail($sformatf("%s: QPP debug word %0d reads %h, expected %h", where, index,
                       dbg_qpp_rdata, model.qpp_debug_read(5'(index))));
      end
    end
  endtask

  task automatic qpp_debug_write(bit [4:0] index, bit [31:0] data);
    @(negedge clk);
    dbg_qpp_we    = 1'b1;
    dbg_qpp_idx   = index;
    dbg_qpp_wdata = data;
    @(negedge clk);
    dbg_qpp_we = 1'b0;
    model.qpp_debug_write(index, data);
    count_qpp_debug++;
  endtask

  task automatic qpp_phase();
    syl_t none;
    none = '{default: '0};

    // Reset state: every field 0, so an enabled lane faults
    qpp_debug_check("after reset");
    begin
      syl_t access;
      syl_t base_setup;
      syl_t lane_setup;
      access      = qpp_syl(LS_VLDQ, 1'b0);
      access.mask = 8'hFF;
      directed(access, none, CAUSE_QPP_FAULT);
      access      = qpp_syl(LS_VSTQ, 1'b1);
      access.mask = 8'h00;
      directed(access, none, CAUSE_NONE);

      // A window over regions 0 and 1, which both grant it, is still refused
      base_setup      = qpp_syl(LS_QSETB, 1'b0);
      base_setup.base = 32'h0F00;
      base_setup.desc = 32'd64;
      lane_setup      = qpp_syl(LS_QSETP, 1'b0);
      for (int lane = 0; lane < 8; lane++) lane_setup.vdata[16*lane+:16] = 16'(lane);
      directed(base_setup, none, CAUSE_NONE);
      directed(lane_setup, none, CAUSE_NONE);
      access      = qpp_syl(LS_VLDQ, 1'b0);
      access.mask = 8'hFF;
      directed(access, none, CAUSE_LOAD_FAULT);
    end
    for (int q = 0; q < 2; q++) begin
      stream.push_back(qpp_setup(LS_QSETB, 1'(q)));
      stream.push_back(qpp_setup(LS_QSETP, 1'(q)));
      stream.push_back(qpp_setup(LS_QSETH, 1'(q)));
    end
    commit_flush_pct = 12;
    repeat (QPP_BUNDLES) stream.push_back(qpp_bundle());
    run_stream();
    qpp_debug_check("after the QPP stream");

    // Debug writes reach both copies, so the accesses after them agree
    for (int n = 0; n < QPP_DEBUG_WRITES; n++) begin
      qpp_debug_write(5'($urandom), $urandom);
      repeat (20) stream.push_back(qpp_bundle());
      run_stream();
    end
    qpp_debug_check("after debug writes");
    commit_flush_pct = 0;
  endtask

  // --------------------------------------------------------------------------
  // Sequences
  // --------------------------------------------------------------------------
  task automatic run_stream();
    int unsigned choice;
    int unsigned cycles;
    cycles = 0;
    while (stream.size() != 0 || ex1_valid || ex2_valid) begin
      if (cycles % 200 == 0) begin
        choice = roll(3);
        case (choice)
          0: refuse_pct = 0;
          1: refuse_pct = 20;
          2: refuse_pct = 50;
          default: refuse_pct = 90;
        endcase
      end
      step();
      cycles++;
      if (idle_cycles > WATCHDOG) begin
        fail($sformatf("no bundle left EX2 for %0d cycles", WATCHDOG));
        return;
      end
    end
    refuse_pct = 0;
    repeat (8) step();
  endtask

  task automatic check_trap_state(string where);
    if (trap_sts.priv != model.priv || trap_sts.domain != model.domain ||
        trap_sts.ie != model.ie || trap_sts.epc != model.epc) begin
      fail($sformatf(
           "%s: trap state priv %0d domain %0d ie %0d epc %h, expected %0d %0d %0d %h",
           where,
           trap_sts.priv,
           trap_sts.domain,
           trap_sts.ie,
           trap_sts.epc,
           model.priv,
           model.domain,
           model.ie,
           model.epc
           ));
    end
  endtask

  task automatic host_access(bit we, bit [15:0] addr, bit [31:0] data, output bit err,
                             output bit [31:0] value);
    @(negedge clk);
    while (bus_promise) @(negedge clk);
    host_sel   = 1'b1;
    host_req   = 1'b1;
    host_we    = we;
    host_addr  = addr;
    host_wdata = data;
    #1;
    while (!mpu_rb.ready) begin
      @(negedge clk);
      #1;
    end
    err   = mpu_rb.err;
    value = mpu_rb.rdata;
    @(posedge clk);
    #1;
    host_req = 1'b0;
    host_sel = 1'b0;
  endtask

  task automatic setup_regions();
    // Region 0: all of DTCM below 0x1000, supervisor RW, user domain 2 read
    stream.push_back(ctrl_bundle(16'h4100, 32'h0000_0001));
    stream.push_back(ctrl_bundle(16'h4104, 32'h0000_0FC0));
    stream.push_back(ctrl_bundle(16'h4108, 32'h0000_0003));
    stream.push_back(ctrl_bundle(16'h410C, 32'(1 << (3 * USER_DOMAIN))));
    // Region 1: 0x1000 to 0x1FFF, supervisor RW, user domain 2 RW
    stream.push_back(ctrl_bundle(16'h4110, 32'h0000_1001));
    stream.push_back(ctrl_bundle(16'h4114, 32'h0000_1FC0));
    stream.push_back(ctrl_bundle(16'h4118, 32'h0000_0003));
    stream.push_back(ctrl_bundle(16'h411C, 32'(3 << (3 * USER_DOMAIN))));
    // Region 2: one granule at 0x2000, supervisor read only
    stream.push_back(ctrl_bundle(16'h4120, 32'h0000_2001));
    stream.push_back(ctrl_bundle(16'h4124, 32'h0000_2000));
    stream.push_back(ctrl_bundle(16'h4128, 32'h0000_0001));
    // Region 3: 0x2040 to the end of DTCM, supervisor RW
    stream.push_back(ctrl_bundle(16'h4130, 32'h0000_2041));
    stream.push_back(ctrl_bundle(16'h4134, DTCM_SIZE - 64));
    stream.push_back(ctrl_bundle(16'h4138, 32'h0000_0003));
    // Enable, interrupts on
    stream.push_back(ctrl_bundle(16'h4000, 32'h0000_0001));
    stream.push_back(ctrl_bundle(16'h500C, 32'h0000_0001));
  endtask

  // --------------------------------------------------------------------------
  // STATUS.PDOMAIN after traps from every domain
  // --------------------------------------------------------------------------
  // PDOMAIN is set to another domain before each trap, so a match on read-back
  // can only come from trap entry. The expected words are stated here and the
  // model must agree with them.
  function automatic bit [31:0] status_word(int unsigned pdomain, bit ppriv, bit priv, bit pie,
                                            bit ie);
    return {21'b0, 3'(pdomain), 4'b0, ppriv, priv, pie, ie};
  endfunction

  function automatic bundle_t status_load();
    bundle_t bundle;
    bundle                = ctrl_bundle(16'h500C, 32'h0);
    bundle.slot[0].opcode = LS_LW;
    bundle.slot[0].rt     = 5'd7;
    return bundle;
  endfunction

  task automatic check_status(string where, bit [31:0] want);
    bit        err;
    bit [31:0] value;
    host_access(1'b0, 16'h500C, 32'h0, err, value);
    count_status++;
    if (err || value != want) begin
      fail($sformatf("%s: TRAP_STATUS reads %h (err %0d), expected %h", where, value, err, want));
    end
    if (model.ctrl_read(16'h500C) != want) begin
      fail($sformatf("%s: model STATUS %h, expected %h", where, model.ctrl_read(16'h500C), want));
    end
  endtask

  task automatic trap_domain_sweep();
    int unsigned order[$];
    for (int unsigned d = 1; d < DOMAINS; d++) order.push_back(d);
    order.shuffle();
    foreach (order[k]) begin
      int unsigned        domain;
      int unsigned        other;
      bundle_t            bad;
      bit                 err;
      bit          [31:0] value;
      bit          [31:0] want;
      domain = order[k];
      do other = $urandom_range(DOMAINS - 1); while (other == domain);

      // Supervisor fault in this domain, then RETT
      stream.push_back(ctrl_bundle(16'h5014, 32'(domain)));
      stream.push_back(ctrl_bundle(16'h500C, status_word(other, 1'b1, 1'b1, 1'b1, 1'b1)));
      bad                = ctrl_bundle(16'h0000, 32'h0);
      bad.slot[0].opcode = LS_LW;
      bad.slot[0].base   = 32'h1002;
      stream.push_back(bad);
      stream.push_back(status_load());
      run_stream();
      want = status_word(domain, 1'b1, 1'b1, 1'b1, 1'b1);
      check_status($sformatf("supervisor fault in domain %0d", domain), want);

      // User TRAP in this domain, PDOMAIN overwritten by the host in between
      stream.push_back(ctrl_bundle(16'h500C, status_word(domain, 1'b0, 1'b1, 1'b1, 1'b1)));
      stream.push_back(mode_bundle(BUNDLE_RETT));
      run_stream();
      check_trap_state($sformatf("user mode in domain %0d", domain));
      host_access(1'b1, 16'h500C, status_word(other, 1'b0, 1'b0, 1'b1, 1'b1), err, value);
      if (err) fail("host TRAP_STATUS write refused");
      model.ctrl_write(16'h500C, status_word(other, 1'b0, 1'b0, 1'b1, 1'b1));
      stream.push_back(mode_bundle(BUNDLE_TRAP));
      run_stream();
      stream.push_back(status_load());
      run_stream();
      want = status_word(domain, 1'b0, 1'b1, 1'b1, 1'b0);
      check_status($sformatf("user TRAP in domain %0d", domain), want);
    end
  endtask

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------
  initial begin
    bit        err;
    bit [31:0] value;
    bit [31:0] cause_before;

    model = new(DTCM_SIZE);
    errors = 0;
    next_pc = 32'h0004_0000;
    last_base = 32'h1000;
    for (int i = 0; i < DTCM_BYTES; i++) begin
      dtcm_mem[i]  = 8'($urandom);
      model.mem[i] = dtcm_mem[i];
    end
    issue        = '0;
    ex1_adv      = 1'b0;
    ex2_commit   = 1'b0;
    flush        = 1'b0;
    trap_req     = '0;
    host_pending = 1'b0;
    dma_pending  = 1'b0;
    host_sel     = 1'b0;
    host_req     = 1'b0;
    host_we      = 1'b0;
    host_addr    = '0;
    host_wdata   = '0;
    gnt          = '0;
    refuse_pct   = 0;
    ex1_valid    = 1'b0;
    ex2_valid    = 1'b0;
    lk_valid     = '0;
    dbg_qpp_we   = 1'b0;
    dbg_qpp_idx  = '0;
    dbg_qpp_wdata = '0;
    commit_flush_pct = 0;

    rst          = 1'b1;
    repeat (4) @(posedge clk);
    #1 rst = 1'b0;

    // Supervisor traffic, with MPU writes right behind DTCM traffic
    setup_regions();
    directed_supervisor();
    repeat (SUPER_BUNDLES) begin
      stream.push_back(random_bundle());
      if ($urandom_range(49) == 0) begin
        stream.push_back(ctrl_bundle(16'h41F0 | 16'($urandom_range(3) * 4), $urandom & ~1));
      end
    end
    run_stream();
    check_trap_state("supervisor phase");

    // QPP engines, gathers and scatters among other traffic
    qpp_phase();
    check_trap_state("QPP phase");

    // User traffic in one domain
    stream.push_back(ctrl_bundle(16'h500C, 32'((USER_DOMAIN << 8) | 3)));
    stream.push_back(mode_bundle(BUNDLE_RETT));
    directed_user();
    repeat (USER_BUNDLES) stream.push_back(random_bundle());
    stream.push_back(mode_bundle(BUNDLE_TRAP));
    run_stream();
    check_trap_state("user phase");
    if ($test$plusargs("trap_domains")) begin
      trap_domain_sweep();
      if (count_status != 2 * (DOMAINS - 1)) fail("the domain sweep did not finish");
    end

    // Whole memory
    for (int i = 0; i < DTCM_BYTES; i++) begin
      if (dtcm_mem[i] != model.mem[i]) begin
        fail($sformatf("DTCM byte %h is %h, expected %h", i, dtcm_mem[i], model.mem[i]));
        break;
      end
    end
    for (int s = 0; s < 2; s++) begin
      if (expected[s].size() != 0)
        fail($sformatf("slot %0d: %0d loads never written back", s, expected[s].size()));
    end

    // Lock: host writes refused, core writes and trap page still accepted
    host_pending = 1'b0;
    dma_pending  = 1'b0;
    host_access(1'b1, 16'h41F8, 32'h5, err, value);
    if (err) fail("host MPU write refused before LOCK");
    model.ctrl_write(16'h41F8, 32'h5);
    stream.push_back(ctrl_bundle(16'h4000, 32'h0000_0003));
    run_stream();
    if (!mpu_lock) fail("LOCK did not set");
    host_access(1'b1, 16'h41F8, 32'h2, err, value);
    if (!err) fail("host MPU write accepted under LOCK");
    host_access(1'b0, 16'h41F8, 32'h0, err, value);
    if (err || value != 32'h5)
      fail($sformatf("region 15 SUP reads %h after a refused write", value));
    host_access(1'b1, 16'h5018, 32'hC0DE, err, value);
    if (err) fail("host trap-page write refused under LOCK");
    stream.push_back(ctrl_bundle(16'h41F8, 32'h6));
    run_stream();
    host_access(1'b0, 16'h41F8, 32'h0, err, value);
    if (value != 32'h6) fail("core MPU write lost under LOCK");

    // Double fault: interrupts off, then a misaligned access
    stream.push_back(ctrl_bundle(16'h500C, 32'h0));
    run_stream();
    host_access(1'b0, 16'h5004, 32'h0, err, cause_before);
    begin
      bundle_t bad;
      bad = ctrl_bundle(16'h0000, 32'h0);
      bad.slot[0].opcode = LS_LW;
      bad.slot[0].base = 32'h1002;
      stream.push_back(bad);
    end
    while (stream.size() != 0 || ex1_valid || ex2_valid) step();
    repeat (2) step();
    if (!fault || !trap_sts.stopped) fail("double fault did not stop the core");
    if (fault_synd != {1'b1, 18'b0, cause_before[4:0], 3'b0, 5'(CAUSE_MISALIGNED)}) begin
      fail($sformatf("fault syndrome %h", fault_synd));
    end
    host_access(1'b0, 16'h5004, 32'h0, err, value);
    if (value != cause_before) fail("TRAP_CAUSE changed by a double fault");

    // Summary
    $display("commits %0d, loads %0d, merges %0d, refusals %0d, stall cycles %0d", count_commit,
             count_load, count_merge, count_refused, count_skid);
    $display("control accesses %0d, MPU writes %0d, waits on LSU drain %0d, lookups %0d",
             count_ctrl, count_mpu_write, count_drain, count_lookup);
    $display("QPP accesses %0d (partial masks %0d), readbacks %0d, flushes at a QPP commit %0d",
             count_qpp_access, count_qpp_partial, count_qpp_readback, count_qpp_commit_flush);
    foreach (count_fault[cause]) $display("  fault %s: %0d", cause.name(), count_fault[cause]);
    if (count_directed != 42) fail($sformatf("%0d directed bundles reached EX2", count_directed));
    if (count_qpp_access == 0 || count_qpp_partial == 0 || count_qpp_readback == 0 ||
        count_qpp_commit_flush == 0 || count_qpp_debug == 0 || !count_fault.exists(CAUSE_QPP_FAULT))
    begin
      fail("QPP traffic missed a case it must reach");
    end
    if (count_merge == 0 || count_skid == 0 || count_drain == 0 || count_load == 0 ||
        count_fault.size() < 6) begin
      fail("random traffic missed a case it must reach");
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors, first: %s", errors, first_error);
    end
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (2000000) @(posedge clk);
    $display("TEST FAILED: cycle watchdog");
    $finish;
  end

endmodule
