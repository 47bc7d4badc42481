rtl/common/cas_pkg.sv
rtl/common/cas_dtcm_if.sv
rtl/common/cas_itcm_host_if.sv
rtl/common/cas_mpu_if.sv
rtl/common/cas_regbus_if.sv
rtl/common/cas_sysbus_if.sv
rtl/common/cas_refill_if.sv
rtl/common/cas_ram_sp.sv
rtl/common/cas_ram_1r1w.sv
rtl/common/cas_sync.sv
rtl/lsu/cas_lsu_pkg.sv
rtl/fetch/cas_fetch_pkg.sv
rtl/fetch/cas_loop.sv
rtl/fetch/cas_itcm.sv
rtl/fetch/cas_fetch_line.sv
rtl/fetch/cas_fetch_queue.sv
rtl/fetch/cas_align.sv
rtl/fetch/cas_lbuf.sv
rtl/fetch/cas_icache_refill.sv
rtl/fetch/cas_icache.sv
rtl/fetch/cas_fetch.sv
rtl/decode/cas_decode_pkg.sv
rtl/decode/cas_steer.sv
rtl/decode/cas_dec_s.sv
rtl/decode/cas_dec_ls.sv
rtl/decode/cas_dec_v.sv
rtl/decode/cas_scoreboard.sv
rtl/decode/cas_bypass.sv
rtl/decode/cas_commit.sv
rtl/decode/cas_regfile.sv
rtl/decode/cas_operands.sv
rtl/decode/cas_pipe.sv
rtl/decode/cas_decode.sv
rtl/scalar/cas_scalar.sv
rtl/vector/cas_vector_pkg.sv
rtl/vector/cas_valu.sv
rtl/vector/cas_vmac.sv
rtl/vector/cas_vperm.sv
rtl/vector/cas_vpack.sv
rtl/vector/cas_turbo_acs.sv
rtl/vector/cas_turbo_ext.sv
rtl/vector/cas_vacs.sv
rtl/vector/cas_vfft.sv
rtl/vector/cas_v0.sv
rtl/vector/cas_v1.sv
rtl/lsu/cas_lsu_agu.sv
rtl/lsu/cas_lsu_req.sv
rtl/lsu/cas_lsu_align.sv
rtl/lsu/cas_qpp.sv
rtl/lsu/cas_lsu.sv
rtl/mpu/cas_mpu_lookup.sv
rtl/mpu/cas_irq.sv
rtl/mpu/cas_mpu.sv
rtl/dtcm/cas_dtcm_arb.sv
rtl/dtcm/cas_ecc_enc.sv
rtl/dtcm/cas_ecc_dec.sv
rtl/dtcm/cas_dtcm_bank.sv
rtl/dtcm/cas_dtcm_ecc.sv
rtl/dtcm/cas_dtcm.sv
rtl/dma/cas_dma_pkg.sv
rtl/dma/cas_dma_fair.sv
rtl/dma/cas_dma_regs.sv
rtl/dma/cas_dma_chan.sv
rtl/dma/cas_dma_tcm.sv
rtl/dma/cas_dma_rd.sv
rtl/dma/cas_dma_wr.sv
rtl/dma/cas_dma.sv
rtl/dma/cas_dma_axi.sv
rtl/sys/cas_sys_pkg.sv
rtl/sys/cas_sys_fifo.sv
rtl/sys/cas_axi_slave.sv
rtl/sys/cas_regbus_arb.sv
rtl/sys/cas_host_access.sv
rtl/sys/cas_sys_regs.sv
rtl/sys/cas_dbg_regs.sv
rtl/sys/cas_sys.sv
rtl/top/cas_core.sv
rtl/top/cas_sysbus_merge.sv
rtl/top/cas_dsp.sv
rtl/top/cas_top_m.sv
