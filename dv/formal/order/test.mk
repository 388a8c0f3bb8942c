# order harness around the mode unit under random stimulus, with the proof's checks as
# concurrent assertions
ORDER_FILELISTS := rtl/common/common.f rtl/ghash/ghash.f rtl/sm4/sm4.f rtl/mode/mode.f
ORDER_SOURCES := dv/formal/order/fv_order.sv dv/formal/order/tb_fv_order.sv

# the proof's size, then more landing and output slots with longer chunks
$(eval $(call vb_test,order_q4,$(ORDER_FILELISTS),$(ORDER_SOURCES),tb_fv_order,,1 2 3))
$(eval $(call vb_test,order_q4_wide,$(ORDER_FILELISTS),$(ORDER_SOURCES),tb_fv_order,-GLAND_USED_W=4 -GOUT_USED_W=3 -GLEN_W=9 -GCACHE_ENTRIES=4,1 2))

# the bounded proof's harness with every mode, at the full pipe latency
ORDER_JOBS_SOURCES := dv/formal/order/fv_order_jobs.sv dv/formal/order/tb_fv_order_jobs.sv
$(eval $(call vb_test,order_jobs,$(ORDER_FILELISTS),$(ORDER_JOBS_SOURCES),tb_fv_order_jobs,,1 2))
