// top: tb_fetch
rtl/common/cas_pkg.sv
rtl/common/cas_regbus_if.sv
rtl/common/cas_mpu_if.sv
rtl/common/cas_itcm_host_if.sv
rtl/common/cas_refill_if.sv
rtl/common/cas_ram_sp.sv
rtl/fetch/cas_fetch_pkg.sv
rtl/fetch/cas_loop.sv
rtl/fetch/cas_itcm.sv
rtl/fetch/cas_fetch_line.sv
rtl/fetch/cas_fetch_queue.sv
rtl/fetch/cas_align.sv
rtl/fetch/cas_lbuf.sv
rtl/fetch/cas_icache_refill.sv
rtl/fetch/cas_icache.sv
rtl/fetch/cas_fetch.sv
rtl/chk/cas_chk_reset_gate.sv
rtl/chk/cas_fetch_chk.sv
rtl/chk/cas_fetch_bind.sv
rtl/chk/cas_icache_chk.sv
rtl/chk/cas_icache_bind.sv
dv/fetch/cas_fetch_tb_pkg.sv
dv/fetch/tb_fetch.sv
