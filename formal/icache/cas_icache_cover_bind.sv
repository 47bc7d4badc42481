// ============================================================================
// cas_icache_cover_bind.sv : the proof's cover points in the cache
// ============================================================================
bind cas_icache cas_icache_cover #(.SETS(SETS)) u_cover (.*);
bind cas_icache_refill cas_icache_refill_cover u_cover (.*);
