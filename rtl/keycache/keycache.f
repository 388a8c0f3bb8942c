rtl/keycache/vb_keycache_lru.sv
rtl/keycache/vb_keycache_store.sv
rtl/keycache/vb_keycache_fill.sv
rtl/keycache/vb_keycache_tenant.sv
rtl/keycache/vb_keycache.sv
