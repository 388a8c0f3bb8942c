# scheduler: one build per configuration, each scenario a run of it
SCHED_FILES := rtl/common/common.f rtl/sched/sched.f
SCHED_TB := dv/unit/sched/tb_vb_sched.sv

$(eval $(call vb_test,sched_q64,$(SCHED_FILES),$(SCHED_TB),tb_vb_sched,,))
$(eval $(call vb_test,sched_q8p1,$(SCHED_FILES),$(SCHED_TB),tb_vb_sched,-GNUM_QUEUES=8 -GNUM_PIPES=1,))
$(eval $(call vb_test,sched_q4p1,$(SCHED_FILES),$(SCHED_TB),tb_vb_sched,-GNUM_QUEUES=4 -GNUM_PIPES=1,))

# The runs are declared the way vb_test declares one per seed, so that the
# scenarios share the build of their configuration.
define sched_run
TESTS += $(1)_$(2)_s$(3)
GROUP_TESTS_$(TEST_GROUP) += $(1)_$(2)_s$(3)
TEST_BUILD_$(1)_$(2)_s$(3) := $(1)
TEST_SEED_$(1)_$(2)_s$(3) := $(3)
TEST_ARGS_$(1)_$(2)_s$(3) := +scenario=$(2)
endef

# scenario:seed per configuration
SCHED_RUNS_sched_q64 := legal:1 legal:2 legal:3 caps:1 caps:2 pins:1 pins:2 bind:1 bind:2 \
	service:1 service:2 small_cap:1 small_cap:2 zero:1 fair:1 fair:2 fair4:1 fair8:1 fair_gap:1 \
	fair8_gap:1 late:1 isolate:1 hold:1 hold_abort:1 reset:1 reset:2 express_w32:1 express_debt:1 \
	express_light:1
SCHED_RUNS_sched_q8p1 := legal:1 caps:1 pins:1 service:1 small_cap:1 hold:1 hold_abort:1 reset:1
SCHED_RUNS_sched_q4p1 := legal:1 legal:2 caps:1 pins:1 bind:1 service:1 small_cap:1 reset:1

$(foreach b,sched_q64 sched_q8p1 sched_q4p1,$(foreach r,$(SCHED_RUNS_$(b)),\
  $(eval $(call sched_run,$(b),$(word 1,$(subst :, ,$(r))),$(word 2,$(subst :, ,$(r)))))))
