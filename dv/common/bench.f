// top: tb_cas_common
rtl/common/cas_ram_sp.sv
rtl/common/cas_ram_1r1w.sv
rtl/common/cas_sync.sv
rtl/chk/cas_common_chk.sv
rtl/chk/cas_common_bind.sv
dv/common/cas_ram_sp_tester.sv
dv/common/cas_ram_1r1w_tester.sv
dv/common/cas_sync_tester.sv
dv/common/tb_cas_common.sv
