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
