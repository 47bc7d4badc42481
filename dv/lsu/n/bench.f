// top: tb_lsu
-GBUILD_M=0
rtl/common/cas_pkg.sv
rtl/common/cas_dtcm_if.sv
rtl/common/cas_mpu_if.sv
rtl/common/cas_regbus_if.sv
rtl/lsu/cas_lsu_pkg.sv
rtl/lsu/cas_lsu_agu.sv
rtl/lsu/cas_lsu_req.sv
rtl/lsu/cas_lsu_align.sv
rtl/lsu/cas_qpp.sv
rtl/lsu/cas_lsu.sv
rtl/mpu/cas_mpu_lookup.sv
rtl/mpu/cas_irq.sv
rtl/mpu/cas_mpu.sv
rtl/chk/cas_chk_reset_gate.sv
rtl/chk/cas_lsu_chk.sv
rtl/chk/cas_lsu_bind.sv
rtl/chk/cas_mpu_chk.sv
rtl/chk/cas_mpu_bind.sv
dv/lsu/cas_lsu_tb_pkg.sv
dv/lsu/tb_lsu.sv
