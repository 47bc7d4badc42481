// top: tb_viterbi_model
+incdir+dv/model
dv/tb/bench.vlt
rtl/common/cas_pkg.sv
dv/model/cas_isa_pkg.sv
dv/tb/kernels/cas_viterbi_pkg.sv
dv/tb/kernels/tb_viterbi_model.sv
