// top: tb_model_selftest
+incdir+dv/model
dv/tb/bench.vlt
rtl/common/cas_pkg.sv
dv/common/cas_ecc_ref_pkg.sv
dv/model/cas_isa_pkg.sv
dv/model/tb_model_selftest.sv
