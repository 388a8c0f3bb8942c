[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -DSYNTHESIS vb_pkg.sv vb_axil_pkg.sv vb_ram_1rw.sv vb_rr_arb.sv vb_up_cycles.sv vb_axil_slave.sv vb_keystore_pkg.sv vb_keystore_sram.sv vb_keystore_regs.sv vb_keystore.sv vb_keystore_formal.sv --top vb_keystore_formal
prep -top vb_keystore_formal

[files]
rtl/common/vb_pkg.sv
rtl/common/vb_axil_pkg.sv
rtl/common/vb_ram_1rw.sv
rtl/common/vb_rr_arb.sv
rtl/common/vb_up_cycles.sv
rtl/common/vb_axil_slave.sv
rtl/keystore/vb_keystore_pkg.sv
rtl/keystore/vb_keystore_sram.sv
rtl/keystore/vb_keystore_regs.sv
rtl/keystore/vb_keystore.sv
dv/formal/keystore/vb_keystore_formal.sv
