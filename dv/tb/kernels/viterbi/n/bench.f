// top: tb_viterbi_kernel
+define+CAS_TB_BUILD_N
+incdir+dv/model
+incdir+dv/tb
+incdir+dv/tb/kernels
dv/tb/bench.vlt
dv/tb/kernels/kernels.vlt
-f rtl/cas_n.f
-f rtl/chk/cas_chk_n.f
dv/model/cas_isa_pkg.sv
dv/tb/cas_tb_ctl_if.sv
dv/tb/cas_tb_axi_if.sv
dv/tb/cas_tb_dma_if.sv
dv/tb/cas_tb_pkg.sv
dv/tb/cas_tb_arbmon.sv
dv/tb/cas_tb_dut.sv
dv/tb/kernels/cas_viterbi_pkg.sv
dv/tb/kernels/tb_viterbi_kernel.sv
