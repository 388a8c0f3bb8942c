rtl/desc/vb_desc_pkg.sv
rtl/desc/vb_desc_store.sv
rtl/desc/vb_desc_jobs.sv
rtl/desc/vb_desc_admit.sv
rtl/desc/vb_desc_pick.sv
rtl/desc/vb_desc_fetch.sv
rtl/desc/vb_desc_ctrl_rd.sv
rtl/desc/vb_desc_offer.sv
rtl/desc/vb_desc_cut.sv
rtl/desc/vb_desc_dst_read.sv
rtl/desc/vb_desc_dst_seg.sv
rtl/desc/vb_desc_dst.sv
rtl/desc/vb_desc_cmpl.sv
rtl/desc/vb_desc.sv
