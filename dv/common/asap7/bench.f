// top: tb_cas_common
+define+CAS_ASAP7_MACROS
dv/common/macros/fakeram7_2048x39.sv
dv/common/macros/fakeram7_256x256.sv
dv/common/macros/fakeram7_64x256.sv
dv/common/macros/fakeregfile_64x64.sv
rtl/common/cas_ram_sp.sv
rtl/common/cas_ram_1r1w.sv
rtl/common/cas_sync.sv
rtl/chk/cas_common_chk.sv
rtl/chk/cas_common_bind.sv
dv/common/cas_ram_sp_tester.sv
dv/common/cas_ram_1r1w_tester.sv
dv/common/cas_sync_tester.sv
dv/common/tb_cas_common.sv
