rtl/common/vb_pkg.sv
rtl/common/vb_ram_init_pkg.sv
rtl/common/vb_ram_1rw.sv
rtl/common/vb_ram_1r1w.sv
rtl/common/vb_fifo.sv
rtl/common/vb_skid.sv
rtl/common/vb_clkgate.sv
rtl/common/vb_rr_arb.sv
rtl/common/vb_up_cycles.sv
rtl/common/vb_axil_pkg.sv
rtl/common/vb_axil_slave.sv
