// ============================================================================
// cas_icache_lru_bind.sv : binds the replacement check into the cache
// ============================================================================
bind cas_icache cas_icache_lru #(.SETS(SETS)) u_lru (.*);
