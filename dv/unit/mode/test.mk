# mode unit: one build, run once per profile of the vector generator
MODE_PROFILES := mixed short single ctr_wrap errors reset keys caps capped_tail cbc_load_32 \
  cbc_load_48 gcm gcm_short gcm_mixed gcm_load xts xts_steal xts_units xts_mixed xts_load_16 \
  key_refused express_mixed
MODE_GENERATOR := dv/unit/mode/gen_vectors.py
MODE_VECTORS := $(SIM)/mode/vectors
MODE_FILELISTS := rtl/common/common.f rtl/ghash/ghash.f rtl/sm4/sm4.f rtl/mode/mode.f

$(eval $(call vb_test,mode,$(MODE_FILELISTS),dv/unit/mode/tb_vb_mode.sv,tb_vb_mode,,))

# The runs are declared the way vb_test declares one per seed, so that the
# profiles share the build instead of compiling it once each.
define mode_run
TESTS += mode_$(1)_s1
GROUP_TESTS_$(TEST_GROUP) += mode_$(1)_s1
TEST_BUILD_mode_$(1)_s1 := mode
TEST_SEED_mode_$(1)_s1 := 1
TEST_ARGS_mode_$(1)_s1 := +vectors=$(MODE_VECTORS)/$(1).txt

$(RESULTS)/mode_$(1)_s1.result: $(MODE_VECTORS)/$(1).txt

$(MODE_VECTORS)/$(1).txt: $(MODE_GENERATOR) $(wildcard dv/model/vbmodel/*.py)
	@mkdir -p $$(@D)
	@PYTHONPATH=dv/model $(PYTHON) $(MODE_GENERATOR) --profile $(1) --out $$@
endef

$(foreach p,$(MODE_PROFILES),$(eval $(call mode_run,$(p))))

# unit tweak engines against the model, two testbench seeds on one vector file
MODE_TWEAK_GENERATOR := dv/unit/mode/gen_tweak_vectors.py

$(eval $(call vb_test,mode_tweak,$(MODE_FILELISTS),dv/unit/mode/tb_vb_mode_tweak.sv,tb_vb_mode_tweak,,1 2,+vectors=$(MODE_VECTORS)/tweak.txt))

$(RESULTS)/mode_tweak_s1.result $(RESULTS)/mode_tweak_s2.result: $(MODE_VECTORS)/tweak.txt

$(MODE_VECTORS)/tweak.txt: $(MODE_TWEAK_GENERATOR) $(wildcard dv/model/vbmodel/*.py)
	@mkdir -p $(@D)
	@PYTHONPATH=dv/model $(PYTHON) $(MODE_TWEAK_GENERATOR) --out $@

# express chunks beside normal ones: the output slot reserve and the issue class
$(eval $(call vb_test,mode_express,$(MODE_FILELISTS),dv/unit/mode/tb_vb_mode_express.sv,tb_vb_mode_express,,,))
$(eval $(call vb_run,mode_express_claim,mode_express,1,+case=claim))
$(eval $(call vb_run,mode_express_share,mode_express,1,+case=share))
