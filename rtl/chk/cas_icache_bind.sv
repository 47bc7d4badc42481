// ============================================================================
// cas_icache_bind.sv : binds the instruction cache checker
// ============================================================================
bind cas_icache cas_icache_chk #(
    .SETS (SETS),
    .TAG_W(TAG_W)
) u_cas_icache_chk (
    .clk         (clk),
    .rst_in      (rst),
    .core_rst    (core_rst),
    .tag_q       (tag_q),
    .valid_q     (valid_q),
    .start       (start),
    .cacheable   (cacheable),
    .look_allow  (look_allow),
    .mpu_drain   (mpu_drain),
    .install     (install),
    .drop        (drop),
    .slot_dropped(slot_dropped),
    .slot_error  (slot_error),
    .inv_all_q   (inv_all_q),
    .inv_line_q  (inv_line_q),
    .inv_target_q(inv_target_q),
    .slot_line   (slot_line),
    .ar_valid    (bus.ar_valid),
    .ar_ready    (bus.ar_ready),
    .ar_addr     (bus.ar_addr),
    .r_valid     (bus.r_valid),
    .r_last      (bus.r_last),
    .order_count (u_refill.order_count_q),
    .beat_slot   (u_refill.beat_slot),
    .slot_busy   (slot_busy),
    .slot_full   (slot_full),
    .need        (need),
    .tag_hit     (tag_hit),
    .in_slot     (in_slot),
    .forward     (forward),
    .demand      (demand),
    .pf_start    (pf_start),
    .hold        (hold),
    .f1_flush    (f1_flush)
);
