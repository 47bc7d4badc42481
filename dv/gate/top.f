// ============================================================================
// top.f : top-level testbench around a synthesized netlist
// ============================================================================
+define+CAS_TB_GATE
+define+CAS_TB_RAM_FILL
+incdir+dv/common/macros
+incdir+dv/model
+incdir+dv/tb
rtl/common/cas_pkg.sv
dv/common/macros/fakeram7_2048x39.sv
dv/common/macros/fakeram7_256x256.sv
dv/common/macros/fakeram7_64x256.sv
dv/common/macros/fakeregfile_64x64.sv
dv/common/cas_ecc_ref_pkg.sv
dv/model/cas_isa_pkg.sv
dv/tb/cas_tb_ctl_if.sv
dv/tb/cas_tb_axi_if.sv
dv/tb/cas_tb_dma_if.sv
dv/tb/cas_tb_pkg.sv
dv/tb/cas_tb_dut.sv
dv/tb/tb_cas_top.sv
