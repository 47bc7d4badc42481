// ============================================================================
// cas_irq_bind.sv : binds the interrupt checker
// ============================================================================
bind cas_mpu cas_irq_chk u_cas_irq_chk (
    .clk         (clk),
    .rst_in      (rst || core_rst),
    .ie          (ie_q),
    .stopped     (stopped_q),
    .entry       (entry),
    .pop         (pop),
    .reg_write   (irq_write),
    .pending     (u_irq.pending),
    .enable      (u_irq.enable_q),
    .prio        (u_irq.prio_q),
    .active      (u_irq.active_q),
    .level       (u_irq.level_q),
    .irq_valid   (trap_sts.irq_valid),
    .irq_source  (trap_sts.irq_source),
    .entry_source(trap_req.irq_source)
);
