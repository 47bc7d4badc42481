// top: tb_irq
rtl/common/cas_pkg.sv
rtl/common/cas_mpu_if.sv
rtl/common/cas_regbus_if.sv
rtl/mpu/cas_mpu_lookup.sv
rtl/mpu/cas_irq.sv
rtl/mpu/cas_mpu.sv
rtl/chk/cas_chk_reset_gate.sv
rtl/chk/cas_mpu_chk.sv
rtl/chk/cas_mpu_bind.sv
rtl/chk/cas_irq_chk.sv
rtl/chk/cas_irq_bind.sv
dv/irq/tb_irq.sv
