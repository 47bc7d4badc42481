// ============================================================================
// dma_tests.svh : DMA bench scenarios
// ============================================================================

// --------------------------------------------------------------------------
// Helpers
// --------------------------------------------------------------------------
task automatic check_sys_all();
  bit [31:0] addr;
  foreach (sys_model.words[k]) begin
    addr = {k, 3'b000};
    if (sys_mem.read(addr) !== sys_model.words[k]) begin
      fail($sformatf("system %h holds %h, expected %h", addr, sys_mem.read(addr), sys_model.words[k]
           ));
      return;
    end
  end
  foreach (sys_mem.words[k]) begin
    if (!sys_model.words.exists(k)) begin
      addr = {k, 3'b000};
      fail($sformatf("system %h written with no descriptor covering it", addr));
      return;
    end
  end
endtask

task automatic set_memory(int latency_min, int latency_max, int ready_percent);
  if (BUILD_M) begin
    axi.latency_min   = latency_min;
    axi.latency_max   = latency_max;
    axi.ready_percent = ready_percent;
  end
endtask

task automatic add_error_window(bit [31:0] first, bit [31:0] last);
  if (BUILD_M) begin
    axi.err_first.push_back(first);
    axi.err_last.push_back(last);
  end else begin
    ahb.err_first.push_back(first);
    ahb.err_last.push_back(last);
  end
endtask

function automatic desc_c random_desc(int chan, bit [31:0] tcm_area, bit [31:0] tcm_size,
                                      bit [31:0] sys_area);
  desc_c d;
  bit [31:0] len = 32'(8 * (1 + rng.below(64)));
  int rows = 1 + rng.below(4);
  bit [31:0] tcm_stride = len + 32'(8 * rng.below(9));
  bit [31:0] sys_stride = len + 32'(8 * rng.below(17));
  bit [31:0] tcm_addr = tcm_area + 32'(8 * rng.below(
      int'((tcm_size - 32'(rows) * tcm_stride) / 8)
  ));
  bit [31:0] sys_addr = sys_area + 32'(8 * rng.below(4096));
  bit dir = rng.chance(50);
  if (dir == TO_TCM) begin
    d = make_desc(dir, sys_addr, tcm_addr, len, rows, sys_stride, tcm_stride);
  end else begin
    d = make_desc(dir, tcm_addr, sys_addr, len, rows, tcm_stride, sys_stride);
  end
  return d;
endfunction

task automatic mpu_change(bit enable, bit [31:0] first, bit [31:0] last, bit [2:0] domain,
                          bit deny_read, bit deny_write);
  longint asked = tbi.cycle;
  u_mpu.staged[0].enable     = enable;
  u_mpu.staged[0].first      = first;
  u_mpu.staged[0].last       = last;
  u_mpu.staged[0].domain     = domain;
  u_mpu.staged[0].deny_read  = deny_read;
  u_mpu.staged[0].deny_write = deny_write;
  u_mpu.change_req           = 1'b1;
  while (u_mpu.change_req) @(posedge tbi.clk);
  $display("MPU change took effect %0d cycles after it was asked for", u_mpu.effect_cycle - asked);
endtask

// --------------------------------------------------------------------------
// Chained copy: A moves S into D, B moves D to T, so T must equal S
// --------------------------------------------------------------------------
task automatic test_chain();
  desc_c        chain             [$];
  bit    [31:0] s = 32'h8000_0000;
  bit    [31:0] d = 32'h0000_2000;
  bit    [31:0] t = 32'h8010_0000;

  chain.push_back(make_desc(TO_TCM, s, d, 32'd1024));
  chain.push_back(make_desc(TO_SYS, d, t, 32'd1024));
  load_chain(32'h100, chain);
  apply_chain(chain);
  start(0, 32'h100);
  expect_done(0);
  check_tcm(d, 128);
  check_sys(t, 128);
  for (int i = 0; i < 128; i++) begin
    if (sys_mem.read(t + 32'(i * 8)) !== pattern(s + 32'(i * 8))) begin
      fail($sformatf("T word %0d differs from S", i));
      break;
    end
  end
  if (done_count[0] != 1) fail($sformatf("%0d done pulses for one chain", done_count[0]));

  // Two-dimensional blocks, rows off the 64-byte grid on the system side
  chain.delete();
  fill_tcm(32'h4000, 24);
  fill_tcm(32'h5000, 25);
  chain.push_back(make_desc(TO_TCM, 32'h8100_0000, 32'h4000, 32'd40, 4, 32'h100, 32'd48));
  chain.push_back(make_desc(TO_SYS, 32'h4000, 32'h8200_0008, 32'd40, 4, 32'd48, 32'h80));
  chain.push_back(make_desc(TO_TCM, 32'h8200_0008, 32'h5000, 32'd200, 3, 32'h80, 32'd0));
  load_chain(32'h200, chain);
  apply_chain(chain);
  start(1, 32'h200);
  expect_done(1);
  check_tcm(32'h4000, 24);
  check_tcm(32'h5000, 25);
  check_sys_all();
endtask

// --------------------------------------------------------------------------
// Random chains on every channel at once
// --------------------------------------------------------------------------
task automatic test_random(int rounds);
  for (int round = 0; round < rounds; round++) begin
    set_memory(1 + rng.below(4), 4 + rng.below(30), 40 + rng.below(61));
    for (int c = 0; c < 4; c++) begin
      desc_c chain[$];
      bit [31:0] area = 32'h1000 + 32'(c) * 32'h3000;
      int count = 2 + rng.below(3);
      fill_tcm(area, 32'h3000 / 8);
      for (int i = 0; i < count; i++) begin
        chain.push_back(random_desc(c, area, 32'h3000, 32'h9000_0000 + 32'(c) * 32'h10_0000));
      end
      load_chain(32'h100 + 32'(c) * 32'h200, chain);
      apply_chain(chain);
      reg_write(c, REG_WEIGHT, 32'(1 + rng.below(15)));
      reg_write(c, REG_DOMAIN, 32'(rng.below(8)));
    end
    for (int c = 0; c < 4; c++) start(c, 32'h100 + 32'(c) * 32'h200);
    for (int c = 0; c < 4; c++) expect_done(c);
    for (int c = 0; c < 4; c++) check_tcm(32'h1000 + 32'(c) * 32'h3000, 32'h3000 / 8);
    check_sys_all();
    bus_idle_check();
  end
endtask

// --------------------------------------------------------------------------
// Abort in mid-transfer, both directions, then reuse
// --------------------------------------------------------------------------
task automatic test_abort();
  desc_c chain[$];
  bit [31:0] status;
  set_memory(20, 60, 40);

  chain.push_back(make_desc(TO_TCM, 32'h8300_0000, 32'h4000, 32'h800, 8, 32'h800, 32'h800));
  load_chain(32'h100, chain);
  chain.delete();
  fill_tcm(32'h8000, 256);
  chain.push_back(make_desc(TO_SYS, 32'h8000, 32'h8400_0000, 32'h800, 8, 32'd0, 32'h800));
  load_chain(32'h200, chain);
  start(0, 32'h100);
  start(1, 32'h200);
  repeat (400 + rng.below(200)) @(posedge tbi.clk);
  reg_write(0, REG_CTRL, 32'h2);
  repeat (rng.below(100)) @(posedge tbi.clk);

  // Hold the write requests back so that a staged block waits when the abort
  // comes, and let the request already checked go afterwards
  if (BUILD_M) axi.aw_hold = 1'b1;
  repeat (100) @(posedge tbi.clk);
  reg_write(1, REG_CTRL, 32'h2);
  repeat (20) @(posedge tbi.clk);
  if (BUILD_M) axi.aw_hold = 1'b0;
  expect_error(0, CAUSE_ABORT, 32'h100);
  expect_error(1, CAUSE_ABORT, 32'h200);
  if (err_count[0] != 1 || err_count[1] != 1) fail("abort gave no single error pulse");
  bus_idle_check();

  // Anything the aborted writes left is outside the reference from here on
  foreach (sys_mem.words[k]) sys_model.write({k, 3'b000}, sys_mem.words[k]);

  set_memory(2, 10, 80);
  chain.delete();
  chain.push_back(make_desc(TO_TCM, 32'h8500_0000, 32'hA000, 32'h200, 2, 32'h400, 32'h200));
  chain.push_back(make_desc(TO_SYS, 32'hA000, 32'h8600_0000, 32'h400));
  load_chain(32'h300, chain);
  apply_chain(chain);
  start(0, 32'h300);
  expect_done(0);
  check_tcm(32'hA000, 128);
  check_sys_all();
endtask

// --------------------------------------------------------------------------
// Bus errors stop one channel, the others finish
// --------------------------------------------------------------------------
task automatic test_bus_err();
  desc_c chain[$];
  set_memory(4, 20, 60);
  add_error_window(32'hA000_0140, 32'hA000_017F);
  add_error_window(32'hA100_0200, 32'hA100_023F);

  // Only the last word of the second burst, and in build N only its low half
  add_error_window(32'hA200_0078, 32'hA200_007B);

  chain.push_back(make_desc(TO_TCM, 32'hA000_0000, 32'h4000, 32'd1024));
  load_chain(32'h100, chain);
  chain.delete();
  fill_tcm(32'h6000, 128);
  chain.push_back(make_desc(TO_TCM, 32'h8700_0000, 32'h5000, 32'd512));
  chain.push_back(make_desc(TO_SYS, 32'h6000, 32'h8800_0000, 32'd1024, 1));
  load_chain(32'h200, chain);
  apply_chain(chain);
  chain.delete();
  fill_tcm(32'h7000, 128);
  chain.push_back(make_desc(TO_SYS, 32'h7000, 32'hA100_0000, 32'd1024));
  load_chain(32'h300, chain);
  chain.delete();
  chain.push_back(make_desc(TO_TCM, 32'hA200_0000, 32'h7800, 32'd256));
  load_chain(32'h380, chain);

  start(0, 32'h100);
  start(1, 32'h200);
  start(2, 32'h300);
  start(3, 32'h380);
  expect_error(0, CAUSE_BUS_READ, 32'hA000_0140);
  expect_done(1);
  expect_error(2, CAUSE_BUS_WRITE, 32'hA100_0200);
  expect_error(3, CAUSE_BUS_READ, 32'hA200_0040);
  check_tcm(32'h5000, 64);
  check_sys(32'h8800_0000, 128);
  bus_idle_check();
endtask

// --------------------------------------------------------------------------
// Malformed descriptors
// --------------------------------------------------------------------------
task automatic malformed_case(desc_c d, bit [31:0] ptr, int cause, bit [31:0] addr);
  desc_c chain[$];
  chain.push_back(d);
  load_chain(32'h400, chain);
  start(1, ptr);
  expect_error(1, cause, addr);
  bus_idle_check();
endtask

task automatic test_malformed();
  desc_c chain[$];
  desc_c d;

  d = make_desc(TO_TCM, 32'h8000_0000, 32'h4000, 32'd64);
  malformed_case(d, 32'h404, CAUSE_DESC_PTR, 32'h404);
  malformed_case(d, TCM_SIZE - 32'd16, CAUSE_DESC_PTR, TCM_SIZE - 32'd16);
  d = make_desc(TO_TCM, 32'h8000_0004, 32'h4000, 32'd64);
  malformed_case(d, 32'h400, CAUSE_FORMAT, 32'h400);
  d = make_desc(TO_TCM, 32'h8000_0000, 32'h4000, 32'd0);
  malformed_case(d, 32'h400, CAUSE_FORMAT, 32'h400);
  d = make_desc(TO_TCM, 32'h8000_0000, 32'h4000, 32'd64, 0);
  malformed_case(d, 32'h400, CAUSE_FORMAT, 32'h400);
  d = make_desc(TO_TCM, 32'h8000_0000, 32'h4000, 32'd64, 2, 32'd64, 32'd12);
  malformed_case(d, 32'h400, CAUSE_FORMAT, 32'h400);
  d = make_desc(TO_TCM, 32'h8000_0000, TCM_SIZE - 32'd8, 32'd16);
  malformed_case(d, 32'h400, CAUSE_RANGE, TCM_SIZE - 32'd8);
  d = make_desc(TO_SYS, 32'h4000, 32'h0004_0000, 32'd64);
  malformed_case(d, 32'h400, CAUSE_RANGE, 32'h0004_0000);
  d = make_desc(TO_TCM, 32'h000F_FFC0, 32'h4000, 32'd128);
  malformed_case(d, 32'h400, CAUSE_RANGE, 32'h000F_FFC0);
  d = make_desc(TO_SYS, 32'h4000, 32'hFFFF_FFF8, 32'd16);
  malformed_case(d, 32'h400, CAUSE_RANGE, 32'hFFFF_FFF8);

  // The third row leaves the DTCM after two good rows
  d = make_desc(TO_TCM, 32'h8000_0000, TCM_SIZE - 32'h100, 32'h40, 4, 32'h40, 32'h80);
  malformed_case(d, 32'h400, CAUSE_RANGE, TCM_SIZE);

  // The channel works again afterwards
  chain.push_back(make_desc(TO_TCM, 32'h8000_1000, 32'h4000, 32'd256));
  load_chain(32'h500, chain);
  apply_chain(chain);
  start(1, 32'h500);
  expect_done(1);
  check_tcm(32'h4000, 32);
endtask

// --------------------------------------------------------------------------
// MPU reprogramming while channels are in flight
// --------------------------------------------------------------------------
task automatic test_mpu();
  desc_c        chain    [$];
  bit    [31:0] err_addr;
  set_memory(10, 30, 50);

  // A good channel runs beside every case
  chain.push_back(make_desc(TO_TCM, 32'h8B00_0000, 32'h2000, 32'h400, 4, 32'h400, 32'h400));
  load_chain(32'h400, chain);
  apply_chain(chain);
  reg_write(3, REG_DOMAIN, 32'd1);
  start(3, 32'h400);

  // DTCM writes of a system-to-DTCM channel
  chain.delete();
  chain.push_back(make_desc(TO_TCM, 32'h8800_0000, 32'h8000, 32'h1000, 4, 32'h1000, 32'h1000));
  load_chain(32'h100, chain);
  reg_write(0, REG_DOMAIN, 32'd3);
  start(0, 32'h100);
  repeat (300 + rng.below(200)) @(posedge tbi.clk);
  mpu_change(1'b1, 32'h8000, 32'hBFFF, 3'd3, 1'b0, 1'b1);
  expect_error(0, CAUSE_MPU_DTCM, 32'h0, 1'b0);
  reg_read(0, REG_ERR_ADDR, err_addr);
  if (err_addr < 32'h8000 || err_addr > 32'hBFFF) fail("MPU error address outside the window");

  // DTCM reads of a DTCM-to-system channel
  mpu_change(1'b0, 32'h0, 32'h0, 3'd0, 1'b0, 1'b0);
  chain.delete();
  chain.push_back(make_desc(TO_SYS, 32'h8000, 32'h8900_0000, 32'h1000, 4, 32'h1000, 32'h1000));
  load_chain(32'h200, chain);
  reg_write(1, REG_DOMAIN, 32'd5);
  start(1, 32'h200);
  repeat (300 + rng.below(200)) @(posedge tbi.clk);
  mpu_change(1'b1, 32'h8000, 32'hBFFF, 3'd5, 1'b1, 1'b0);
  expect_error(1, CAUSE_MPU_DTCM, 32'h0, 1'b0);

  // System writes
  mpu_change(1'b0, 32'h0, 32'h0, 3'd0, 1'b0, 1'b0);
  chain.delete();
  chain.push_back(make_desc(TO_SYS, 32'h8000, 32'h8A00_0000, 32'h1000, 4, 32'h1000, 32'h1000));
  load_chain(32'h300, chain);
  reg_write(2, REG_DOMAIN, 32'd6);
  start(2, 32'h300);
  repeat (300 + rng.below(200)) @(posedge tbi.clk);
  mpu_change(1'b1, 32'h8A00_0000, 32'h8A00_FFFF, 3'd6, 1'b0, 1'b1);
  expect_error(2, CAUSE_MPU_SYSTEM, 32'h0, 1'b0);

  // System reads
  mpu_change(1'b0, 32'h0, 32'h0, 3'd0, 1'b0, 1'b0);
  chain.delete();
  chain.push_back(make_desc(TO_TCM, 32'h8C00_0000, 32'hC000, 32'h800, 4, 32'h800, 32'h0));
  load_chain(32'h380, chain);
  reg_write(2, REG_DOMAIN, 32'd4);
  start(2, 32'h380);
  repeat (200 + rng.below(200)) @(posedge tbi.clk);
  mpu_change(1'b1, 32'h8C00_0000, 32'h8C00_FFFF, 3'd4, 1'b1, 1'b0);
  expect_error(2, CAUSE_MPU_SYSTEM, 32'h0, 1'b0);
  mpu_change(1'b0, 32'h0, 32'h0, 3'd0, 1'b0, 1'b0);

  expect_done(3);
  check_tcm(32'h2000, 128);

  // Domain frozen against the host by the lock, not against the core
  begin
    bit [31:0] unused;
    bit        err;
    tbi.mpu_lock = 1'b1;
    rb_access(1'b1, chan_reg(0, REG_DOMAIN), 32'd2, unused, err);
    if (!err) fail("host write to a locked channel domain accepted");
    rb_access(1'b1, chan_reg(0, REG_DOMAIN), 32'd2, unused, err, 1'b0);
    if (err) fail("core write to a channel domain refused under the lock");
    rb_access(1'b0, chan_reg(0, REG_DOMAIN), 32'd0, unused, err);
    if (unused != 32'd2) fail("channel domain not written by the core");
    tbi.mpu_lock = 1'b0;
  end
endtask

// --------------------------------------------------------------------------
// Weighted share of DMA bank cycles
// --------------------------------------------------------------------------
// Starts one long descriptor a channel, rows of size bytes, at the weights
// given, with the grant counts cleared
task automatic share_start(int weights[4], bit dirs[4], bit [31:0] size, int rows);
  desc_c chain[$];
  share_size = size;
  for (int c = 0; c < 4; c++) begin
    share_base[c] = 32'h2000 + 32'(c) * 32'h1000;
    chain.delete();
    if (dirs[c] == TO_TCM) begin
      chain.push_back(make_desc(TO_TCM, 32'hB000_0000 + 32'(c) * 32'h10_0000, share_base[c],
                                size, rows, size, 32'h0));
    end else begin
      chain.push_back(make_desc(TO_SYS, share_base[c], 32'hB800_0000 + 32'(c) * 32'h10_0000,
                                size, rows, 32'h0, size));
    end
    load_chain(32'h100 + 32'(c) * 32'h40, chain);
    reg_write(c, REG_WEIGHT, 32'(weights[c]));
    share_grants[c] = 0;
  end
  for (int c = 0; c < 4; c++) start(c, 32'h100 + 32'(c) * 32'h40);
endtask

// Aborts every channel and takes the system memory as the slave left it
task automatic share_stop();
  for (int c = 0; c < 4; c++) reg_write(c, REG_CTRL, 32'h2);
  for (int c = 0; c < 4; c++) expect_error(c, CAUSE_ABORT, 32'h100 + 32'(c) * 32'h40);
  foreach (sys_mem.words[k]) sys_model.write({k, 3'b000}, sys_mem.words[k]);
endtask

// Each channel's share of the counted DMA bank cycles is within the
// tolerance of its weight's share
task automatic share_check(string name, int weights[4]);
  int total;
  real weight_sum;
  real share;
  real expected;
  total = 0;
  weight_sum = 0.0;
  for (int c = 0; c < 4; c++) begin
    total += share_grants[c];
    weight_sum += real'(weights[c]);
  end
  for (int c = 0; c < 4; c++) begin
    share    = real'(share_grants[c]) / real'(total);
    expected = real'(weights[c]) / weight_sum;
    $display("share %s: channel %0d weight %0d grants %0d share %0.4f expected %0.4f", name, c,
             weights[c], share_grants[c], share, expected);
    if (share < expected * (1.0 - SHARE_TOLERANCE) || share > expected * (1.0 + SHARE_TOLERANCE))
      begin
      fail($sformatf(
           "share %s of channel %0d is %0.4f, expected %0.4f within 10 percent",
           name,
           c,
           share,
           expected
           ));
    end
  end
  $display("share %s: %0d DMA bank cycles in %0d cycles", name, total, SHARE_CYCLES);
endtask

task automatic share_phase(string name, int weights[4], bit dirs[4], int latency);
  set_memory(latency, latency + 4, 90);
  share_start(weights, dirs, 32'h800, 400);
  repeat (1000) @(posedge tbi.clk);
  share_count = 1'b1;
  repeat (SHARE_CYCLES) @(posedge tbi.clk);
  share_count = 1'b0;
  share_stop();
  share_check(name, weights);
endtask

task automatic test_share(bit one_way, bit mixed);
  ls_load = 1'b1;
  if (one_way) begin
    share_phase("to_dtcm", '{1, 2, 3, 4}, '{TO_TCM, TO_TCM, TO_TCM, TO_TCM}, 2);
    share_phase("to_system", '{3, 1, 4, 2}, '{TO_SYS, TO_SYS, TO_SYS, TO_SYS}, 2);
    share_phase("long_latency", '{1, 2, 3, 4}, '{TO_TCM, TO_TCM, TO_TCM, TO_TCM}, 40);
  end
  if (mixed) begin
    share_phase("mixed", '{4, 1, 2, 8}, '{TO_TCM, TO_SYS, TO_TCM, TO_SYS}, 2);
  end
  ls_load = 1'b0;
endtask

// --------------------------------------------------------------------------
// One channel far above the others
// --------------------------------------------------------------------------
// The weight of 15 goes to a channel that moves data to the system, against
// channels of both directions, against three more channels to the system,
// and with a slave of 40 to 44 cycles. Such a channel has DTCM work only
// while it has a staging block to fill, so its share shows whether the
// staging keeps up with the share its weight asks for.
task automatic test_share_skewed();
  ls_load = 1'b1;
  share_phase("skewed_0", '{15, 1, 1, 1}, '{TO_SYS, TO_TCM, TO_SYS, TO_TCM}, 2);
  share_phase("skewed_2", '{1, 1, 15, 1}, '{TO_SYS, TO_TCM, TO_SYS, TO_TCM}, 2);
  share_phase("skewed_3", '{15, 1, 3, 1}, '{TO_SYS, TO_TCM, TO_SYS, TO_TCM}, 2);
  share_phase("skewed_wide", '{2, 10, 15, 5}, '{TO_SYS, TO_TCM, TO_SYS, TO_TCM}, 2);
  share_phase("skewed_system", '{15, 1, 1, 1}, '{TO_SYS, TO_SYS, TO_SYS, TO_SYS}, 2);
  share_phase("skewed_latency", '{1, 15, 1, 1}, '{TO_TCM, TO_SYS, TO_TCM, TO_SYS}, 40);
  ls_load = 1'b0;
endtask

// --------------------------------------------------------------------------
// Outstanding reads and writes
// --------------------------------------------------------------------------
task automatic test_outstanding();
  desc_c chain[$];
  set_memory(60, 80, 100);
  for (int c = 0; c < 4; c++) begin
    chain.delete();
    if (c < 2) begin
      chain.push_back(
          make_desc(
          TO_TCM, 32'hC000_0000 + 32'(c) * 32'h10_0000, 32'h2000 + 32'(c) * 32'h2000, 32'h2000));
    end else begin
      fill_tcm(32'h2000 + 32'(c) * 32'h2000, 32'h2000 / 8);
      chain.push_back(
          make_desc(
          TO_SYS, 32'h2000 + 32'(c) * 32'h2000, 32'hC800_0000 + 32'(c) * 32'h10_0000, 32'h2000));
    end
    load_chain(32'h100 + 32'(c) * 32'h40, chain);
    apply_chain(chain);
  end
  for (int c = 0; c < 4; c++) start(c, 32'h100 + 32'(c) * 32'h40);
  for (int c = 0; c < 4; c++) expect_done(c);
  for (int c = 0; c < 2; c++) check_tcm(32'h2000 + 32'(c) * 32'h2000, 32'h2000 / 8);
  check_sys_all();
  $display("outstanding: at most %0d reads and %0d writes", axi.reads_max, axi.writes_max);
  if (axi.reads_max != 8) fail($sformatf("reads outstanding peaked at %0d, not 8", axi.reads_max));
  if (axi.writes_max != 8) begin
    fail($sformatf("writes outstanding peaked at %0d, not 8", axi.writes_max));
  end
endtask

// --------------------------------------------------------------------------
// Block reset in mid-traffic
// --------------------------------------------------------------------------
task automatic test_reset();
  desc_c chain[$];
  bit [31:0] status;
  set_memory(5, 30, 60);
  for (int c = 0; c < 4; c++) begin
    chain.delete();
    chain.push_back(make_desc(
                    c[0] ? TO_SYS : TO_TCM,
                    c[0] ? 32'h2000 : 32'hD000_0000,
                    c[0] ? 32'hD100_0000 : 32'h4000 + 32'(c) * 32'h800,
                    32'h800,
                    4,
                    32'h0,
                    32'h0
                    ));
    load_chain(32'h100 + 32'(c) * 32'h40, chain);
    start(c, 32'h100 + 32'(c) * 32'h40);
  end
  repeat (200 + rng.below(300)) @(posedge tbi.clk);
  #1;
  tbi.rst = 1'b1;
  repeat (3) @(posedge tbi.clk);
  #1;
  tbi.rst   = 1'b0;

  // Register access in the first cycle out of reset
  rb.req    = 1'b1;
  rb.we     = 1'b0;
  rb.addr   = 16'h8000 | 16'(chan_reg(2, REG_STATUS) & 32'h0FFF);
  rb.priv   = 1'b1;
  rb.host   = 1'b1;
  rb.commit = 1'b1;
  @(negedge tbi.clk);
  if (!rb.ready || rb.err || rb.rdata != 32'h0) begin
    fail($sformatf("status after reset: ready %b err %b data %h", rb.ready, rb.err, rb.rdata));
  end
  @(posedge tbi.clk);
  #1;
  rb.req = 1'b0;

  // DTCM contents survive the reset only as far as the reference knows them
  for (int c = 0; c < 4; c++) begin
    done_count[c] = 0;
    err_count[c]  = 0;
  end
  fill_tcm(32'h100, 64);
  foreach (sys_mem.words[k]) sys_model.write({k, 3'b000}, sys_mem.words[k]);
  for (int c = 0; c < 4; c++) begin
    bit [31:0] area = 32'h1000 + 32'(c) * 32'h3000;
    chain.delete();
    fill_tcm(area, 32'h3000 / 8);
    chain.push_back(random_desc(c, area, 32'h3000, 32'hE000_0000 + 32'(c) * 32'h10_0000));
    chain.push_back(random_desc(c, area, 32'h3000, 32'hE000_0000 + 32'(c) * 32'h10_0000));
    load_chain(32'h100 + 32'(c) * 32'h40, chain);
    apply_chain(chain);
  end
  for (int c = 0; c < 4; c++) start(c, 32'h100 + 32'(c) * 32'h40);
  for (int c = 0; c < 4; c++) expect_done(c);
  for (int c = 0; c < 4; c++) check_tcm(32'h1000 + 32'(c) * 32'h3000, 32'h3000 / 8);
  check_sys_all();
endtask

// --------------------------------------------------------------------------
// Drain pulses under random traffic
// --------------------------------------------------------------------------
task automatic test_drain();
  bit stop_pulses = 1'b0;
  fork
    begin
      while (!stop_pulses) begin
        repeat (1 + rng.below(80)) @(posedge tbi.clk);
        #1;
        drain_random = !stop_pulses;
        repeat (1 + rng.below(120)) @(posedge tbi.clk);
        #1;
        drain_random = 1'b0;
      end
    end
  join_none
  test_random(2);
  stop_pulses = 1'b1;
  if (drain_quiet == 0) fail("drain was never seen with nothing pending");
  $display("%0d cycles of drain with nothing pending", drain_quiet);
endtask

// --------------------------------------------------------------------------
// Error in the middle of a burst
// --------------------------------------------------------------------------
// No transfer of a failed burst may follow its error on the AHB5 bus
task automatic expect_cut(bit [31:0] first, bit [31:0] last);
  if (BUILD_M) return;
  foreach (ahb.accepted[i]) begin
    if (ahb.accepted[i] >= first && ahb.accepted[i] <= last) begin
      fail($sformatf("transfer at %h sent after the error of its burst", ahb.accepted[i]));
      return;
    end
  end
endtask

task automatic test_bus_err_cancel();
  desc_c chain[$];
  bit [63:0] data;
  set_memory(2, 8, 70);

  // A read burst failing on a low half in its third word
  add_error_window(32'hB000_0090, 32'hB000_0093);
  fill_tcm(32'h4000, 64);
  chain.push_back(make_desc(TO_TCM, 32'hB000_0000, 32'h4000, 32'd512));
  load_chain(32'h100, chain);
  start(0, 32'h100);
  expect_error(0, CAUSE_BUS_READ, 32'hB000_0080);
  for (int i = 0; i < 64; i++) begin
    bit [31:0] addr = 32'h4000 + 32'(i * 8);
    tcm_read(addr, data);
    if (addr >= 32'h4080 && data !== tcm_model.read(addr)) begin
      fail($sformatf("DTCM %h written with %h after the failed burst", addr, data));
      break;
    end else if (data !== tcm_model.read(addr) && data !== pattern(32'hB000_0000 + 32'(i * 8))) begin
      fail($sformatf("DTCM %h holds %h, neither old nor copied", addr, data));
      break;
    end
  end
  expect_cut(32'hB000_0094, 32'hB000_00BF);

  // A read burst failing on its first transfer
  add_error_window(32'hB200_0000, 32'hB200_0003);
  fill_tcm(32'h4400, 8);
  chain.delete();
  chain.push_back(make_desc(TO_TCM, 32'hB200_0000, 32'h4400, 32'd64));
  load_chain(32'h140, chain);
  start(2, 32'h140);
  expect_error(2, CAUSE_BUS_READ, 32'hB200_0000);
  check_tcm(32'h4400, 8);
  expect_cut(32'hB200_0004, 32'hB200_003F);

  // A write burst failing on a high half in its second word, the whole word
  // in build M
  add_error_window(BUILD_M ? 32'hB100_0048 : 32'hB100_004C, 32'hB100_004F);
  fill_tcm(32'h6000, 32);
  chain.delete();
  chain.push_back(make_desc(TO_SYS, 32'h6000, 32'hB100_0000, 32'd256));
  load_chain(32'h180, chain);
  start(1, 32'h180);
  expect_error(1, CAUSE_BUS_WRITE, 32'hB100_0040);
  expect_cut(32'hB100_0050, 32'hB100_007F);
  if (!BUILD_M) begin
    for (bit [31:0] addr = 32'hB100_0050; addr < 32'hB100_0080; addr += 8) begin
      if (sys_mem.words.exists(addr[31:3])) fail($sformatf("system %h written after the error", addr));
    end
  end

  // A write burst failing on its last transfer, with nothing left to cancel
  add_error_window(BUILD_M ? 32'hB300_0038 : 32'hB300_003C, 32'hB300_003F);
  fill_tcm(32'h6800, 8);
  chain.delete();
  chain.push_back(make_desc(TO_SYS, 32'h6800, 32'hB300_0000, 32'd64));
  load_chain(32'h1C0, chain);
  start(3, 32'h1C0);
  expect_error(3, CAUSE_BUS_WRITE, 32'hB300_0000);
  bus_idle_check();

  // The bus carries on normally afterwards
  foreach (sys_mem.words[k]) sys_model.write({k, 3'b000}, sys_mem.words[k]);
  chain.delete();
  fill_tcm(32'h7000, 32);
  chain.push_back(make_desc(TO_SYS, 32'h7000, 32'hB400_0000, 32'd256));
  chain.push_back(make_desc(TO_TCM, 32'hB400_0000, 32'h7800, 32'd256));
  load_chain(32'h200, chain);
  apply_chain(chain);
  start(0, 32'h200);
  expect_done(0);
  check_tcm(32'h7800, 32);
  check_sys_all();
endtask

// --------------------------------------------------------------------------
// System slave that never accepts
// --------------------------------------------------------------------------
task automatic set_stuck(bit stuck);
  if (BUILD_M) axi.stuck = stuck;
  else ahb.stuck = stuck;
endtask

// Starts a read on channel 0, a write on channel 1 or both against a slave
// that never takes their bursts, and checks that each stays busy with
// pending high
task automatic start_stuck(bit read, bit write);
  desc_c chain[$];
  bit [31:0] status;
  set_memory(2, 6, 80);
  set_stuck(1'b1);
  fill_tcm(32'h4000, 64);
  fill_tcm(32'h5000, 32);
  chain.push_back(make_desc(TO_TCM, 32'hC000_0000, 32'h4000, 32'd512));
  load_chain(32'h100, chain);
  chain.delete();
  chain.push_back(make_desc(TO_SYS, 32'h5000, 32'hC100_0000, 32'd256));
  load_chain(32'h140, chain);
  if (read) start(0, 32'h100);
  if (write) start(1, 32'h140);
  repeat (300) @(posedge tbi.clk);
  for (int c = 0; c < 2; c++) begin
    if (c == 0 ? !read : !write) continue;
    reg_read(c, REG_STATUS, status);
    if (!status[0]) fail($sformatf("channel %0d idle against a stuck slave", c));
  end
  if (!tbi.pending) fail("pending low with a burst waiting on the system slave");
endtask

// The abort cannot finish while the slave holds the checked burst
task automatic stuck_abort(int chan);
  bit [31:0] status;
  start_stuck(chan == 0, chan == 1);
  reg_write(chan, REG_CTRL, 32'h2);
  mpu_pending_change();
  repeat (500) @(posedge tbi.clk);
  reg_read(chan, REG_STATUS, status);
  if (status[2:0] != 3'b001) begin
    fail($sformatf("channel %0d status %h while the slave holds its burst", chan, status));
  end
  if (!tbi.pending) fail("pending fell while the slave holds the burst");
  if (!u_mpu.change_req) fail("MPU change took effect while the slave holds the burst");

  // Once the slave answers, the abort completes and the data is dropped
  set_stuck(1'b0);
  expect_error(chan, CAUSE_ABORT, chan == 0 ? 32'h100 : 32'h140);
  while (u_mpu.change_req) @(posedge tbi.clk);
  check_tcm(32'h4000, 64);
  bus_idle_check();
endtask

task automatic test_stuck_abort();
  desc_c chain[$];
  stuck_abort(0);
  stuck_abort(1);

  foreach (sys_mem.words[k]) sys_model.write({k, 3'b000}, sys_mem.words[k]);
  chain.push_back(make_desc(TO_TCM, 32'hC200_0000, 32'h6000, 32'd256));
  load_chain(32'h180, chain);
  apply_chain(chain);
  start(0, 32'h180);
  expect_done(0);
  check_tcm(32'h6000, 32);
endtask

// Asks the MPU stand-in for a change that does not deny anything the test uses
task automatic mpu_pending_change();
  u_mpu.staged[0].enable     = 1'b1;
  u_mpu.staged[0].first      = 32'hF000_0000;
  u_mpu.staged[0].last       = 32'hF000_FFFF;
  u_mpu.staged[0].domain     = 3'd0;
  u_mpu.staged[0].deny_read  = 1'b1;
  u_mpu.staged[0].deny_write = 1'b1;
  u_mpu.change_req           = 1'b1;
endtask

task automatic test_stuck_reset();
  desc_c chain[$];
  start_stuck(1'b1, 1'b1);
  mpu_pending_change();
  repeat (100) @(posedge tbi.clk);
  if (!u_mpu.change_req) fail("MPU change took effect while the slave holds the bursts");

  // The block reset drops the bursts, and the slave is reset with it
  #1;
  tbi.rst = 1'b1;
  set_stuck(1'b0);
  repeat (3) @(posedge tbi.clk);
  #1;
  tbi.rst   = 1'b0;

  // Register access in the first cycle out of reset
  rb.req    = 1'b1;
  rb.we     = 1'b0;
  rb.addr   = 16'h8000 | 16'(chan_reg(0, REG_STATUS) & 32'h0FFF);
  rb.priv   = 1'b1;
  rb.host   = 1'b1;
  rb.commit = 1'b1;
  @(negedge tbi.clk);
  if (!rb.ready || rb.err || rb.rdata != 32'h0) begin
    fail($sformatf("status after reset: ready %b err %b data %h", rb.ready, rb.err, rb.rdata));
  end
  if (tbi.pending) fail("pending high in the first cycle after reset");
  @(posedge tbi.clk);
  #1;
  rb.req = 1'b0;
  while (u_mpu.change_req) @(posedge tbi.clk);

  // The first transfers after the reset
  for (int c = 0; c < 4; c++) begin
    done_count[c] = 0;
    err_count[c]  = 0;
  end
  foreach (sys_mem.words[k]) sys_model.write({k, 3'b000}, sys_mem.words[k]);
  fill_tcm(32'h7000, 32);
  chain.push_back(make_desc(TO_TCM, 32'hC300_0000, 32'h6000, 32'd256));
  chain.push_back(make_desc(TO_SYS, 32'h7000, 32'hC400_0000, 32'd256));
  load_chain(32'h200, chain);
  apply_chain(chain);
  start(2, 32'h200);
  expect_done(2);
  check_tcm(32'h6000, 32);
  check_sys_all();
  bus_idle_check();
endtask

// --------------------------------------------------------------------------
// Bursts the slave has accepted and not performed
// --------------------------------------------------------------------------
// The slave takes every address (and the write data) and answers nothing. In
// build N it holds the first transfer of a burst. The bursts stay pending and
// an MPU change waits for them. Until the change is asked for, another
// channel goes on with its accesses; while the change waits, drain is high and
// no channel starts a new one.
task automatic held_case(bit dir);
  desc_c chain[$];
  int lookups;
  int taken;
  bit [31:0] status;
  set_memory(2, 6, 100);
  if (BUILD_M) axi.mute = 1'b1;
  else ahb.stuck = 1'b1;
  fill_tcm(32'h1000, 64);
  fill_tcm(32'h6000, 32);
  foreach (sys_mem.words[k]) sys_model.write({k, 3'b000}, sys_mem.words[k]);
  if (dir == TO_TCM) begin
    chain.push_back(make_desc(TO_TCM, 32'hC020_0000, 32'h1000, 32'h200));
  end else begin
    chain.push_back(make_desc(TO_SYS, 32'h1000, 32'hC020_0000, 32'h200));
  end
  load_chain(32'h100, chain);
  apply_chain(chain);
  start(0, 32'h100);
  repeat (300) @(posedge tbi.clk);
  if (BUILD_M) begin
    taken = dir == TO_TCM ? axi.reads_out : axi.writes_out;
    $display("held %s: the slave holds %0d bursts", dir == TO_TCM ? "reads" : "writes", taken);
    if (taken != 8) fail($sformatf("the slave took %0d of the 8 bursts", taken));
  end
  if (!tbi.pending) fail("pending low while the slave holds accepted bursts");

  // Another channel reads its descriptor and fills a staging block, though
  // pending has been high for hundreds of cycles
  chain.delete();
  chain.push_back(make_desc(TO_SYS, 32'h6000, 32'hC030_0000, 32'h100));
  load_chain(32'h140, chain);
  apply_chain(chain);
  lookups = u_mpu.lookups;
  start(2, 32'h140);
  repeat (300) @(posedge tbi.clk);
  $display("held %s: channel 2 made %0d MPU lookups with no MPU change waiting",
           dir == TO_TCM ? "reads" : "writes", u_mpu.lookups - lookups);
  if (u_mpu.lookups - lookups < 12) begin
    fail($sformatf("channel 2 made %0d MPU lookups, not its descriptor and a staging block",
                   u_mpu.lookups - lookups));
  end

  // While the MPU change waits, nothing new is looked up
  mpu_pending_change();
  repeat (3) @(posedge tbi.clk);
  lookups = u_mpu.lookups;
  repeat (500) @(posedge tbi.clk);
  if (!tbi.pending) fail("pending fell while the slave holds accepted bursts");
  if (!u_mpu.change_req) fail("MPU change took effect while the slave holds accepted bursts");
  if (u_mpu.lookups != lookups) begin
    fail($sformatf("%0d MPU lookups while an MPU change waits", u_mpu.lookups - lookups));
  end
  reg_read(2, REG_STATUS, status);
  if (status[2:0] != 3'b001) fail($sformatf("channel 2 status %h while the change waits", status));

  // Once the slave answers, the change takes effect and both channels finish
  if (BUILD_M) axi.mute = 1'b0;
  else ahb.stuck = 1'b0;
  while (u_mpu.change_req) @(posedge tbi.clk);
  expect_done(0);
  expect_done(2);
  check_tcm(32'h1000, 64);
  check_sys_all();
  bus_idle_check();
endtask

task automatic test_held();
  held_case(TO_TCM);
  held_case(TO_SYS);
endtask

// --------------------------------------------------------------------------
// RANGE on a later row: the rows before it are moved
// --------------------------------------------------------------------------
task automatic range_case(int chan, desc_c d, int good_rows, bit [31:0] err_addr);
  desc_c chain[$];
  desc_c moved;
  chain.push_back(d);
  load_chain(32'h100 + 32'(chan) * 32'h40, chain);
  moved = new d;
  moved.rows = 16'(good_rows);
  reference_copy(moved, tcm_model, sys_model);
  start(chan, 32'h100 + 32'(chan) * 32'h40);
  expect_error(chan, CAUSE_RANGE, err_addr);
endtask

task automatic test_range_rows();
  desc_c d;
  set_memory(20, 40, 70);
  fill_tcm(32'h1000, 8);
  // Row 1 passes 0xFFFF_FFFF
  d = make_desc(TO_SYS, 32'h1000, 32'hFFFF_FFE8, 32'd16, 2, 32'd16, 32'd16);
  range_case(0, d, 1, 32'hFFFF_FFF8);
  check_sys(32'hFFFF_FFE8, 2);
  // Row 1 starts in the block window
  d = make_desc(TO_SYS, 32'h1000, 32'h0010_0000, 32'd16, 2, 32'd16, 32'hFFFF_FFF0);
  range_case(1, d, 1, 32'h000F_FFF0);
  check_sys(32'h0010_0000, 2);
  // Row 2 of a read wraps to 0
  d = make_desc(TO_TCM, 32'hFFFF_FFE0, 32'h3000, 32'd16, 3, 32'd16, 32'd16);
  range_case(2, d, 2, 32'h0000_0000);
  check_tcm(32'h3000, 4);
  // A bad DTCM row after good ones, in both directions
  d = make_desc(TO_TCM, 32'hC000_0000, TCM_SIZE - 32'h100, 32'h40, 4, 32'h40, 32'h80);
  range_case(3, d, 2, TCM_SIZE);
  check_tcm(TCM_SIZE - 32'h100, 8);
  check_tcm(TCM_SIZE - 32'h80, 8);
  d = make_desc(TO_SYS, TCM_SIZE - 32'h100, 32'hC040_0000, 32'h40, 4, 32'h80, 32'h40);
  range_case(0, d, 2, TCM_SIZE);
  check_sys_all();
  bus_idle_check();
endtask

// --------------------------------------------------------------------------
// New weights while every channel is busy
// --------------------------------------------------------------------------
task automatic test_share_change();
  int weights[4] = '{1, 9, 4, 14};
  int changed[4] = '{5, 14, 13, 1};
  bit dirs[4] = '{TO_SYS, TO_TCM, TO_SYS, TO_TCM};

  ls_load = 1'b1;
  set_memory(2, 6, 90);
  share_start(weights, dirs, 32'h100, 1000);
  repeat (3000) @(posedge tbi.clk);
  for (int c = 0; c < 4; c++) reg_write(c, REG_WEIGHT, 32'(changed[c]));
  share_count = 1'b1;
  repeat (SHARE_CYCLES) @(posedge tbi.clk);
  share_count = 1'b0;
  for (int c = 0; c < 4; c++) begin
    bit [31:0] status;
    reg_read(c, REG_STATUS, status);
    if (!status[0]) fail($sformatf("channel %0d ran out of work in the window", c));
  end
  share_stop();
  ls_load = 1'b0;
  share_check("change", changed);
endtask

// --------------------------------------------------------------------------
// Streaming from a slow slave
// --------------------------------------------------------------------------
// Four channels at weight 1 each run one descriptor, whose NEXT points to
// itself, from system memory into the DTCM. The slave sends the first beat
// of a burst a fixed number of cycles after it takes the address, and the
// other beats back to back. Nothing else uses the DTCM.
//
// Build M: eight pool blocks allow eight reads in flight, and a burst holds
// its block for the latency, its 8 beats, its drain of 8 words into the DTCM
// and the cycles of its check and issue, for which 32 cycles are allowed.
// At least 64 words then move in every latency + 32 cycles, and a read is in
// flight in every cycle.
//
// Build N: one burst of 16 transfers is on the bus at a time, and the next
// one is loaded while it runs, so a burst is on the bus in every cycle but a
// few between bursts, for which 8 cycles a burst are allowed. At least 8 words
// then move in every latency + 24 cycles.
task automatic stream_phase(int latency);
  desc_c d;
  bit [31:0] ptr;
  longint words_start;
  longint words;
  longint floor;
  longint busy_sum;
  int busy_min;
  int busy;

  if (BUILD_M) begin
    set_memory(latency, latency, 100);
    axi.gap_percent = 0;
  end else begin
    ahb.wait_max   = 0;
    ahb.first_wait = latency;
  end
  for (int c = 0; c < 4; c++) begin
    ptr = 32'h100 + 32'(c) * 32'h40;
    d = make_desc(TO_TCM, 32'h0020_0000 + 32'(c) * 32'h10_0000, 32'h1000 + 32'(c) * 32'h1000,
                  32'd256, 64, 32'd256, 32'h0);
    d.last = 1'b0;
    d.irq  = 1'b0;
    d.next = ptr;
    put_desc(ptr, d);
    reg_write(c, REG_WEIGHT, 32'd1);
  end
  for (int c = 0; c < 4; c++) start(c, 32'h100 + 32'(c) * 32'h40);
  repeat (2000) @(posedge tbi.clk);

  words_start = BUILD_M ? longint'(axi.beats_read) : longint'(ahb.transfers / 2);
  busy_sum = 0;
  busy_min = 8;
  repeat (SHARE_CYCLES) begin
    @(posedge tbi.clk);
    busy = BUILD_M ? axi.reads_out : int'(ahb.data_active || tbi.htrans[1]);
    busy_sum += longint'(busy);
    if (busy < busy_min) busy_min = busy;
  end
  words = (BUILD_M ? longint'(axi.beats_read) : longint'(ahb.transfers / 2)) - words_start;
  floor = BUILD_M ? longint'(SHARE_CYCLES) * 64 / longint'(latency + 32) :
      longint'(SHARE_CYCLES) * 8 / longint'(latency + 24);

  share_stop();
  if (BUILD_M) begin
    axi.gap_percent = 20;
  end else begin
    ahb.wait_max   = 2;
    ahb.first_wait = 0;
  end

  $display("stream latency %0d: %0d words in %0d cycles (at least %0d)", latency, words,
           SHARE_CYCLES, floor);
  if (BUILD_M) begin
    $display("stream latency %0d: reads in flight at least %0d, %0.2f on average", latency,
             busy_min, real'(busy_sum) / real'(SHARE_CYCLES));
  end else begin
    $display("stream latency %0d: a burst on the bus in %0.3f of the cycles", latency,
             real'(busy_sum) / real'(SHARE_CYCLES));
  end
  if (words < floor) begin
    fail($sformatf("latency %0d: %0d words moved, expected at least %0d", latency, words, floor));
  end
  if (BUILD_M && busy_min == 0) begin
    fail($sformatf("latency %0d: a cycle with no read in flight", latency));
  end
endtask

task automatic test_stream_latency();
  stream_phase(100);
  stream_phase(110);
  stream_phase(150);
  stream_phase(200);
  bus_idle_check();
endtask

// --------------------------------------------------------------------------
// Dispatch
// --------------------------------------------------------------------------
task automatic run_test(string name);
  case (name)
    "chain":         test_chain();
    "random":        test_random(3);
    "abort":         test_abort();
    "bus_err":       test_bus_err();
    "malformed":     test_malformed();
    "mpu":           test_mpu();
    "share":         test_share(1'b1, 1'b1);
    "share_one_way": test_share(1'b1, 1'b0);
    "share_mixed":   test_share(1'b0, 1'b1);
    "outstanding":   test_outstanding();
    "reset":         test_reset();
    "drain":         test_drain();
    "bus_err_cancel": test_bus_err_cancel();
    "stuck_abort":   test_stuck_abort();
    "stuck_reset":   test_stuck_reset();
    "held":          test_held();
    "range_rows":    test_range_rows();
    "share_change":  test_share_change();
    "share_skewed":  test_share_skewed();
    "stream_latency": test_stream_latency();
    default:         fail($sformatf("unknown test %s", name));
  endcase
endtask
