[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS @TREE@/rtl/common/vb_pkg.sv @TREE@/rtl/common/vb_ram_1r1w.sv @TREE@/rtl/ghash/vb_ghash_pkg.sv @TREE@/rtl/ghash/vb_ghash_clmul.sv @TREE@/rtl/ghash/vb_ghash_mul.sv @TREE@/rtl/ghash/vb_ghash_square.sv @TREE@/rtl/ghash/vb_ghash.sv @RENAMED@ @TREE@/dv/mutants/fv_ghash_miter.sv --top fv_ghash_miter
prep -top fv_ghash_miter
memory_map
opt -fast
