dv/sva/vb_mode_order_sva.sv
dv/sva/vb_sched_service_sva.sv
dv/sva/vb_keystore_ref_sva.sv
dv/sva/vb_sva_bind.sv
