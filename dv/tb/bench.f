// top: tb_cas_top
+incdir+dv/model
+incdir+dv/tb
dv/tb/bench.vlt
-f rtl/cas_m.f
-f rtl/chk/cas_chk_m.f
dv/common/cas_ecc_ref_pkg.sv
dv/model/cas_isa_pkg.sv
dv/tb/cas_tb_ctl_if.sv
dv/tb/cas_tb_axi_if.sv
dv/tb/cas_tb_dma_if.sv
dv/tb/cas_tb_pkg.sv
dv/tb/cas_tb_arbmon.sv
dv/tb/cas_tb_dut.sv
dv/tb/tb_cas_top.sv
