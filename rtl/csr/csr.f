rtl/csr/vb_csr_pkg.sv
rtl/csr/vb_csr_gated_reg.sv
rtl/csr/vb_csr_log.sv
rtl/csr/vb_csr_queue.sv
rtl/csr/vb_csr_tenant.sv
rtl/csr/vb_csr.sv
