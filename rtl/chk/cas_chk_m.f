// ============================================================================
// cas_chk_m.f : bound checkers of build M
// ============================================================================
rtl/chk/cas_chk_reset_gate.sv
rtl/chk/cas_common_chk.sv
rtl/chk/cas_common_bind.sv
rtl/chk/cas_fetch_chk.sv
rtl/chk/cas_fetch_bind.sv
rtl/chk/cas_icache_chk.sv
rtl/chk/cas_icache_bind.sv
rtl/chk/cas_decode_chk.sv
rtl/chk/cas_decode_bind.sv
rtl/chk/cas_vector_chk.sv
rtl/chk/cas_vector_bind.sv
rtl/chk/cas_lsu_chk.sv
rtl/chk/cas_lsu_bind.sv
rtl/chk/cas_mpu_chk.sv
rtl/chk/cas_mpu_bind.sv
rtl/chk/cas_irq_chk.sv
rtl/chk/cas_irq_bind.sv
rtl/chk/cas_dtcm_chk.sv
rtl/chk/cas_dtcm_bind.sv
rtl/chk/cas_dtcm_bank_chk.sv
rtl/chk/cas_dtcm_ecc_chk.sv
rtl/chk/cas_dtcm_ecc_bind.sv
rtl/chk/cas_dma_chk.sv
rtl/chk/cas_dma_bind.sv
rtl/chk/cas_dma_wr_chk.sv
rtl/chk/cas_dma_wr_bind.sv
rtl/chk/cas_dma_fair_chk.sv
rtl/chk/cas_dma_fair_bind.sv
rtl/chk/cas_sys_chk.sv
rtl/chk/cas_sys_bind.sv
rtl/chk/cas_sysbus_merge_chk.sv
rtl/chk/cas_sysbus_merge_bind.sv
