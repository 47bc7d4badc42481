# ============================================================================
# cas_icache.sby : cache line contents against refills and invalidations
# ============================================================================
[tasks]
bmc

[options]
bmc: mode bmc
bmc: depth 14

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL cas_pkg.sv cas_refill_if.sv cas_ram_sp.sv cas_fetch_pkg.sv cas_icache_refill.sv cas_icache.sv cas_icache_track.sv cas_icache_prop.sv --top cas_icache_prop
prep -top cas_icache_prop
memory_map

[files]
../../rtl/common/cas_pkg.sv
../../rtl/common/cas_refill_if.sv
../../rtl/common/cas_ram_sp.sv
../../rtl/fetch/cas_fetch_pkg.sv
../../rtl/fetch/cas_icache_refill.sv
../../rtl/fetch/cas_icache.sv
cas_icache_track.sv
cas_icache_prop.sv
