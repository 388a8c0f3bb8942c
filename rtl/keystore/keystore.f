rtl/keystore/vb_keystore_pkg.sv
rtl/keystore/vb_keystore_sram.sv
rtl/keystore/vb_keystore_regs.sv
rtl/keystore/vb_keystore.sv
