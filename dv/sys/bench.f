// top: tb_sys
rtl/common/cas_pkg.sv
rtl/sys/cas_sys_pkg.sv
rtl/common/cas_regbus_if.sv
rtl/common/cas_dtcm_if.sv
rtl/common/cas_mpu_if.sv
rtl/common/cas_itcm_host_if.sv
rtl/sys/cas_sys_fifo.sv
rtl/sys/cas_axi_slave.sv
rtl/sys/cas_host_access.sv
rtl/sys/cas_regbus_arb.sv
rtl/sys/cas_sys_regs.sv
rtl/sys/cas_dbg_regs.sv
rtl/sys/cas_sys.sv
rtl/chk/cas_chk_reset_gate.sv
rtl/chk/cas_sys_chk.sv
rtl/chk/cas_sys_bind.sv
dv/sys/sys_axi_if.sv
dv/sys/sys_tb_pkg.sv
dv/sys/sys_dtcm_model.sv
dv/sys/sys_itcm_model.sv
dv/sys/sys_mpu_model.sv
dv/sys/sys_rb_slave_model.sv
dv/sys/sys_core_master.sv
dv/sys/tb_sys.sv
