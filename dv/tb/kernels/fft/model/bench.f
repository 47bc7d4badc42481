// top: tb_fft_model
+incdir+dv/model
dv/tb/bench.vlt
rtl/common/cas_pkg.sv
dv/model/cas_isa_pkg.sv
dv/tb/kernels/cas_fft_pkg.sv
dv/tb/kernels/tb_fft_model.sv
