// top: tb_dma
-GBUILD_M=0
+incdir+dv/dma
rtl/common/cas_pkg.sv
rtl/common/cas_dtcm_if.sv
rtl/common/cas_mpu_if.sv
rtl/common/cas_regbus_if.sv
rtl/common/cas_sysbus_if.sv
rtl/common/cas_ram_sp.sv
rtl/common/cas_ram_1r1w.sv
rtl/dtcm/cas_ecc_enc.sv
rtl/dtcm/cas_ecc_dec.sv
rtl/dtcm/cas_dtcm_bank.sv
rtl/dtcm/cas_dtcm_ecc.sv
rtl/dtcm/cas_dtcm_arb.sv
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
rtl/dma/cas_dma_ahb.sv
rtl/chk/cas_chk_reset_gate.sv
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
rtl/chk/cas_dma_ahb_chk.sv
rtl/chk/n/cas_dma_ahb_bind.sv
dv/dma/dma_tb_if.sv
dv/dma/dma_tb_pkg.sv
dv/dma/dma_mpu_model.sv
dv/dma/tb_dma.sv
