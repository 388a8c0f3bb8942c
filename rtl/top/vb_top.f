-f rtl/common/common.f
-f rtl/sm4/sm4.f
-f rtl/keycache/keycache.f
-f rtl/keystore/keystore.f
-f rtl/csr/csr.f
-f rtl/err/err.f
-f rtl/desc/desc.f
-f rtl/sched/sched.f
-f rtl/ghash/ghash.f
-f rtl/mode/mode.f
-f rtl/dma/dma.f
-f rtl/inline/inline.f
rtl/top/vb_top.sv
