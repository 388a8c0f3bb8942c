SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help
MAKEFLAGS += --no-print-directory

JOBS ?= $(shell nproc)
BUILD ?= build
PYTHON ?= python3
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
STA ?= sta
SBY ?= sby

# shipped builds of vb_top
TOP_FILELIST := rtl/top/vb_top.f
CONFIGS := default min small
CONFIG_default := NUM_QUEUES=64 NUM_KEY_SLOTS=1024 NUM_PIPES=2
CONFIG_min := NUM_QUEUES=4 NUM_KEY_SLOTS=16 NUM_PIPES=1
CONFIG_small := NUM_QUEUES=8 NUM_KEY_SLOTS=64 NUM_PIPES=1

# units, their top modules and the units they build on
UNITS := common csr desc sched keystore keycache sm4 mode ghash dma inline err
UNIT_TOPS_common := vb_ram_1rw vb_ram_1r1w vb_fifo vb_skid vb_clkgate vb_rr_arb vb_up_cycles vb_axil_slave
UNIT_TOPS_sm4 := vb_sm4_pipe vb_sm4_iter
UNIT_DEPS_keycache := common sm4
UNIT_DEPS_mode := common ghash sm4
unit_tops = $(or $(UNIT_TOPS_$(1)),vb_$(1))
unit_filelists = $(strip $(if $(filter common,$(1)),,$(foreach d,$(or $(UNIT_DEPS_$(1)),common),rtl/$(d)/$(d).f)) rtl/$(1)/$(1).f)
PRESENT_UNITS := $(foreach u,$(UNITS),$(if $(wildcard rtl/$(u)/$(u).f),$(u)))

WAIVERS := lint/waivers.vlt
WAIVERS_SYN := lint/waivers_syn.vlt
SLANG_WARNINGS := -Wunassigned-variable -Wundriven-port
ASAP7_MODELS := $(sort $(wildcard syn/asap7/*.sv))
ASAP7_CELLS := $(basename $(notdir $(ASAP7_MODELS)))

comma := ,

FORCE:
.PHONY: FORCE help all lint elab test sweep list-tests list-sweep coverage coverage-report formal synth pnr pnr-report gls gls-inline gls-sim gls-reset gls-random gls-proof mutants mutants-prove clean

help:
	@echo "make lint | elab | test [JOBS=n] | test-<unit> | sweep | coverage | coverage-report | formal"
	@echo "make synth UNIT=<module> [FILELIST=<.f files>] [PARAMS='NAME=VALUE ...']"
	@echo "make pnr [UNIT=<module>] [PNR_STAGE=<flow target>]   make pnr-report   make gls | gls-sim | gls-reset | gls-random | gls-proof"
	@echo "make clean"
	@echo "make mutants [IDS='M001 ...'], rows drawn with scripts/mutants.py draw"
	@echo "make mutants-prove [IDS='M001 ...'], the equivalence proofs in dv/mutants"

all: lint elab test

clean:
	rm -rf $(BUILD)

# lint and elab jobs: name, file lists, top, parameter overrides
define static_job
CHECK_JOBS += $(1)
JOB_FILELISTS_$(1) := $(2)
JOB_TOP_$(1) := $(3)
JOB_PARAMS_$(1) := $(4)
endef

ifneq ($(wildcard $(TOP_FILELIST)),)
$(foreach c,$(CONFIGS),$(eval $(call static_job,top_$(c),$(TOP_FILELIST),vb_top,$(CONFIG_$(c)))))
TOP_NOTE :=
else
TOP_NOTE := $(TOP_FILELIST) does not exist yet, so the vb_top configurations were skipped
endif
$(foreach u,$(filter-out top,$(PRESENT_UNITS)),$(foreach t,$(call unit_tops,$(u)),\
  $(eval $(call static_job,$(u)_$(t),$(call unit_filelists,$(u)),$(t),))))

# common modules at shapes their defaults do not reach
COMMON_SHAPES := vb_ram_1rw:rows:DEPTH=1024,WIDTH=256 vb_ram_1r1w:rows:DEPTH=256,WIDTH=150 \
  vb_fifo:odd:DEPTH=5 vb_rr_arb:one:N=1 vb_rr_arb:wide:N=65 vb_up_cycles:deep:LOOK_BACK=5
$(foreach j,$(COMMON_SHAPES),$(eval $(call static_job,common_$(word 1,$(subst :, ,$(j)))_$(word 2,$(subst :, ,$(j))),\
  rtl/common/common.f,$(word 1,$(subst :, ,$(j))),$(subst $(comma), ,$(word 3,$(subst :, ,$(j)))))))

job_sources = $(addprefix -f ,$(JOB_FILELISTS_$(1)))
job_view = $(if $(filter syn,$(1)),-DSYNTHESIS $(ASAP7_MODELS))

# runs a command into a log, prints the log and fails on error
define logged
mkdir -p $(dir $(1)); \
if ( $(2) ) > $(1) 2>&1 $(if $(3),&& ! grep -q "$(3)" $(1)); then echo "ok      $(notdir $(basename $(1)))"; \
else cat $(1); echo "FAILED  $(notdir $(basename $(1)))"; exit 1; fi
endef

lint:
	@$(if $(TOP_NOTE),echo "lint: $(TOP_NOTE)";)
	@$(MAKE) -j$(JOBS) -k lint-jobs

lint-jobs: $(foreach j,$(CHECK_JOBS),$(foreach v,sim syn,lint.verilator.$(v).$(j) lint.slang.$(v).$(j)))

lint.verilator.%: FORCE
	@$(call logged,$(BUILD)/lint/$*.verilator.log,$(VERILATOR) --lint-only -Wall $(WAIVERS) \
	  $(if $(filter syn,$(word 1,$(subst ., ,$*))),$(WAIVERS_SYN)) \
	  $(call job_view,$(word 1,$(subst ., ,$*))) $(call job_sources,$(word 2,$(subst ., ,$*))) \
	  --top-module $(JOB_TOP_$(word 2,$(subst ., ,$*))) $(addprefix -G,$(JOB_PARAMS_$(word 2,$(subst ., ,$*)))))

lint.slang.%: FORCE
	@$(call logged,$(BUILD)/lint/$*.slang.log,$(SLANG) --quiet $(SLANG_WARNINGS) \
	  $(call job_view,$(word 1,$(subst ., ,$*))) $(call job_sources,$(word 2,$(subst ., ,$*))) \
	  --top $(JOB_TOP_$(word 2,$(subst ., ,$*))) $(addprefix -G ,$(JOB_PARAMS_$(word 2,$(subst ., ,$*)))),warning:)

# read_slang always defines SYNTHESIS, so elab sees the macro view with the
# macros and the clock gate cell kept as black boxes. read_slang ties a net
# that nothing drives to X, where check cannot see it, so the flat netlist is
# searched for wires tied to a constant with X bits as well.
UNDRIVEN_PATTERN := ^  connect \\\S+( \[[0-9:]+\])? .*\d+\x27[01z]*x
ELAB_BLACKBOXES := $(addprefix --blackboxed-module ,$(ASAP7_CELLS))
elab_script = read_slang $(ELAB_BLACKBOXES) $(ASAP7_MODELS) $(call job_sources,$(1)) \
  --top $(JOB_TOP_$(1)) $(addprefix -G ,$(JOB_PARAMS_$(1))); \
  hierarchy -top $(JOB_TOP_$(1)) -check; \
  proc; \
  select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr t:$$_DLATCH_* t:$$_DLATCHSR_*; \
  flatten; \
  opt_clean; \
  check -assert; \
  select -assert-none a:init t:$$meminit t:$$meminit_v2; \
  write_rtlil $(BUILD)/elab/$(1).il

elab:
	@$(if $(TOP_NOTE),echo "elab: $(TOP_NOTE)";)
	@$(MAKE) -j$(JOBS) -k elab-jobs

elab-jobs: $(addprefix elab.,$(CHECK_JOBS))

elab.%: FORCE
	@$(call logged,$(BUILD)/elab/$*.log,$(YOSYS) -p '$(call elab_script,$*)' && \
	  if grep -P '$(UNDRIVEN_PATTERN)' $(BUILD)/elab/$*.il; then echo "undriven nets above"; false; fi)

# Tests. Each dv/unit/<unit>/test.mk and dv/tb/test.mk declares its tests with
#   $(eval $(call vb_test,NAME,FILELISTS,SOURCES,TOP,FLAGS,SEEDS[,PLUSARGS]))
# which builds SOURCES on top of FILELISTS into build/sim/NAME and runs it once
# per seed as the test NAME_s<seed>. A test passes when the simulation exits
# with status 0 and prints a line starting with "TEST PASSED".
SIM := $(BUILD)/sim
RESULTS := $(BUILD)/results
KNOWN_ISSUES := dv/known_issues.txt
TEST_TIMEOUT ?= 900
TEST_SIM_LIMIT_NS ?= 50000000
VERILATOR_SIM_FLAGS := --timing --assert --timescale 1ns/1ps -Wno-fatal \
  --x-assign unique --x-initial unique -DVB_RAM_RANDOM_INIT
VERILATOR_TEST_FLAGS := --binary $(VERILATOR_SIM_FLAGS)
COVERAGE_FLAGS := --coverage-line --coverage-user

# Test builds are verilated without --build, and their C++ is compiled by a
# make below this one, so the compilers of every build share the JOBS slots.
# A unit's model is compiled as OUTPUT_GROUPS files. The whole-design builds
# set more, because one file of the whole model compiles longer than any test
# runs.
TEST_BUILD_FLAGS := $(VERILATOR_SIM_FLAGS) --main --exe
OUTPUT_GROUPS ?= 4

# Functions past SPLIT_CFUNCS statements are split, because the compiler takes
# far longer on a few very large functions than on many small ones.
SPLIT_CFUNCS ?= 1000

# The fast path of a model is compiled at TEST_CXX_OPT instead of Verilator's
# -Os, which halves the compile and makes the runs three or more times slower.
# That pays for a build whose runs are short against its compile, as most unit
# builds are. The builds in LONG_RUN_BUILDS were measured to cost less when
# optimised and are compiled at TEST_CXX_OPT_LONG, which compiles faster than
# -Os. The slow path (constructors and initial blocks) keeps Verilator's
# default of no optimisation. An empty level keeps Verilator's -Os.
TEST_CXX_OPT ?= -O0
TEST_CXX_OPT_LONG ?= -O1
LONG_RUN_BUILDS := $(addprefix tb_,$(CONFIGS)) sched_q64 sched_q8p1 sched_q4p1 order_q4 order_q4_wide \
  ownership_e2 ownership_e4 ownership_e16 dma_pipes1 dma_pipes2 sm4_pipe1 sm4_pipe2 sm4_pipe2_e4
cxx_opt = $(addprefix OPT_FAST=,$(if $(filter $(1),$(LONG_RUN_BUILDS)),$(TEST_CXX_OPT_LONG),$(TEST_CXX_OPT)))

# wall, user and system seconds of a command, and what it belongs to
TIMED = /usr/bin/time -f "%e %U %S $(2)" -a -o $(1)

# The Verilator runtime is compiled once per run, in a model of its own, and
# copied into every build whose model sets the same VM_ flags. The copies are
# newer than the build's makefile, so its make takes them as up to date.
# SHARED_RUNTIME names one that is already built, as the mutant copies do.
# VM_PARALLEL_BUILDS is left out of the comparison, because it only says
# whether the model's own files are compiled one by one, and the one-file
# runtime model never sets it.
SHARED_RUNTIME ?=
RUNTIME := $(or $(SHARED_RUNTIME),$(SIM)/verilated_runtime)
runtime_flags = grep -hE '^VM_[A-Z0-9_]+ = |^\s+-D' $(1)/*.mk | grep -vE 'PREFIX|^VM_PARALLEL_BUILDS '

define vb_test
TEST_BUILDS += $(1)
BUILD_FILELISTS_$(1) := $(2)
BUILD_SOURCES_$(1) := $(3)
BUILD_TOP_$(1) := $(4)
BUILD_FLAGS_$(1) := $(5)
TESTS += $(foreach s,$(6),$(1)_s$(s))
GROUP_TESTS_$(TEST_GROUP) += $(foreach s,$(6),$(1)_s$(s))
$(foreach s,$(6),$(eval TEST_BUILD_$(1)_s$(s) := $(1))$(eval TEST_SEED_$(1)_s$(s) := $(s))$(eval TEST_ARGS_$(1)_s$(s) := $(7)))
endef

# a run of a build that vb_test declared: name, build, seed, plusargs
define vb_run
TESTS += $(1)_s$(3)
GROUP_TESTS_$(TEST_GROUP) += $(1)_s$(3)
TEST_BUILD_$(1)_s$(3) := $(2)
TEST_SEED_$(1)_s$(3) := $(3)
TEST_ARGS_$(1)_s$(3) := $(4)
endef

# the top-level builds are the longest, so they are started first
TEST_MAKEFILES := $(wildcard dv/tb/test.mk) $(sort $(wildcard dv/unit/*/test.mk) $(wildcard dv/formal/*/test.mk))
test_group = $(if $(filter dv/tb/test.mk,$(1)),tb,$(word 3,$(subst /, ,$(1))))
$(foreach f,$(TEST_MAKEFILES),$(eval TEST_GROUP := $(call test_group,$(f)))$(eval include $(f)))
TEST_GROUPS := $(foreach f,$(TEST_MAKEFILES),$(call test_group,$(f)))

# Tests named in SWEEP_ONLY by the test makefiles run in make sweep and not in
# make test, with those named in SWEEP_ALSO, which run in both.
SWEEP_TESTS := $(filter $(SWEEP_ONLY) $(SWEEP_ALSO),$(TESTS))
TESTS := $(filter-out $(SWEEP_ONLY),$(TESTS))
$(foreach g,$(TEST_GROUPS),$(eval GROUP_TESTS_$(g) := $(filter-out $(SWEEP_ONLY),$(GROUP_TESTS_$(g)))))

# a bound watchdog ends a simulation that runs past its time limit
define watchdog_source
module vb_test_watchdog;
  longint unsigned limit_ns;
  initial begin
    if (!$$value$$plusargs("vb_sim_limit_ns=%d", limit_ns)) limit_ns = $(TEST_SIM_LIMIT_NS);
    #(limit_ns * 1ns);
    $$fatal(1, "watchdog: simulation reached %0d ns", limit_ns);
  end
endmodule

bind $(1) vb_test_watchdog u_vb_test_watchdog ();
endef

.SECONDEXPANSION:

$(SIM)/verilated_runtime/build.rc: FORCE
	@mkdir -p $(@D); rm -f $(@D)/build.time; \
	printf 'module vb_test_runtime;\n  initial #1 $$finish;\nendmodule\n' > $(@D)/runtime.sv; \
	if $(call TIMED,$(@D)/build.time,runtime) $(VERILATOR) $(TEST_BUILD_FLAGS) $(if $(COVERAGE),$(COVERAGE_FLAGS)) \
	    --top-module vb_test_runtime --Mdir $(@D)/obj -o sim $(@D)/runtime.sv > $(@D)/build.log 2>&1 && \
	  $(call TIMED,$(@D)/build.time,runtime) $(MAKE) -C $(@D)/obj -f Vvb_test_runtime.mk >> $(@D)/build.log 2>&1; \
	then echo 0 > $@; else echo 1 > $@; tail -n 30 $(@D)/build.log; echo "the runtime did not build"; fi

$(SIM)/%/build.rc: $(RUNTIME)/build.rc FORCE
	@$(shell mkdir -p $(@D))
	@$(file >$(@D)/watchdog.sv,$(call watchdog_source,$(BUILD_TOP_$*)))
	@start=$$(date +%s); rm -f $(@D)/build.time $(@D)/obj/sim; \
	if $(call TIMED,$(@D)/build.time,$*) $(VERILATOR) $(TEST_BUILD_FLAGS) $(if $(COVERAGE),$(COVERAGE_FLAGS)) \
	    --output-groups $(or $(BUILD_GROUPS_$*),$(OUTPUT_GROUPS)) --output-split-cfuncs $(SPLIT_CFUNCS) \
	    --top-module $(BUILD_TOP_$*) --Mdir $(@D)/obj -o sim $(WAIVERS) \
	    $(addprefix -f ,$(BUILD_FILELISTS_$*)) $(BUILD_SOURCES_$*) $(@D)/watchdog.sv \
	    $(BUILD_FLAGS_$*) > $(@D)/build.log 2>&1 && \
	  { [ "$$(cat $<)" != 0 ] || [ "$$($(call runtime_flags,$(@D)/obj))" != "$$($(call runtime_flags,$(RUNTIME)/obj))" ] || \
	    cp $(RUNTIME)/obj/verilated*.o $(RUNTIME)/obj/verilated*.d $(@D)/obj/; } && \
	  $(call TIMED,$(@D)/build.time,$*) $(MAKE) -C $(@D)/obj -f V$(BUILD_TOP_$*).mk $(call cxx_opt,$*) \
	    >> $(@D)/build.log 2>&1; then \
	  echo 0 > $@; echo "built   $*"; \
	else \
	  echo 1 > $@; tail -n 30 $(@D)/build.log; echo "BUILD FAILED $*, see $(@D)/build.log"; \
	fi; \
	echo $$(($$(date +%s) - start)) > $(@D)/build.seconds

$(RESULTS)/%.result: $(SIM)/$$(TEST_BUILD_$$*)/build.rc FORCE
	@mkdir -p $(@D); \
	log=$(RESULTS)/$*.log; \
	if [ "$$(cat $<)" != 0 ]; then \
	  status="FAIL build"; \
	else \
	  rc=0; start=$$(date +%s); rm -f $(RESULTS)/$*.time; \
	  timeout -k 10 $(TEST_TIMEOUT) $(call TIMED,$(RESULTS)/$*.time,$(TEST_BUILD_$*)) \
	    $(SIM)/$(TEST_BUILD_$*)/obj/sim \
	    +verilator+seed+$(TEST_SEED_$*) +verilator+rand+reset+2 \
	    $(if $(COVERAGE),+verilator+coverage+file+$(RESULTS)/$*.dat) $(TEST_ARGS_$*) \
	    > $$log 2>&1 || rc=$$?; \
	  echo $$(($$(date +%s) - start)) > $(RESULTS)/$*.seconds; \
	  if [ $$rc = 124 ] || [ $$rc = 137 ]; then status="FAIL timeout"; \
	  elif grep -q "watchdog:" $$log; then status="FAIL watchdog"; \
	  elif [ $$rc != 0 ]; then status="FAIL exit $$rc"; \
	  elif ! grep -q "^TEST PASSED" $$log; then status="FAIL no pass line"; \
	  else status=PASS; fi; \
	fi; \
	echo "$$status" > $@; \
	printf '%-7s %s\n' "$${status%% *}" "$*"

MODEL_DIR := dv/model
MODEL_RESULT := $(RESULTS)/model.xml

$(MODEL_RESULT): FORCE
	@mkdir -p $(@D); rm -f $@; \
	if [ -d $(MODEL_DIR) ]; then \
	  rc=0; \
	  (cd $(MODEL_DIR) && $(PYTHON) -m pytest -q --junitxml=$(abspath $@)) > $(RESULTS)/model.log 2>&1 || rc=$$?; \
	  echo $$rc > $(RESULTS)/model.rc; \
	  tail -n 1 $(RESULTS)/model.log; \
	else \
	  echo "model: $(MODEL_DIR) does not exist, no model tests"; rm -f $(RESULTS)/model.rc; \
	fi

# Each build is named just ahead of its first selected test, and the tests
# follow in the order given. Make waits for a free slot at the first target of
# the list it can start and only then scans on, so with every build free to
# start, no run would start before the last build had. Each build therefore
# waits for the one BUILDS_AHEAD places before it, and a slot that no build
# may take goes to the first waiting run in the list.
BUILDS_AHEAD ?= 3
uniq = $(if $(1),$(firstword $(1)) $(call uniq,$(filter-out $(firstword $(1)),$(1))))
selected_builds = $(call uniq,$(foreach t,$(SELECTED),$(TEST_BUILD_$(t))))
selected_prerequisites = $(call uniq,$(foreach t,$(SELECTED),\
  $(if $(TEST_BUILD_$(t)),$(SIM)/$(TEST_BUILD_$(t))/build.rc) $(RESULTS)/$(t).result))
build_chain = $(if $(word $(2),$(1)),\
  $(eval $(SIM)/$(word $(2),$(1))/build.rc: | $(SIM)/$(firstword $(1))/build.rc)\
  $(call build_chain,$(wordlist 2,$(words $(1)),$(1)),$(2)))
ifneq ($(SELECTED),)
$(call build_chain,$(selected_builds),$(shell echo $$(($(BUILDS_AHEAD) + 1))))
endif

test-results: $(selected_prerequisites) $(if $(WITH_MODEL),$(MODEL_RESULT))

# The times of the last run are kept, so that the longest build and run is
# started first.
ordered = $(shell $(PYTHON) scripts/report.py order --results $(RESULTS) $(1))

test:
	@rm -f $(RESULTS)/*.result $(RESULTS)/*.dat $(RESULTS)/*.seconds $(MODEL_RESULT)
	@$(MAKE) -j$(JOBS) -k test-results SELECTED="$(call ordered,$(TESTS))" WITH_MODEL=1 || true
	@$(PYTHON) scripts/report.py test --results $(RESULTS) --known $(KNOWN_ISSUES) \
	  $(if $(wildcard $(MODEL_DIR)),--model $(RESULTS)) $(TESTS)

list-tests:
	@echo $(if $(GROUP),$(GROUP_TESTS_$(GROUP)),$(TESTS))

list-sweep:
	@echo $(SWEEP_TESTS)

# seeds and long variants outside CI, see doc/verification.rst
sweep:
	@rm -f $(foreach t,$(SWEEP_TESTS),$(RESULTS)/$(t).result $(RESULTS)/$(t).dat)
	@$(MAKE) -j$(JOBS) -k test-results SELECTED="$(call ordered,$(SWEEP_TESTS))" || true
	@$(PYTHON) scripts/report.py test --results $(RESULTS) --known $(KNOWN_ISSUES) \
	  $(SWEEP_TESTS)

$(addprefix test-,$(TEST_GROUPS)): test-%:
	@rm -f $(foreach t,$(GROUP_TESTS_$*),$(RESULTS)/$(t).result $(RESULTS)/$(t).dat)
	@$(MAKE) -j$(JOBS) -k test-results SELECTED="$(call ordered,$(GROUP_TESTS_$*))" || true
	@$(PYTHON) scripts/report.py test --results $(RESULTS) --known $(KNOWN_ISSUES) \
	  $(GROUP_TESTS_$*)

# coverage: every test rebuilt with coverage points, then merged
COVERAGE_DIR := $(BUILD)/coverage
COVERAGE_MIN ?= 90
COVERAGE_EXCLUSIONS := dv/coverage_exclusions.txt

coverage:
	@rc=0; $(MAKE) test BUILD=$(COVERAGE_DIR) COVERAGE=1 || rc=$$?; \
	$(MAKE) coverage-report || rc=1; \
	exit $$rc

# merges the data of the last coverage run and reports it
coverage-report:
	@dats=$$(ls $(COVERAGE_DIR)/results/*.dat 2>/dev/null || true); \
	if [ -z "$$dats" ]; then echo "coverage: no coverage data was written"; exit 1; fi; \
	verilator_coverage --write $(COVERAGE_DIR)/merged.dat $$dats; \
	verilator_coverage --write-info $(COVERAGE_DIR)/coverage.info $(COVERAGE_DIR)/merged.dat; \
	rm -rf $(COVERAGE_DIR)/annotated; \
	verilator_coverage --annotate $(COVERAGE_DIR)/annotated $(COVERAGE_DIR)/merged.dat > /dev/null; \
	report=0; $(PYTHON) scripts/report.py coverage --data $(COVERAGE_DIR)/merged.dat \
	  --exclusions $(COVERAGE_EXCLUSIONS) --results $(COVERAGE_DIR)/results \
	  --uncovered $(COVERAGE_DIR)/uncovered.txt --minimum $(COVERAGE_MIN) --known $(KNOWN_ISSUES) $(TESTS) \
	  > $(COVERAGE_DIR)/summary.txt || report=$$?; \
	cat $(COVERAGE_DIR)/summary.txt; \
	exit $$report

# formal: every .sby under dv/formal must end in PASS
SBY_FILES := $(sort $(shell find dv/formal -name '*.sby' 2>/dev/null))

# A proof listed as formal:<folder>/<name> in the known issues is reported,
# never passed. Each proof is stopped after FORMAL_TIMEOUT seconds and then
# fails, which bounds the target's share of the CI time budget. A proof listed
# as stopped without a status has stayed undecided in longer runs
# (dv/known_issues.txt gives them), so it is stopped after
# FORMAL_KNOWN_TIMEOUT seconds to spare the CPU of a small machine. A listed
# proof that ends in a status keeps the full limit, so that a slow machine
# still reaches that status.
FORMAL_TIMEOUT ?= 900
FORMAL_KNOWN_TIMEOUT ?= 180

# The proofs run at once in the JOBS slots, longest first by the times of the
# last run, so that the target takes about as long as its longest proof.
formal_ordered = $(subst /,__,$(patsubst dv/formal/%.sby,%,$(shell $(PYTHON) scripts/report.py \
  formal-order --results $(BUILD)/formal $(SBY_FILES))))

formal:
	@if [ -z "$(SBY_FILES)" ]; then echo "formal: no .sby files under dv/formal"; exit 1; fi
	@start=$$(date +%s); \
	$(MAKE) -j$(JOBS) -k $(addprefix formal.,$(call formal_ordered)) || true; \
	echo "formal: $$(($$(date +%s) - start)) s wall time with JOBS=$(JOBS)"
	@$(PYTHON) scripts/report.py formal --results $(BUILD)/formal --known $(KNOWN_ISSUES) $(SBY_FILES)

formal.%: FORCE
	@sby_file=dv/formal/$(subst __,/,$*).sby; dir=$(BUILD)/formal/$*; \
	rm -rf $$dir; mkdir -p $(BUILD)/formal; start=$$(date +%s); \
	limit=$(FORMAL_TIMEOUT); \
	grep -q '^formal:$(subst __,/,$*) "no status" ' $(KNOWN_ISSUES) && limit=$(FORMAL_KNOWN_TIMEOUT); \
	timeout -k 10 $$limit $(SBY) -f -d $$dir $$sby_file > $(BUILD)/formal/$*.log 2>&1 || true; \
	seconds=$$(($$(date +%s) - start)); echo $$seconds > $(BUILD)/formal/$*.seconds; \
	status=$$(awk '{print $$1}' $$dir/status 2>/dev/null || true); \
	echo "$${status:-no status} $$sby_file $$seconds s"; \
	if [ "$$status" != PASS ]; then tail -n 20 $(BUILD)/formal/$*.log; exit 1; fi

# synth: one module to ASAP7 gates at the slow corner, timed with OpenSTA
FLOW_HOME ?= /opt/orfs/flow
ASAP7_LIB := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_NAME ?= $(UNIT)
SYNTH_DIR = $(BUILD)/synth/$(SYNTH_NAME)
UNIT_FILE = $(firstword $(wildcard rtl/*/$(UNIT).sv))
UNIT_DIR = $(notdir $(patsubst %/,%,$(dir $(UNIT_FILE))))
FILELIST ?= $(if $(filter top,$(UNIT_DIR)),$(TOP_FILELIST),$(call unit_filelists,$(UNIT_DIR)))
PARAMS ?=
HIERARCHY ?=

synth:
	@if [ -z "$(UNIT)" ]; then echo "synth: set UNIT=<module>"; exit 1; fi
	@if [ -z "$(UNIT_FILE)" ] && [ "$(origin FILELIST)" != "command line" ]; then \
	  echo "synth: rtl/*/$(UNIT).sv not found, set FILELIST"; exit 1; fi
	@rm -rf $(SYNTH_DIR); mkdir -p $(SYNTH_DIR)/lib
	@for f in $(ASAP7_LIB)/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_SS_nldm_*.lib.gz; do \
	  case $$f in *_250407.lib.gz) continue;; esac; \
	  gunzip -c $$f > $(SYNTH_DIR)/lib/$$(basename $$f .gz); done
	@cp $(ASAP7_LIB)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib $(SYNTH_DIR)/lib/
	@echo "synth: $(UNIT) from $(FILELIST) $(PARAMS)"
	@UNIT=$(UNIT) FILELISTS="$(FILELIST)" PARAMS="$(PARAMS)" OUT=$(SYNTH_DIR) HIERARCHY=$(HIERARCHY) \
	  ABC_SCRIPT=$(FLOW_HOME)/scripts/abc_speed.script \
	  MACRO_LIBS="$(addprefix $(ASAP7_LIB)/,$(addsuffix .lib,$(filter fake%,$(ASAP7_CELLS))))" \
	  $(YOSYS) -c syn/synth.tcl > $(SYNTH_DIR)/yosys.log 2>&1 \
	  || { tail -n 30 $(SYNTH_DIR)/yosys.log; echo "synth: yosys failed"; exit 1; }
	@UNIT=$(UNIT) OUT=$(SYNTH_DIR) \
	  MACRO_LIBS="$(addprefix $(ASAP7_LIB)/,$(addsuffix .lib,$(filter fake%,$(ASAP7_CELLS))))" \
	  $(STA) -no_init -no_splash -exit syn/sta.tcl > $(SYNTH_DIR)/sta.log 2>&1 \
	  || { tail -n 30 $(SYNTH_DIR)/sta.log; echo "synth: sta failed"; exit 1; }
	@$(PYTHON) scripts/report.py synth --dir $(SYNTH_DIR) --unit $(UNIT) \
	  --filelist "$(FILELIST)" --params "$(PARAMS)"

# pnr: the stock flow, outside the tree, unit by unit and the small whole build
# The SM4 pipe has no size parameter and is laid out as its round stage. The
# mode, descriptor and memory units stay past 40,000 cells at the sizes of the
# small build and are laid out by their parts. The write control of vb_dma is
# laid out as its take and record parts only.
PNR_PARTS_vb_sm4_pipe := vb_sm4_round
PNR_PARTS_vb_mode := vb_mode_post vb_mode_dispatch vb_mode_chunks vb_mode_tweak vb_mode_pre vb_mode_gcm
PNR_PARTS_vb_desc := vb_desc_admit vb_desc_store vb_desc_fetch vb_desc_ctrl_rd vb_desc_offer vb_desc_cmpl \
  vb_desc_dst vb_desc_cut vb_desc_jobs
PNR_PARTS_vb_dma := vb_dma_out_buf vb_dma_axi_wr vb_dma_land_buf vb_dma_wr_data vb_dma_rd vb_dma_wr_take \
  vb_dma_records
PNR_UNITS ?= $(foreach t,$(foreach u,$(filter-out common top,$(PRESENT_UNITS)),$(call unit_tops,$(u))),$(or $(PNR_PARTS_$(t)),$(t)))
PNR_DIR := $(BUILD)/pnr
ORFS = $(MAKE) -f $(FLOW_HOME)/Makefile REPO=$(CURDIR)

pnr:
ifneq ($(UNIT),)
	@mkdir -p $(PNR_DIR)/$(UNIT)
	cd $(PNR_DIR)/$(UNIT) && $(ORFS) DESIGN_CONFIG=$(CURDIR)/syn/pnr/unit/config.mk \
	  UNIT=$(UNIT) UNIT_FILELISTS="$(FILELIST)" $(PNR_STAGE)
else
	@for u in $(PNR_UNITS); do $(MAKE) pnr UNIT=$$u PNR_STAGE=$(PNR_STAGE) || exit 1; done
	@mkdir -p $(PNR_DIR)/vb_top_small
	cd $(PNR_DIR)/vb_top_small && $(ORFS) DESIGN_CONFIG=$(CURDIR)/syn/pnr/top_small/config.mk $(PNR_STAGE)
endif

pnr-report:
	@$(PYTHON) scripts/pnr_report.py $(PNR_DIR)

# gls: the small whole build as ASAP7 gates. One top-level program runs on the
# netlist in Verilator, Icarus checks that every control output is known
# after a reset from X and from random starts, and Yosys proves the reset of
# the write engine take on its mapped cells. GLS_NETLIST names a netlist of
# the same build to check instead of synthesizing one.
#
# Both simulators read the netlist with every combinational cell written as
# assignments of the gates of its flow model (syn/gls/inline_cells.py), after
# Yosys has proved each such cell type equal to its liberty function. As
# instances the cells cost Verilator about 20 kB each, too much for the small
# build. For Verilator the flip-flops are written as clocked assignments of
# dff.v and the model in syn/gls as well, because with 102,208 flip-flop
# instances it had not finished inlining them after 15 minutes. Icarus keeps
# the platform's flip-flop and clock gate models. The netlist has its
# parameters bound, so the overrides of the testbench find nothing
# (PINNOTFOUND). The C++ is compiled after Verilator has ended, so that their
# memory does not add up, at GLS_CXX_OPT, because -Os takes five times as
# long, and in GLS_OUTPUT_GROUPS files, because with two files of the model's
# 511 MB of C++ each compiler took about 2 GB. GLS_INLINED=1 takes the inlined
# netlists already in GLS_DIR, as make gls does after making them once.
GLS_PARAMS := $(CONFIG_small) NUM_JOBS=64 CACHE_ENTRIES=4
GLS_PROGRAM := dv/tests/cases/smoke_regs_small.prog
GLS_DIR := $(BUILD)/gls
GLS_NETLIST ?=
GLS_GATES = $(or $(GLS_NETLIST),$(BUILD)/synth/vb_top_small/netlist.v)
GLS_CXX_OPT ?= -O0
GLS_OUTPUT_GROUPS ?= 32
GLS_TIMEOUT ?= 3600
ASAP7_VERILOG := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
ASAP7_COMB_VERILOG := $(foreach g,AO INVBUF OA SIMPLE,$(wildcard $(ASAP7_VERILOG)/asap7sc7p5t_$(g)_RVT_*.v))
ASAP7_MACRO_MODELS := $(filter-out %/ICGx1_ASAP7_75t_R.sv,$(ASAP7_MODELS))
GLS_REGISTER_MODELS := $(ASAP7_VERILOG)/dff.v syn/gls/DFFHQx4_ASAP7_75t_R.sv

# wall seconds, user seconds and peak memory of the largest process
GLS_TIMED = /usr/bin/time -f "$(1): %e s wall, %U s user, %M kB peak" -a -o $(GLS_DIR)/times.txt

# the inlined netlists, remade on every run because GLS_NETLIST may change
gls-inline:
	@mkdir -p $(GLS_DIR); rm -f $(GLS_DIR)/times.txt
	@$(call logged,$(GLS_DIR)/inline.log,$(call GLS_TIMED,inline for icarus) $(PYTHON) syn/gls/inline_cells.py \
	  --models $(ASAP7_COMB_VERILOG) \
	  --netlist $(GLS_GATES) --out $(GLS_DIR)/netlist_cells.v --check $(GLS_DIR)/inline_check.v && \
	  $(call GLS_TIMED,inline for verilator) $(PYTHON) syn/gls/inline_cells.py \
	  --models $(ASAP7_COMB_VERILOG) --registers $(GLS_REGISTER_MODELS) \
	  --netlist $(GLS_GATES) --out $(GLS_DIR)/netlist_gates.v && \
	  LIB_DIR=$(dir $(GLS_GATES))lib CHECK=$(GLS_DIR)/inline_check.v $(call GLS_TIMED,inline check) \
	  $(YOSYS) -c syn/gls/inline_check.tcl)
	@grep -h "^inline" $(GLS_DIR)/inline.log

gls:
	$(if $(GLS_NETLIST),,@$(MAKE) synth UNIT=vb_top SYNTH_NAME=vb_top_small HIERARCHY=1 PARAMS="$(GLS_PARAMS)")
	@$(MAKE) gls-inline
	@$(MAKE) gls-sim GLS_INLINED=1
	@$(MAKE) gls-reset GLS_INLINED=1
	@$(MAKE) gls-random GLS_INLINED=1
	@$(MAKE) gls-proof
	@grep -h "TEST PASSED" $(GLS_DIR)/test.log $(GLS_DIR)/icarus.log
	@cat $(GLS_DIR)/times.txt

# the top-level program on the netlist in Verilator
gls-sim: $(if $(GLS_INLINED),,gls-inline)
	@rm -rf $(GLS_DIR)/obj; mkdir -p $(GLS_DIR)/obj
	@$(call logged,$(GLS_DIR)/verilator.log,$(call GLS_TIMED,verilator) $(VERILATOR) \
	  $(TEST_BUILD_FLAGS) --output-groups $(GLS_OUTPUT_GROUPS) -Wno-SPECIFYIGN -Wno-PINNOTFOUND \
	  --top-module tb_top --Mdir $(GLS_DIR)/obj -o sim \
	  rtl/common/vb_pkg.sv $(ASAP7_COMB_VERILOG) $(GLS_REGISTER_MODELS) $(ASAP7_VERILOG)/empty.v $(ASAP7_MODELS) \
	  $(GLS_DIR)/netlist_gates.v $(TB_SOURCES) $(addprefix -G,$(CONFIG_small)))
	@$(call logged,$(GLS_DIR)/compile.log,$(call GLS_TIMED,c++ build) $(MAKE) -C $(GLS_DIR)/obj -f Vtb_top.mk \
	  -j$(JOBS) OPT_FAST=$(GLS_CXX_OPT) OPT_SLOW=$(GLS_CXX_OPT) OPT_GLOBAL=$(GLS_CXX_OPT))
	@$(call logged,$(GLS_DIR)/test.log,timeout $(GLS_TIMEOUT) $(call GLS_TIMED,verilator run) \
	  $(GLS_DIR)/obj/sim +verilator+seed+1 \
	  +verilator+rand+reset+2 +program=$(GLS_PROGRAM) +test=gls_smoke_regs_small $(TB_PLUSARGS) && \
	  grep -q "^TEST PASSED" $(GLS_DIR)/test.log)

# the Icarus check alone, on GLS_NETLIST or on the netlist make gls made
gls-reset: $(if $(GLS_INLINED),,gls-inline)
	@$(call logged,$(GLS_DIR)/icarus.log,$(call GLS_TIMED,icarus compile) iverilog -g2012 \
	  -o $(GLS_DIR)/reset.vvp -s tb_gls_reset syn/gls/tb_gls_reset.sv $(GLS_DIR)/netlist_cells.v \
	  $(wildcard $(ASAP7_VERILOG)/*RVT*.v) $(ASAP7_VERILOG)/empty.v $(ASAP7_MACRO_MODELS) && \
	  $(call GLS_TIMED,icarus run) vvp -n $(GLS_DIR)/reset.vvp && \
	  grep -q "^TEST PASSED" $(GLS_DIR)/icarus.log)

# gls-random: the same check with every flip-flop and clock gate latch of the
# netlist started from a random 0 or 1 of each seed in GLS_SEEDS instead of X.
# Every seed must keep the control outputs known, and every seed must give the
# same outputs after reset as the first, so that a register which reset leaves
# unset is told apart from the pessimism of X simulation.
GLS_SEEDS ?= 1 2 3 4 5 6 7 8
GLS_RANDOM_CELLS := $(sort $(wildcard syn/gls/random/*.sv))

gls-random: $(if $(GLS_INLINED),,gls-inline)
	@$(call logged,$(GLS_DIR)/random.log,$(call GLS_TIMED,icarus random compile) iverilog -g2012 \
	  -o $(GLS_DIR)/random.vvp -s tb_gls_reset \
	  syn/gls/tb_gls_reset.sv $(GLS_DIR)/netlist_cells.v $(ASAP7_COMB_VERILOG) $(GLS_RANDOM_CELLS) \
	  $(ASAP7_VERILOG)/empty.v $(ASAP7_MACRO_MODELS))
	@failed=0; first=$(GLS_DIR)/random_$(firstword $(GLS_SEEDS)).trace; \
	for seed in $(GLS_SEEDS); do \
	  log=$(GLS_DIR)/random_$$seed.log; trace=$(GLS_DIR)/random_$$seed.trace; \
	  $(call GLS_TIMED,icarus random run $$seed) vvp -n $(GLS_DIR)/random.vvp +seed=$$seed > $$log 2>&1 || true; \
	  grep "^controls" $$log > $$trace || true; \
	  if ! grep -q "^TEST PASSED" $$log; then \
	    { grep -h "unknown\|TEST" $$log | head -n 20 || true; }; echo "FAILED  random start seed $$seed"; failed=1; \
	  elif [ $$(wc -l < $$trace) -eq 0 ] || ! cmp -s $$first $$trace; then \
	    { diff $$first $$trace | head -n 4 || true; }; echo "FAILED  random start seed $$seed, outputs differ"; failed=1; \
	  else echo "ok      random start seed $$seed"; fi; \
	done; exit $$failed

# gls-proof: a SAT proof on the mapped cells of one module of the netlist
# (PROOF_MODULE, a pattern) that every bit of the registers PROOF_REGISTERS is
# 0 one cycle after reset, from any state and with any inputs. The default is
# every register that the RTL of the write engine take resets. The cells are
# read from the liberty files beside the netlist.
PROOF_MODULE ?= vb_dma_wr_take*
PROOF_REGISTERS ?= record_nowrite_r* read_valid_r* nowrite_req_r* write_req_r* tenant_ready_r* \
  chosen_valid_r* nowrite_mask_r* pick_valid_r* claimed_r* tenant_entries_r* shared_entries_r* \
  entries_kept_r* entries_at_max_r* shared_full_r* flight_r* deficit_r* queue_pointer_r* request_r* \
  list_valid_r* entries_past_r* tenant_full_r*

gls-proof:
	@$(call logged,$(GLS_DIR)/proof.log,LIB_DIR=$(dir $(GLS_GATES))lib NETLIST=$(GLS_GATES) OUT=$(GLS_DIR) \
	  PROOF_MODULE='$(PROOF_MODULE)' PROOF_REGISTERS='$(PROOF_REGISTERS)' $(call GLS_TIMED,proof) \
	  $(YOSYS) -c syn/gls/reset_proof.tcl)
	@grep -h "^reset proof" $(GLS_DIR)/proof.log

# mutants: deliberate faults from dv/mutants.tsv, each run in its own copy. A
# row that its test leaves alive is then run through its proofs in dv/mutants.
# Each copy builds its test for one short run, so every model of the copies,
# those of LONG_RUN_BUILDS included, is compiled at MUTANT_CXX_OPT.
MUTANT_CXX_OPT ?= -O0

mutants:
	@TEST_CXX_OPT=$(MUTANT_CXX_OPT) TEST_CXX_OPT_LONG=$(MUTANT_CXX_OPT) \
	  $(PYTHON) scripts/mutants.py run --table dv/mutants.tsv --work $(BUILD)/mutants --jobs $(JOBS) \
	  $(if $(IDS),--ids $(IDS))

mutants-prove:
	@$(PYTHON) scripts/mutants.py prove --table dv/mutants.tsv --work $(BUILD)/mutants --jobs $(JOBS) \
	  $(if $(IDS),--ids $(IDS))
