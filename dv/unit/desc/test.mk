# descriptor engine smoke test: memory, key store, scheduler and write engine models
DESC_TB := dv/unit/desc/tb_vb_desc.sv
$(eval $(call vb_test,desc_smoke,rtl/common/common.f rtl/desc/desc.f,$(DESC_TB),tb_vb_desc,,1 2 3 4 5 6))
$(eval $(call vb_test,desc_smoke_256,rtl/common/common.f rtl/desc/desc.f,$(DESC_TB),tb_vb_desc,-GNUM_JOBS=256 -GNUM_QUEUES=64,1 2))

# destination mapper: parking, passing, dropped jobs, failed reads, random traffic and rate
DST_TB := dv/unit/desc/tb_vb_desc_dst.sv
$(eval $(call vb_test,desc_dst,rtl/common/common.f rtl/desc/desc.f,$(DST_TB),tb_vb_desc_dst,,1 2 3 4))

# fetch claims against stale request flags: class order, tails written back, lowered caps
FETCH_TB := dv/unit/desc/tb_vb_desc_fetch.sv
$(eval $(call vb_test,desc_fetch,rtl/common/common.f rtl/desc/desc.f,$(FETCH_TB),tb_vb_desc_fetch,,1 2))

# completion writer: express jobs beside 63 queues with completions waiting (a
# lone job, one after a recent completion, one ahead of a normal job, one behind
# normal done jobs), the express class ended by errors, drops and aborts, and
# drop flags that change after a run's limits were set
CMPL_TB := dv/unit/desc/tb_vb_desc_cmpl.sv
$(eval $(call vb_test,desc_cmpl_express,rtl/common/common.f rtl/desc/desc.f,$(CMPL_TB),tb_vb_desc_cmpl,,1 2,+case=express))
$(eval $(call vb_run,desc_cmpl_drop,desc_cmpl_express,1,+case=drop))
$(foreach s,1 2,$(eval $(call vb_run,desc_cmpl_recent,desc_cmpl_express,$(s),+case=recent)))
$(foreach s,1 2,$(eval $(call vb_run,desc_cmpl_pair,desc_cmpl_express,$(s),+case=pair)))
$(foreach s,1 2,$(eval $(call vb_run,desc_cmpl_behind,desc_cmpl_express,$(s),+case=behind)))
$(foreach s,1 2,$(eval $(call vb_run,desc_cmpl_clear,desc_cmpl_express,$(s),+case=clear)))
