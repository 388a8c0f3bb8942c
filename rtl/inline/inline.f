rtl/inline/vb_inline_pkg.sv
rtl/inline/vb_inline_land.sv
rtl/inline/vb_inline_out.sv
rtl/inline/vb_inline.sv
