# inline port against a stand-in of the scheduler, key store and pipe 0
INLINE_FILES := rtl/common/common.f rtl/inline/inline.f
INLINE_TB := dv/unit/inline/tb_vb_inline.sv

$(eval $(call vb_test,inline,$(INLINE_FILES),$(INLINE_TB),tb_vb_inline,,1 2 3))
$(foreach s,1 2,$(eval $(call vb_run,inline_treset,inline,$(s),+treset)))
