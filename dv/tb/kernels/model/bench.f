// top: tb_kernel_model
+incdir+dv/model
+incdir+dv/tb/kernels
dv/tb/bench.vlt
rtl/common/cas_pkg.sv
dv/common/cas_ecc_ref_pkg.sv
dv/model/cas_isa_pkg.sv
dv/tb/kernels/cas_kernel_pkg.sv
dv/tb/kernels/cas_viterbi_pkg.sv
dv/tb/kernels/cas_fft_pkg.sv
dv/tb/kernels/cas_turbo_decode_pkg.sv
dv/tb/kernels/tb_kernel_model.sv
