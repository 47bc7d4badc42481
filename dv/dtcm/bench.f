// top: tb_dtcm
rtl/common/cas_pkg.sv
rtl/common/cas_dtcm_if.sv
rtl/common/cas_ram_sp.sv
rtl/dtcm/cas_dtcm_bank.sv
rtl/dtcm/cas_dtcm_arb.sv
rtl/dtcm/cas_dtcm.sv
rtl/chk/cas_chk_reset_gate.sv
rtl/chk/cas_dtcm_chk.sv
rtl/chk/cas_dtcm_bind.sv
dv/dtcm/cas_dtcm_tb_ctl_if.sv
dv/dtcm/cas_dtcm_tb_pkg.sv
dv/dtcm/tb_dtcm.sv
