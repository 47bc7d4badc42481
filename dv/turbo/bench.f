// top: tb_turbo
rtl/common/cas_pkg.sv
rtl/vector/cas_vector_pkg.sv
rtl/vector/cas_turbo_acs.sv
rtl/vector/cas_turbo_ext.sv
dv/vector/cas_vector_ref_pkg.sv
dv/turbo/tb_turbo.sv
