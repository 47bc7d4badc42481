// top: tb_dtcm
rtl/common/cas_pkg.sv
rtl/common/cas_dtcm_if.sv
rtl/common/cas_regbus_if.sv
rtl/common/cas_ram_sp.sv
rtl/dtcm/cas_ecc_enc.sv
rtl/dtcm/cas_ecc_dec.sv
rtl/dtcm/cas_dtcm_bank.sv
rtl/dtcm/cas_dtcm_ecc.sv
rtl/dtcm/cas_dtcm_arb.sv
rtl/dtcm/cas_dtcm.sv
rtl/chk/cas_chk_reset_gate.sv
rtl/chk/cas_dtcm_chk.sv
rtl/chk/cas_dtcm_bind.sv
rtl/chk/cas_dtcm_bank_chk.sv
rtl/chk/cas_dtcm_ecc_chk.sv
rtl/chk/cas_dtcm_ecc_bind.sv
dv/common/cas_ecc_ref_pkg.sv
dv/dtcm/cas_dtcm_tb_ctl_if.sv
dv/dtcm/cas_dtcm_tb_pkg.sv
dv/dtcm/tb_dtcm.sv
