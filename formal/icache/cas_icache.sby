# ============================================================================
# cas_icache.sby : cache line contents against refills and invalidations
# ============================================================================
# bmc checks the line contents against the refills, and cover must reach
# every cover point of cas_icache_cover.sv and cas_icache_refill_cover.sv
# within a depth two less than that of bmc, so that bmc checks each covered
# lookup in the cycle in which F2 takes the line. lru checks the victim choice
# of cas_icache_lru.sv without the line data, and lru_cover must reach a
# replacement of each way, that of way 1 after a hit in way 0, within the
# depth of lru.
[tasks]
bmc
cover
lru
lru_cover

[options]
bmc: mode bmc
bmc: depth 20
lru: mode bmc
lru: depth 27
lru_cover: mode cover
lru_cover: depth 27
cover: mode cover
cover: depth 18

[engines]
smtbmc bitwuzla

[script]
lru: read_slang -D FORMAL -D CAS_LRU_ONLY cas_pkg.sv cas_refill_if.sv cas_ram_sp.sv cas_fetch_pkg.sv cas_icache_refill.sv cas_icache.sv cas_icache_track.sv cas_icache_prop.sv cas_icache_cover.sv cas_icache_refill_cover.sv cas_icache_lru.sv cas_icache_cover_bind.sv cas_icache_lru_bind.sv --top cas_icache_prop
lru_cover: read_slang -D FORMAL -D CAS_LRU_ONLY cas_pkg.sv cas_refill_if.sv cas_ram_sp.sv cas_fetch_pkg.sv cas_icache_refill.sv cas_icache.sv cas_icache_track.sv cas_icache_prop.sv cas_icache_cover.sv cas_icache_refill_cover.sv cas_icache_lru.sv cas_icache_cover_bind.sv cas_icache_lru_bind.sv --top cas_icache_prop
bmc: read_slang -D FORMAL cas_pkg.sv cas_refill_if.sv cas_ram_sp.sv cas_fetch_pkg.sv cas_icache_refill.sv cas_icache.sv cas_icache_track.sv cas_icache_prop.sv cas_icache_cover.sv cas_icache_refill_cover.sv cas_icache_cover_bind.sv --top cas_icache_prop
cover: read_slang -D FORMAL cas_pkg.sv cas_refill_if.sv cas_ram_sp.sv cas_fetch_pkg.sv cas_icache_refill.sv cas_icache.sv cas_icache_track.sv cas_icache_prop.sv cas_icache_cover.sv cas_icache_refill_cover.sv cas_icache_cover_bind.sv --top cas_icache_prop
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
cas_icache_cover.sv
cas_icache_refill_cover.sv
cas_icache_lru.sv
cas_icache_cover_bind.sv
cas_icache_lru_bind.sv
