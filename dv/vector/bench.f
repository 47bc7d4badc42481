// top: tb_vector
rtl/common/cas_pkg.sv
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
rtl/chk/cas_chk_reset_gate.sv
rtl/chk/cas_vector_chk.sv
dv/vector/cas_vector_tb_bind.sv
dv/vector/cas_vector_ref_pkg.sv
dv/vector/cas_vector_stim_pkg.sv
dv/vector/tb_vector.sv
