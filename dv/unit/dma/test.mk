# Run from the repository root: make -f dv/unit/dma/test.mk test-dma BUILD_DIR=<folder>

BUILD_DIR ?= $(or $(BUILD),build)
DMA_BUILD := $(BUILD_DIR)/dma
DMA_RTL_FILES := rtl/common/common.f rtl/dma/dma.f
DMA_TB_FILES := dv/unit/dma/tb.f
DMA_SOURCES := $(shell cat $(DMA_RTL_FILES) $(DMA_TB_FILES)) $(DMA_RTL_FILES) $(DMA_TB_FILES)
DMA_SIM_FLAGS := --binary --timing --assert -j 2 --timescale 1ns/1ps -O2 -Wno-fatal \
	-Wno-lint -Wno-style dv/unit/dma/lint.vlt
DMA_TIMEOUT := 600

# test:seed for the default build with two pipes
DMA_TESTS_2 := smoke:1 read:1 read:2 write:1 write:2 ctrl:1 ctrl:2 mixed:1 mixed:2 mixed:3 \
	reset:1 reset:2 bw_read:1 bw_write:1 bw_write_short:1 park:1 park:2 slowb:1 slowt:1 slowseg:1 \
	reserve3:1 reserve2:1
# test:seed for the build with one pipe
DMA_TESTS_1 := smoke:1 read:3 write:3 mixed:4 reset:3 park:3
# directed bench of the take alone
DMA_TAKE_TB := dv/unit/dma/vb_dma_take_tb.sv
DMA_TAKE_FLAGS := $(DMA_SIM_FLAGS) -f rtl/common/common.f -f rtl/dma/dma.f $(DMA_TAKE_TB) \
	--top-module vb_dma_take_tb -o vb_dma_take_tb

# Included by the top-level Makefile, which owns test-dma and test: each run
# is one test there with a result file, and a build failure is recorded as one.
ifdef RESULTS
DMA_RUNS := $(foreach e,$(DMA_TESTS_2),p2_$(subst :,_s,$(e))) \
	$(foreach e,$(DMA_TESTS_1),p1_$(subst :,_s,$(e)))
$(foreach e,$(DMA_TESTS_2),$(eval DMA_ARGS_p2_$(subst :,_s,$(e)) := 2 $(subst :, ,$(e))))
$(foreach e,$(DMA_TESTS_1),$(eval DMA_ARGS_p1_$(subst :,_s,$(e)) := 1 $(subst :, ,$(e))))
TESTS += $(addprefix dma_,$(DMA_RUNS))
GROUP_TESTS_$(TEST_GROUP) += $(addprefix dma_,$(DMA_RUNS))
$(foreach r,$(DMA_RUNS),$(eval $(RESULTS)/dma_$(r).result: \
	$(DMA_BUILD)/pipes$(word 1,$(DMA_ARGS_$(r)))/build.rc))
TESTS += dma_take_express
GROUP_TESTS_$(TEST_GROUP) += dma_take_express
$(RESULTS)/dma_take_express.result: $(DMA_BUILD)/take/build.rc

$(DMA_BUILD)/take/build.rc: FORCE
	@mkdir -p $(@D)
	@if verilator $(DMA_TAKE_FLAGS) $(if $(COVERAGE),$(COVERAGE_FLAGS)) -Mdir $(@D) \
	    > $(@D)/build.log 2>&1; then \
	  echo 0 > $@; echo "built   dma_take"; \
	else \
	  echo 1 > $@; tail -n 30 $(@D)/build.log; echo "BUILD FAILED dma_take, see $(@D)/build.log"; \
	fi

$(RESULTS)/dma_take_express.result: FORCE
	@mkdir -p $(@D); \
	log=$(RESULTS)/dma_take_express.log; \
	if [ "$$(cat $(DMA_BUILD)/take/build.rc)" != 0 ]; then \
	  status="FAIL build"; \
	else \
	  rc=0; timeout -k 10 $(DMA_TIMEOUT) $(DMA_BUILD)/take/vb_dma_take_tb \
	    $(if $(COVERAGE),+verilator+coverage+file+$(RESULTS)/dma_take_express.dat) \
	    > $$log 2>&1 || rc=$$?; \
	  if [ $$rc = 124 ] || [ $$rc = 137 ]; then status="FAIL timeout"; \
	  elif [ $$rc != 0 ]; then status="FAIL exit $$rc"; \
	  elif grep -qE '^ERROR|%Error|Assertion failed' $$log; then status="FAIL error"; \
	  elif ! grep -q '^PASS' $$log; then status="FAIL no pass line"; \
	  else status=PASS; fi; \
	fi; \
	echo "$$status" > $@; \
	printf '%-7s %s\n' "$${status%% *}" "dma_take_express"

# The build's times go beside those of the other builds, where the summary of
# make test reads them.
$(DMA_BUILD)/pipes%/build.rc: FORCE
	@mkdir -p $(@D) $(SIM)/dma_pipes$*; rm -f $(SIM)/dma_pipes$*/build.time
	@if $(call TIMED,$(SIM)/dma_pipes$*/build.time,dma_pipes$*) \
	    verilator $(DMA_SIM_FLAGS) $(if $(COVERAGE),$(COVERAGE_FLAGS)) -GNUM_PIPES=$* \
	    $(addprefix -MAKEFLAGS ,$(call cxx_opt,dma_pipes$*)) \
	    -f rtl/common/common.f -f rtl/dma/dma.f \
	    -f dv/unit/dma/tb.f --top-module vb_dma_tb -Mdir $(@D) -o vb_dma_tb \
	    > $(@D)/build.log 2>&1; then \
	  echo 0 > $@; echo "built   dma_p$*"; \
	else \
	  echo 1 > $@; tail -n 30 $(@D)/build.log; echo "BUILD FAILED dma_p$*, see $(@D)/build.log"; \
	fi

# A run passes only with its PASS line and no error or failed assertion.
$(RESULTS)/dma_p%.result: FORCE
	@mkdir -p $(@D); \
	log=$(RESULTS)/dma_p$*.log; \
	binary=$(DMA_BUILD)/pipes$(word 1,$(DMA_ARGS_p$*))/vb_dma_tb; \
	if [ "$$(cat $(DMA_BUILD)/pipes$(word 1,$(DMA_ARGS_p$*))/build.rc)" != 0 ]; then \
	  status="FAIL build"; \
	else \
	  rc=0; rm -f $(RESULTS)/dma_p$*.time; \
	  timeout -k 10 $(DMA_TIMEOUT) $(call TIMED,$(RESULTS)/dma_p$*.time,dma_pipes$(word 1,$(DMA_ARGS_p$*))) \
	    $$binary +test=$(word 2,$(DMA_ARGS_p$*)) \
	    +seed=$(word 3,$(DMA_ARGS_p$*)) $(if $(COVERAGE),+verilator+coverage+file+$(RESULTS)/dma_p$*.dat) \
	    > $$log 2>&1 || rc=$$?; \
	  if [ $$rc = 124 ] || [ $$rc = 137 ]; then status="FAIL timeout"; \
	  elif grep -q "watchdog:" $$log; then status="FAIL watchdog"; \
	  elif [ $$rc != 0 ]; then status="FAIL exit $$rc"; \
	  elif grep -qE '^ERROR|%Error|Assertion failed' $$log; then status="FAIL error"; \
	  elif ! grep -q '^PASS' $$log; then status="FAIL no pass line"; \
	  else status=PASS; fi; \
	fi; \
	echo "$$status" > $@; \
	printf '%-7s %s\n' "$${status%% *}" "dma_p$*"

.PHONY: lint-dma elab-dma
else
.PHONY: test-dma lint-dma elab-dma

$(DMA_BUILD)/pipes2/vb_dma_tb: $(DMA_SOURCES)
	@mkdir -p $(DMA_BUILD)/pipes2
	verilator $(DMA_SIM_FLAGS) -GNUM_PIPES=2 -f rtl/common/common.f -f rtl/dma/dma.f \
		-f dv/unit/dma/tb.f --top-module vb_dma_tb -Mdir $(DMA_BUILD)/pipes2 -o vb_dma_tb \
		> $(DMA_BUILD)/pipes2/build.log 2>&1 || (tail -40 $(DMA_BUILD)/pipes2/build.log; false)

$(DMA_BUILD)/pipes1/vb_dma_tb: $(DMA_SOURCES)
	@mkdir -p $(DMA_BUILD)/pipes1
	verilator $(DMA_SIM_FLAGS) -GNUM_PIPES=1 -f rtl/common/common.f -f rtl/dma/dma.f \
		-f dv/unit/dma/tb.f --top-module vb_dma_tb -Mdir $(DMA_BUILD)/pipes1 -o vb_dma_tb \
		> $(DMA_BUILD)/pipes1/build.log 2>&1 || (tail -40 $(DMA_BUILD)/pipes1/build.log; false)

$(DMA_BUILD)/take/vb_dma_take_tb: $(DMA_SOURCES) $(DMA_TAKE_TB)
	@mkdir -p $(DMA_BUILD)/take
	verilator $(DMA_TAKE_FLAGS) -Mdir $(DMA_BUILD)/take \
		> $(DMA_BUILD)/take/build.log 2>&1 || (tail -40 $(DMA_BUILD)/take/build.log; false)

# A run passes only with its PASS line and no error or failed assertion.
test-dma: $(DMA_BUILD)/pipes2/vb_dma_tb $(DMA_BUILD)/pipes1/vb_dma_tb $(DMA_BUILD)/take/vb_dma_take_tb
	@pass=0; fail=0; failed=""; \
	log=$(DMA_BUILD)/take/take_express.log; \
	timeout $(DMA_TIMEOUT) $(DMA_BUILD)/take/vb_dma_take_tb > $$log 2>&1; \
	if grep -q '^PASS' $$log && ! grep -qE '^ERROR|%Error|Assertion failed' $$log; then \
	  pass=$$((pass + 1)); grep -E '^PASS' $$log; \
	else \
	  fail=$$((fail + 1)); failed="$$failed take/take_express"; \
	  echo "FAIL take_express, see $$log"; \
	fi; \
	for pipes in 2 1; do \
	  if [ $$pipes = 2 ]; then list="$(DMA_TESTS_2)"; else list="$(DMA_TESTS_1)"; fi; \
	  for entry in $$list; do \
	    test=$${entry%%:*}; seed=$${entry##*:}; \
	    log=$(DMA_BUILD)/pipes$$pipes/$$test.$$seed.log; \
	    timeout $(DMA_TIMEOUT) $(DMA_BUILD)/pipes$$pipes/vb_dma_tb +test=$$test +seed=$$seed \
	      > $$log 2>&1; \
	    if grep -q '^PASS' $$log && ! grep -qE '^ERROR|%Error|Assertion failed' $$log; then \
	      pass=$$((pass + 1)); \
	      grep -E '^PASS|bandwidth|data rate' $$log; \
	    else \
	      fail=$$((fail + 1)); failed="$$failed pipes$$pipes/$$test.$$seed"; \
	      echo "FAIL pipes=$$pipes test=$$test seed=$$seed, see $$log"; \
	    fi; \
	  done; \
	done; \
	echo "dma unit tests: $$pass passed, $$fail failed$$failed"; \
	test $$fail -eq 0

endif

lint-dma:
	verilator --lint-only -Wall dv/unit/dma/lint.vlt -f rtl/common/common.f -f rtl/dma/dma.f \
		--top-module vb_dma
	slang -q -f rtl/common/common.f -f rtl/dma/dma.f --top vb_dma
	verilator --lint-only -Wall --timing --timescale 1ns/1ps dv/unit/dma/lint.vlt \
		-f rtl/common/common.f -f rtl/dma/dma.f -f dv/unit/dma/tb.f --top-module vb_dma_tb
	slang -q -f rtl/common/common.f -f rtl/dma/dma.f -f dv/unit/dma/tb.f --top vb_dma_tb
	slang -q -f rtl/common/common.f -f rtl/dma/dma.f $(DMA_TAKE_TB) --top vb_dma_take_tb
	@for f in $$(cat rtl/dma/dma.f dv/unit/dma/tb.f) $(DMA_TAKE_TB); do \
	  verible-verilog-format --verify $$f > /dev/null 2>&1 || { echo "$$f is not formatted"; exit 1; }; \
	done

# latches, loops, undriven and multiply driven nets, with the macro models
DMA_MACROS := $(wildcard syn/asap7/*.sv)

elab-dma:
	@mkdir -p $(DMA_BUILD)
	yosys -q -l $(DMA_BUILD)/elab.log -p "read_slang -DSYNTHESIS -f rtl/common/common.f \
		-f rtl/dma/dma.f $(DMA_MACROS) --top vb_dma; hierarchy -top vb_dma; proc; \
		opt_clean; check -assert; select -assert-none t:\$$dlatch* t:\$$adlatch* t:\$$sr*"
