[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL --blackboxed-module ICGx1_ASAP7_75t_R --blackboxed-module fakeregfile_64x64 ICGx1_ASAP7_75t_R.sv fakeregfile_64x64.sv vb_pkg.sv vb_rr_arb.sv vb_clkgate.sv vb_ram_1r1w.sv vb_sm4_pkg.sv vb_sm4_sbox.sv vb_sm4_round.sv vb_sm4_pipe.sv vb_sm4_iter.sv vb_keycache_lru.sv vb_keycache_store.sv vb_keycache_fill.sv vb_keycache_tenant.sv vb_keycache.sv fv_ownership.sv --top fv_ownership -G CACHE_ENTRIES=8 -G HANDLES=4 -G KEY_SLOT_W=3
prep -top fv_ownership
memory_map
opt -fast

[files]
syn/asap7/ICGx1_ASAP7_75t_R.sv
syn/asap7/fakeregfile_64x64.sv
rtl/common/vb_pkg.sv
rtl/common/vb_rr_arb.sv
rtl/common/vb_clkgate.sv
rtl/common/vb_ram_1r1w.sv
rtl/sm4/vb_sm4_pkg.sv
rtl/sm4/vb_sm4_sbox.sv
rtl/sm4/vb_sm4_round.sv
rtl/sm4/vb_sm4_pipe.sv
rtl/sm4/vb_sm4_iter.sv
rtl/keycache/vb_keycache_lru.sv
rtl/keycache/vb_keycache_store.sv
rtl/keycache/vb_keycache_fill.sv
rtl/keycache/vb_keycache_tenant.sv
rtl/keycache/vb_keycache.sv
dv/formal/ownership/fv_ownership.sv
