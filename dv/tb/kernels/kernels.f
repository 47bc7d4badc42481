+incdir+dv/model
+incdir+dv/tb
+incdir+dv/tb/kernels
dv/tb/bench.vlt
dv/tb/kernels/kernels.vlt
dv/common/cas_ecc_ref_pkg.sv
dv/model/cas_isa_pkg.sv
dv/tb/cas_tb_ctl_if.sv
dv/tb/cas_tb_axi_if.sv
dv/tb/cas_tb_dma_if.sv
dv/tb/cas_tb_pkg.sv
dv/tb/cas_tb_arbmon.sv
dv/tb/cas_tb_dut.sv
dv/tb/kernels/cas_kernel_pkg.sv
dv/tb/kernels/cas_viterbi_pkg.sv
dv/tb/kernels/cas_fft_pkg.sv
dv/tb/kernels/cas_turbo_decode_pkg.sv
dv/tb/kernels/tb_kernels.sv
