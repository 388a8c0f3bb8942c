[options]
mode bmc
depth 23

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DORDER_OUTPUT_ONLY -DVB_PROOF_ROUNDS=4 --blackboxed-module fakeregfile_64x64 --blackboxed-module fakeregfile_128x64 --blackboxed-module fakeregfile_32x46 fakeregfile_64x64.sv fakeregfile_128x64.sv fakeregfile_32x46.sv vb_pkg.sv vb_rr_arb.sv vb_ram_1r1w.sv vb_ghash_pkg.sv vb_ghash_clmul.sv vb_ghash_mul.sv vb_ghash_square.sv vb_ghash.sv vb_sm4_pkg.sv vb_sm4_sbox.sv vb_sm4_iter.sv vb_mode_pkg.sv vb_mode_ctx.sv vb_mode_tweak.sv vb_mode_chunks.sv vb_mode_dispatch_pick.sv vb_mode_dispatch_issue.sv vb_mode_dispatch_slots.sv vb_mode_dispatch_wheel.sv vb_mode_dispatch.sv vb_mode_pre.sv vb_mode_post.sv vb_mode_gcm.sv vb_mode.sv fv_order_jobs.sv --top fv_order_jobs
prep -top fv_order_jobs
delete t:fakeregfile_*
memory_map
opt -fast
cutpoint w:u_mode.u_gcm.tag w:u_mode.u_gcm.tag_fail w:u_mode.u_tweak.engine_block
splitcells
opt_clean

[files]
syn/asap7/fakeregfile_64x64.sv
syn/asap7/fakeregfile_128x64.sv
syn/asap7/fakeregfile_32x46.sv
rtl/common/vb_pkg.sv
rtl/common/vb_rr_arb.sv
rtl/common/vb_ram_1r1w.sv
rtl/ghash/vb_ghash_pkg.sv
rtl/ghash/vb_ghash_clmul.sv
rtl/ghash/vb_ghash_mul.sv
rtl/ghash/vb_ghash_square.sv
rtl/ghash/vb_ghash.sv
rtl/sm4/vb_sm4_pkg.sv
rtl/sm4/vb_sm4_sbox.sv
rtl/sm4/vb_sm4_iter.sv
rtl/mode/vb_mode_pkg.sv
rtl/mode/vb_mode_ctx.sv
rtl/mode/vb_mode_tweak.sv
rtl/mode/vb_mode_chunks.sv
rtl/mode/vb_mode_dispatch_pick.sv
rtl/mode/vb_mode_dispatch_issue.sv
rtl/mode/vb_mode_dispatch_slots.sv
rtl/mode/vb_mode_dispatch_wheel.sv
rtl/mode/vb_mode_dispatch.sv
rtl/mode/vb_mode_pre.sv
rtl/mode/vb_mode_post.sv
rtl/mode/vb_mode_gcm.sv
rtl/mode/vb_mode.sv
dv/formal/order/fv_order_jobs.sv
