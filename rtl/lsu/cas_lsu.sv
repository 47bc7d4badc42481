// ============================================================================
// cas_lsu.sv : load-store unit, EX1 to EX4 of both slots
// ============================================================================
module cas_lsu
  import cas_pkg::*;
  import cas_lsu_pkg::*;
#(
    parameter bit BUILD_M = 1'b1,
    parameter int ROW_W   = DTCM_ROW_W_M
) (
    input  logic                                             clk,
    input  logic                                             rst,
    input  ls_issue_t            [         1:0]              issue,
    input  logic                                             ex1_adv,
    input  logic                                             ex2_commit,
    input  logic                                             flush,
    input  logic                                             priv,
    input  logic                 [DOMAIN_W-1:0]              domain,
    output ls_ex2_t              [         1:0]              ex2,
    output logic                                             hold,
    output logic                                             stall,
    output logic                                             sync,
    input  logic                                             ie,
    output data_error_t                                      error,
    output ld_tag_t              [         1:0][LD_TAGS-1:0] ld_tags,
    output ls_wb_t               [         1:0]              wb,
    output logic                                             pending,
           cas_mpu_if.requester                              mpu_ls0,
           cas_mpu_if.requester                              mpu_ls1,
           cas_dtcm_if.requester                             dtcm_ls0,
           cas_dtcm_if.requester                             dtcm_ls1,
           cas_regbus_if.master                              core_rb,
    input  logic                                             dbg_qpp_we,
    input  logic                 [         4:0]              dbg_qpp_idx,
    input  logic                 [        31:0]              dbg_qpp_wdata,
    output logic                 [        31:0]              dbg_qpp_rdata
);

  localparam int SLOTS = 2;
  localparam int TAG_EX3 = LD_TAG_EX3;
  localparam int TAG_SKID = LD_TAG_SKID;
  localparam int TAG_EX4 = LD_TAG_EX4;

  // ==========================================================================
  // EX1
  // ==========================================================================
  logic [SLOTS-1:0][ADDR_W-1:0] agu_ptr;
  logic [SLOTS-1:0][ADDR_W-1:0] agu_first;
  logic [SLOTS-1:0][ADDR_W-1:0] agu_last;
  logic [SLOTS-1:0]             agu_none;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_agu
    cas_lsu_agu u_agu (
        .op   (issue[slot].op),
        .base (issue[slot].base),
        .desc (issue[slot].desc),
        .inc  (issue[slot].inc),
        .mask (issue[slot].mask),
        .ptr  (agu_ptr[slot]),
        .first(agu_first[slot]),
        .last (agu_last[slot]),
        .none (agu_none[slot])
    );
  end

  // --------------------------------------------------------------------------
  // QPP syllables
  // --------------------------------------------------------------------------
  logic [SLOTS-1:0]               ex1_qpp;
  logic [SLOTS-1:0][  ADDR_W-1:0] window_first;
  logic [SLOTS-1:0][WINDOW_W-1:0] window_last;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      ex1_qpp[slot] = is_qpp(issue[slot].op[OPC_LSB+:6]);
    end
  end

  // ==========================================================================
  // EX2
  // ==========================================================================
  logic [SLOTS-1:0]             ex2_valid;
  logic [SLOTS-1:0][OPND_W-1:0] ex2_op;
  logic [SLOTS-1:0][ADDR_W-1:0] ex2_addr;
  logic [SLOTS-1:0][ADDR_W-1:0] ex2_ptr;
  logic [SLOTS-1:0][ADDR_W-1:0] ex2_first;
  logic [SLOTS-1:0][ADDR_W-1:0] ex2_last;
  logic [SLOTS-1:0]             ex2_last_top;
  logic [SLOTS-1:0]             ex2_none;
  logic [SLOTS-1:0][      63:0] ex2_sdata;
  logic [SLOTS-1:0][  VLEN-1:0] ex2_vdata;
  logic [SLOTS-1:0][ LANES-1:0] ex2_mask;

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      ex2_valid <= '0;
    end else if (ex1_adv) begin
      ex2_valid <= {issue[1].valid, issue[0].valid};
    end else if (ex2_commit) begin
      ex2_valid <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (ex1_adv) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        ex2_op[slot]   <= issue[slot].op;
        ex2_ptr[slot]  <= agu_ptr[slot];
        ex2_none[slot] <= agu_none[slot];
        if (ex1_qpp[slot]) begin
          ex2_addr[slot]     <= window_first[slot];
          ex2_first[slot]    <= window_first[slot];
          ex2_last[slot]     <= window_last[slot][ADDR_W-1:0];
          ex2_last_top[slot] <= window_last[slot][ADDR_W];
        end else begin
          ex2_addr[slot]     <= issue[slot].base;
          ex2_first[slot]    <= agu_first[slot];
          ex2_last[slot]     <= agu_last[slot];
          ex2_last_top[slot] <= 1'b0;
        end
        ex2_sdata[slot] <= issue[slot].sdata;
        ex2_vdata[slot] <= issue[slot].vdata;
        ex2_mask[slot]  <= issue[slot].mask;
      end
    end
  end

  // --------------------------------------------------------------------------
  // QPP engines
  // --------------------------------------------------------------------------
  logic                            lane_fault;
  logic [ADDR_W-1:0]               lane_tval;
  logic [ LANES-1:0][  BANK_W-1:0] lane_bank;
  logic [ LANES-1:0][   ROW_W-1:0] lane_row;
  logic [ SLOTS-1:0][    VLEN-1:0] qpp_readback;
  logic [ SLOTS-1:0][WINDOW_W-1:0] ex2_window_last;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      ex2_window_last[slot] = {ex2_last_top[slot], ex2_last[slot]};
    end
  end

  cas_qpp #(
      .ROW_W(ROW_W)
  ) u_qpp (
      .clk         (clk),
      .rst         (rst),
      .issue       (issue),
      .ex1_adv     (ex1_adv),
      .ex2_commit  (ex2_commit),
      .flush       (flush),
      .window_first(window_first),
      .window_last (window_last),
      .ex2_first   (ex2_first),
      .ex2_last    (ex2_window_last),
      .ex2_vdata   (ex2_vdata),
      .lane_fault  (lane_fault),
      .lane_tval   (lane_tval),
      .lane_bank   (lane_bank),
      .lane_row    (lane_row),
      .readback    (qpp_readback),
      .dbg_we      (dbg_qpp_we),
      .dbg_idx     (dbg_qpp_idx),
      .dbg_wdata   (dbg_qpp_wdata),
      .dbg_rdata   (dbg_qpp_rdata)
  );

  // --------------------------------------------------------------------------
  // Per-slot checks and requests
  // --------------------------------------------------------------------------
  ls_kind_t  [SLOTS-1:0]                            kind;
  logic      [SLOTS-1:0]                            misaligned;
  logic      [SLOTS-1:0]                            qpp_fault;
  logic      [SLOTS-1:0]                            target_fault;
  logic      [SLOTS-1:0]                            dtcm;
  logic      [SLOTS-1:0]                            ctrl;
  logic      [SLOTS-1:0][    PAGE_W-1:0]            ctrl_page;
  logic      [SLOTS-1:0]                            ctrl_code;
  bank_req_t [SLOTS-1:0]                            slot_req;
  logic      [SLOTS-1:0][DTCM_BANKS-1:0][ROW_W-1:0] slot_rows;
  logic      [SLOTS-1:0]                            allow;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_req
    cas_lsu_req #(
        .BUILD_M(BUILD_M),
        .ROW_W  (ROW_W)
    ) u_req (
        .valid       (ex2_valid[slot]),
        .opcode      (ex2_op[slot][OPC_LSB+:6]),
        .addr        (ex2_addr[slot]),
        .first       (ex2_first[slot]),
        .last        (ex2_last[slot]),
        .last_top    (ex2_last_top[slot]),
        .none        (ex2_none[slot]),
        .sdata       (ex2_sdata[slot]),
        .vdata       (ex2_vdata[slot]),
        .mask        (ex2_mask[slot]),
        .lane_fault  (lane_fault),
        .lane_bank   (lane_bank),
        .lane_row    (lane_row),
        .kind        (kind[slot]),
        .misaligned  (misaligned[slot]),
        .qpp_fault   (qpp_fault[slot]),
        .target_fault(target_fault[slot]),
        .dtcm        (dtcm[slot]),
        .ctrl        (ctrl[slot]),
        .ctrl_page   (ctrl_page[slot]),
        .ctrl_code   (ctrl_code[slot]),
        .bank_req    (slot_req[slot]),
        .rows        (slot_rows[slot])
    );
  end

  // --------------------------------------------------------------------------
  // MPU lookups
  // --------------------------------------------------------------------------
  assign mpu_ls0.valid      = dtcm[0];
  assign mpu_ls0.addr_first = ex2_first[0];
  assign mpu_ls0.addr_last  = ex2_last[0];
  assign mpu_ls0.window     = kind[0].qpp;
  assign mpu_ls0.access     = kind[0].store ? MPU_WRITE : MPU_READ;
  assign mpu_ls0.priv       = priv;
  assign mpu_ls0.domain     = domain;
  assign allow[0]           = mpu_ls0.allow;

  assign mpu_ls1.valid      = dtcm[1];
  assign mpu_ls1.addr_first = ex2_first[1];
  assign mpu_ls1.addr_last  = ex2_last[1];
  assign mpu_ls1.window     = kind[1].qpp;
  assign mpu_ls1.access     = kind[1].store ? MPU_WRITE : MPU_READ;
  assign mpu_ls1.priv       = priv;
  assign mpu_ls1.domain     = domain;
  assign allow[1]           = mpu_ls1.allow;

  // --------------------------------------------------------------------------
  // Control-register access
  // --------------------------------------------------------------------------
  // The access is made in a first EX2 cycle that always holds, and its answer
  // is registered. A write answered ready without error is promised the next
  // cycle by the arbiter, and that is the only cycle in which it can commit. If
  // the bundle does not commit then, the write asks again. The hold is formed
  // from these flops and the arbiter's promise flop, never from the bus's ready.
  logic [SLOTS-1:0] priv_fault;
  logic [SLOTS-1:0] mpu_write;
  logic             both_ctrl;
  logic             ctrl_go;
  logic             ctrl_slot;
  logic             ctrl_we;
  logic             ctrl_done_q;
  logic             ctrl_err_q;
  logic [     31:0] ctrl_rdata_q;
  logic             stores_pending;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      priv_fault[slot] = ctrl[slot] && !priv && ctrl_page[slot] != PAGE_LOOP;
      mpu_write[slot]  = ctrl[slot] && kind[slot].store && ctrl_page[slot] == PAGE_MPU;
    end
  end

  assign both_ctrl = &ctrl;
  assign ctrl_slot = ctrl[1];
  assign ctrl_go = (ctrl[0] ^ ctrl[1]) && !(|priv_fault);
  assign ctrl_we = kind[ctrl_slot].store;

  assign core_rb.req    = !rst && ctrl_go && (ctrl_done_q ? ctrl_we && !ctrl_err_q :
                                                            !ctrl_we || !stores_pending);
  assign core_rb.we = ctrl_we;
  assign core_rb.addr = ex2_addr[ctrl_slot][RB_ADDR_W-1:0];
  assign core_rb.wdata = ex2_sdata[ctrl_slot][31:0];
  assign core_rb.priv = priv;
  assign core_rb.host = 1'b0;
  assign core_rb.commit = ex2_commit && ctrl_done_q;
  assign core_rb.drain = 1'b0;

  always_ff @(posedge clk) begin
    if (rst || flush || ex1_adv || ex2_commit) begin
      ctrl_done_q <= 1'b0;
    end else if (!ctrl_done_q && core_rb.req && core_rb.ready) begin
      ctrl_done_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!ctrl_done_q && core_rb.req && core_rb.ready) begin
      ctrl_err_q   <= core_rb.err;
      ctrl_rdata_q <= core_rb.rdata;
    end
  end

  assign hold = ctrl_go && (!ctrl_done_q || (ctrl_we && !ctrl_err_q && !core_rb.promise));
  assign sync = ctrl_go && ctrl_we &&
      (ctrl_page[ctrl_slot] == PAGE_LOOP || ctrl_page[ctrl_slot] == PAGE_MPU ||
       ctrl_page[ctrl_slot] == PAGE_TRAP || ctrl_code[ctrl_slot]);

  // --------------------------------------------------------------------------
  // Faults of each slot
  // --------------------------------------------------------------------------
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      cause_e access_fault;
      access_fault    = kind[slot].store ? CAUSE_STORE_FAULT : CAUSE_LOAD_FAULT;
      ex2[slot].ptr   = ex2_ptr[slot];
      ex2[slot].tval  = qpp_fault[slot] ? lane_tval : ex2_addr[slot];
      ex2[slot].fault = 1'b1;
      if (misaligned[slot]) begin
        ex2[slot].cause = CAUSE_MISALIGNED;
      end else if (qpp_fault[slot]) begin
        ex2[slot].cause = CAUSE_QPP_FAULT;
      end else if (target_fault[slot] || (dtcm[slot] && !allow[slot])) begin
        ex2[slot].cause = access_fault;
      end else if (priv_fault[slot]) begin
        ex2[slot].cause = CAUSE_PRIVILEGED;
      end else if (ctrl[slot] && (both_ctrl || (ctrl_done_q && ctrl_err_q))) begin
        ex2[slot].cause = CAUSE_MMIO_FAULT;
      end else if (mpu_write[slot] && dtcm[1-slot]) begin
        ex2[slot].cause = CAUSE_MPU_CONFLICT;
      end else begin
        ex2[slot].fault = 1'b0;
        ex2[slot].cause = CAUSE_NONE;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Merge of one bundle's requests on a common bank word
  // --------------------------------------------------------------------------
  logic      [DTCM_BANKS-1:0]            common;
  logic                                  merge;
  bank_req_t                             merged_req;
  logic      [DTCM_BANKS-1:0][ROW_W-1:0] merged_rows;

  always_comb begin
    merged_req = '0;
    for (int bank = 0; bank < DTCM_BANKS; bank++) begin
      common[bank] = slot_req[0].sel[bank] && slot_req[1].sel[bank] &&
          slot_rows[0][bank] == slot_rows[1][bank];
      merged_req.sel[bank] = slot_req[0].sel[bank] || slot_req[1].sel[bank];
      merged_req.rd[bank] = slot_req[0].rd[bank] | slot_req[1].rd[bank];
      merged_req.be[bank] = slot_req[0].be[bank] | slot_req[1].be[bank];
      for (int byte_index = 0; byte_index < WORD_BYTES; byte_index++) begin
        merged_req.wdata[bank][byte_index*8+:8] = slot_req[1].be[bank][byte_index] ?
            slot_req[1].wdata[bank][byte_index*8+:8] : slot_req[0].wdata[bank][byte_index*8+:8];
      end
      merged_rows[bank] = slot_req[0].sel[bank] ? slot_rows[0][bank] : slot_rows[1][bank];
    end
  end

  assign merge = |common && (kind[0].store || kind[1].store);

  // --------------------------------------------------------------------------
  // Entry for EX3
  // --------------------------------------------------------------------------
  logic      [SLOTS-1:0]                            new_wait;
  logic      [SLOTS-1:0]                            new_present;
  logic      [SLOTS-1:0]                            new_merged;
  logic      [SLOTS-1:0]                            new_store;
  bank_req_t [SLOTS-1:0]                            new_req;
  logic      [SLOTS-1:0][DTCM_BANKS-1:0][ROW_W-1:0] new_rows;
  ld_info_t  [SLOTS-1:0]                            new_info;
  logic                                             push;

  // QPP readbacks take the load path with their value in old
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      logic    ctrl_read;
      logic    readback;
      qpp_op_e op;
      op = qpp_op(ex2_op[slot][OPC_LSB+:6]);
      ctrl_read = ctrl[slot] && kind[slot].load;
      readback = ex2_valid[slot] && kind[slot].readback;
      new_wait[slot] = dtcm[slot] || ctrl_read || readback;
      new_info[slot].load = kind[slot].load || readback;
      new_info[slot].ctrl = ctrl[slot];
      new_info[slot].readback = readback;
      new_info[slot].gather = kind[slot].qpp;
      new_info[slot].vec = kind[slot].vec || (readback && op != QOP_GETB);
      new_info[slot].pair = kind[slot].pair || (readback && op == QOP_GETB);
      new_info[slot].sign = kind[slot].sign;
      new_info[slot].size_log = kind[slot].size_log;
      new_info[slot].rd = ex2_op[slot][RT_LSB+:5];
      new_info[slot].offset = ex2_addr[slot][5:0];
      new_info[slot].mask = ex2_mask[slot];
      new_info[slot].lane_bank = lane_bank;
      if (ctrl[slot]) begin
        new_info[slot].old = VLEN'(ctrl_rdata_q);
      end else if (readback) begin
        new_info[slot].old = qpp_readback[slot];
      end else begin
        new_info[slot].old = ex2_vdata[slot];
      end
    end

    new_present[0] = dtcm[0];
    new_merged[0]  = 1'b0;
    new_req[0]     = merge ? merged_req : slot_req[0];
    new_rows[0]    = merge ? merged_rows : slot_rows[0];
    new_store[0]   = dtcm[0] && |new_req[0].be;

    new_present[1] = dtcm[1] && !merge;
    new_merged[1]  = merge;
    new_req[1]     = slot_req[1];
    new_rows[1]    = slot_rows[1];
    new_store[1]   = new_present[1] && |slot_req[1].be;
  end

  assign push = ex2_commit && |new_wait;

  // ==========================================================================
  // EX3 and skid
  // ==========================================================================
  logic      [SLOTS-1:0]                            ex3_wait;
  logic      [SLOTS-1:0]                            ex3_present;
  logic      [SLOTS-1:0]                            ex3_merged;
  logic      [SLOTS-1:0]                            ex3_store;
  logic                                             ex3_ie;
  bank_req_t [SLOTS-1:0]                            ex3_req;
  logic      [SLOTS-1:0][DTCM_BANKS-1:0][ROW_W-1:0] ex3_rows;
  ld_info_t  [SLOTS-1:0]                            ex3_info;

  logic      [SLOTS-1:0]                            skid_wait;
  logic      [SLOTS-1:0]                            skid_present;
  logic      [SLOTS-1:0]                            skid_merged;
  logic      [SLOTS-1:0]                            skid_store;
  logic                                             skid_ie;
  bank_req_t [SLOTS-1:0]                            skid_req;
  logic      [SLOTS-1:0][DTCM_BANKS-1:0][ROW_W-1:0] skid_rows;
  ld_info_t  [SLOTS-1:0]                            skid_info;

  logic      [SLOTS-1:0]                            gnt;
  logic      [SLOTS-1:0]                            done;
  logic      [SLOTS-1:0]                            remain;
  logic                                             ex3_free;
  logic                                             skid_full;
  logic                                             ex3_load;
  logic                                             skid_load;

  // --------------------------------------------------------------------------
  // Requests
  // --------------------------------------------------------------------------
  assign dtcm_ls0.req      = ex3_wait[0] && ex3_present[0];
  assign dtcm_ls0.bank_sel = ex3_req[0].sel;
  assign dtcm_ls0.row      = ex3_rows[0];
  assign dtcm_ls0.rd       = ex3_req[0].rd;
  assign dtcm_ls0.be       = ex3_req[0].be;
  assign dtcm_ls0.wdata    = ex3_req[0].wdata;

  assign dtcm_ls1.req      = ex3_wait[1] && ex3_present[1];
  assign dtcm_ls1.bank_sel = ex3_req[1].sel;
  assign dtcm_ls1.row      = ex3_rows[1];
  assign dtcm_ls1.rd       = ex3_req[1].rd;
  assign dtcm_ls1.be       = ex3_req[1].be;
  assign dtcm_ls1.wdata    = ex3_req[1].wdata;

  assign gnt[0]            = dtcm_ls0.req && dtcm_ls0.gnt;
  assign gnt[1]            = dtcm_ls1.req && dtcm_ls1.gnt;

  // --------------------------------------------------------------------------
  // Completion, in bundle order
  // --------------------------------------------------------------------------
  // A bundle leaves EX3 only when both slots are done, so no request of a
  // younger bundle is presented before an older one of the other slot.
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (ex3_info[slot].ctrl || ex3_info[slot].readback) begin
        done[slot] = ex3_wait[slot];
      end else if (ex3_merged[slot]) begin
        done[slot] = ex3_wait[slot] && gnt[0];
      end else begin
        done[slot] = ex3_wait[slot] && gnt[slot];
      end
      remain[slot] = ex3_wait[slot] && !done[slot];
    end
  end

  assign ex3_free  = !(|remain);
  assign skid_full = |skid_wait;
  assign ex3_load  = ex3_free && (skid_full || push);
  assign skid_load = push && (!ex3_free || skid_full);

  always_ff @(posedge clk) begin
    if (rst) begin
      ex3_wait  <= '0;
      skid_wait <= '0;
    end else if (ex3_free) begin
      if (skid_full) begin
        ex3_wait  <= skid_wait;
        skid_wait <= push ? new_wait : '0;
      end else begin
        ex3_wait <= push ? new_wait : '0;
      end
    end else begin
      ex3_wait <= remain;
      if (push) begin
        skid_wait <= new_wait;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ex3_load) begin
      ex3_present <= skid_full ? skid_present : new_present;
      ex3_merged  <= skid_full ? skid_merged : new_merged;
      ex3_store   <= skid_full ? skid_store : new_store;
      ex3_ie      <= skid_full ? skid_ie : ie;
      ex3_req     <= skid_full ? skid_req : new_req;
      ex3_rows    <= skid_full ? skid_rows : new_rows;
      ex3_info    <= skid_full ? skid_info : new_info;
    end
    if (skid_load) begin
      skid_present <= new_present;
      skid_merged  <= new_merged;
      skid_store   <= new_store;
      skid_ie      <= ie;
      skid_req     <= new_req;
      skid_rows    <= new_rows;
      skid_info    <= new_info;
    end
  end

  assign stall = skid_full;
  assign pending = |(ex3_wait & ex3_present) || |(skid_wait & skid_present);
  assign stores_pending = |(ex3_wait & ex3_present & ex3_store) ||
      |(skid_wait & skid_present & skid_store);

  // ==========================================================================
  // EX4
  // ==========================================================================
  logic     [SLOTS-1:0]                             ex4_valid;
  logic                                             ex4_port0;
  ld_info_t [SLOTS-1:0]                             ex4_info;
  logic     [SLOTS-1:0][DTCM_BANKS-1:0][WORD_W-1:0] ex4_rdata;
  logic     [SLOTS-1:0][      VLEN-1:0]             ex4_data;

  always_ff @(posedge clk) begin
    if (rst) begin
      ex4_valid <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        ex4_valid[slot] <= done[slot] && ex3_info[slot].load;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (done[1]) begin
      ex4_port0 <= ex3_merged[1];
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (done[slot]) begin
        ex4_info[slot] <= ex3_info[slot];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Uncorrectable halves
  // --------------------------------------------------------------------------
  // The DTCM flags every uncorrectable half that a granted request read, a
  // load or the old half of a partial store, in the cycle after the grant.
  // The bundle has committed by then, so the error goes to the commit stage
  // as a DATA_ERROR with the failing half's address, one cycle later.
  localparam int HALF_LSB = 2;

  logic        [SLOTS-1:0]                                  checked_q;
  logic        [SLOTS-1:0]                                  checked_ie_q;
  logic        [SLOTS-1:0][DTCM_BANKS-1:0][      ROW_W-1:0] checked_rows_q;
  logic        [SLOTS-1:0][DTCM_BANKS-1:0][DTCM_HALVES-1:0] port_rerr;
  logic        [SLOTS-1:0]                                  port_error;
  logic        [SLOTS-1:0][    ADDR_W-1:0]                  port_tval;
  data_error_t                                              error_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      checked_q <= '0;
    end else begin
      checked_q <= gnt;
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (gnt[slot]) begin
        checked_ie_q[slot]   <= ex3_ie;
        checked_rows_q[slot] <= ex3_rows[slot];
      end
    end
  end

  assign port_rerr[0] = dtcm_ls0.rerr;
  assign port_rerr[1] = dtcm_ls1.rerr;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      port_error[slot] = checked_q[slot] && |port_rerr[slot];
      port_tval[slot]  = '0;
      for (int bank = DTCM_BANKS - 1; bank >= 0; bank--) begin
        for (int half = DTCM_HALVES - 1; half >= 0; half--) begin
          if (port_rerr[slot][bank][half]) begin
            port_tval[slot] = DTCM_BASE | ADDR_W'({
              checked_rows_q[slot][bank], BANK_W'(bank), 1'(half), HALF_LSB'(0)
            });
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      error_q <= '0;
    end else begin
      error_q.valid <= |port_error;
      error_q.ie    <= port_error[0] ? checked_ie_q[0] : checked_ie_q[1];
      error_q.tval  <= port_error[0] ? port_tval[0] : port_tval[1];
    end
  end

  assign error = error_q;

  assign ex4_rdata[0] = dtcm_ls0.rdata;
  assign ex4_rdata[1] = ex4_port0 ? dtcm_ls0.rdata : dtcm_ls1.rdata;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_align
    cas_lsu_align u_align (
        .info (ex4_info[slot]),
        .rdata(ex4_rdata[slot]),
        .data (ex4_data[slot])
    );

    assign wb[slot].valid                = ex4_valid[slot];
    assign wb[slot].vec                  = ex4_info[slot].vec;
    assign wb[slot].pair                 = ex4_info[slot].pair;
    assign wb[slot].rd                   = ex4_info[slot].rd;
    assign wb[slot].data                 = ex4_data[slot];

    // ------------------------------------------------------------------------
    // Loads still to be written, for the scoreboard
    // ------------------------------------------------------------------------
    assign ld_tags[slot][TAG_EX3].valid  = ex3_wait[slot] && ex3_info[slot].load;
    assign ld_tags[slot][TAG_EX3].vec    = ex3_info[slot].vec;
    assign ld_tags[slot][TAG_EX3].pair   = ex3_info[slot].pair;
    assign ld_tags[slot][TAG_EX3].rd     = ex3_info[slot].rd;
    assign ld_tags[slot][TAG_SKID].valid = skid_wait[slot] && skid_info[slot].load;
    assign ld_tags[slot][TAG_SKID].vec   = skid_info[slot].vec;
    assign ld_tags[slot][TAG_SKID].pair  = skid_info[slot].pair;
    assign ld_tags[slot][TAG_SKID].rd    = skid_info[slot].rd;
    assign ld_tags[slot][TAG_EX4].valid  = ex4_valid[slot];
    assign ld_tags[slot][TAG_EX4].vec    = ex4_info[slot].vec;
    assign ld_tags[slot][TAG_EX4].pair   = ex4_info[slot].pair;
    assign ld_tags[slot][TAG_EX4].rd     = ex4_info[slot].rd;
  end

endmodule
