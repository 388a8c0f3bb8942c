[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS @TREE@/rtl/common/vb_pkg.sv @TREE@/rtl/common/vb_axil_pkg.sv @TREE@/rtl/common/vb_ram_1rw.sv @TREE@/rtl/common/vb_rr_arb.sv @TREE@/rtl/common/vb_up_cycles.sv @TREE@/rtl/common/vb_axil_slave.sv @TREE@/rtl/keystore/vb_keystore_pkg.sv @TREE@/rtl/keystore/vb_keystore_sram.sv @TREE@/rtl/keystore/vb_keystore_regs.sv @TREE@/rtl/keystore/vb_keystore.sv @RENAMED@ @TREE@/dv/mutants/fv_keystore_miter.sv --top fv_keystore_miter
prep -top fv_keystore_miter
memory_map
opt -fast
