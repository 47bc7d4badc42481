// top: tb_icache
rtl/common/cas_pkg.sv
rtl/common/cas_refill_if.sv
rtl/common/cas_ram_sp.sv
rtl/fetch/cas_fetch_pkg.sv
rtl/fetch/cas_icache_refill.sv
rtl/fetch/cas_icache.sv
rtl/chk/cas_chk_reset_gate.sv
rtl/chk/cas_icache_chk.sv
rtl/chk/cas_icache_bind.sv
dv/icache/tb_icache.sv
