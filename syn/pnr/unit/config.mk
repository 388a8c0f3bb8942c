ifeq ($(UNIT),)
$(error set UNIT to the top module of the unit and UNIT_FILELISTS to its .f lists)
endif

# Units with per-queue buses are pin-limited. Their die is sized so that every
# pin finds a slot on M4 or M5, two tracks apart unless a unit gives more.
PNR_DIE_vb_err := 0 0 60 60
PNR_CORE_vb_err := 4 4 56 56

# vb_csr filled every second track along most of each edge at 120 by 120 um,
# and detailed routing made no progress past 70% after an hour. Its pins are
# kept four tracks apart and its cells spread further.
PNR_DIE_vb_csr := 0 0 180 180
PNR_CORE_vb_csr := 4 4 176 176
PNR_PIN_TRACKS_vb_csr := 4
PNR_DENSITY_vb_csr := 0.45

PNR_DIE_vb_sched := 0 0 400 400
PNR_CORE_vb_sched := 4 4 396 396
PNR_DIE_vb_desc := 0 0 490 490
PNR_CORE_vb_desc := 4 4 486 486

# reduced sizes of the units past 40,000 cells at their defaults
PNR_PARAMS_vb_keycache := CACHE_ENTRIES 4
PNR_PARAMS_vb_csr := NUM_QUEUES 8

ifneq ($(PNR_DIE_$(UNIT)),)
export DIE_AREA ?= $(PNR_DIE_$(UNIT))
export CORE_AREA ?= $(PNR_CORE_$(UNIT))
endif
export VERILOG_TOP_PARAMS ?= $(PNR_PARAMS_$(UNIT))
export PLACE_PINS_ARGS ?= -min_distance $(or $(PNR_PIN_TRACKS_$(UNIT)),2) -min_distance_in_tracks
ifneq ($(PNR_DENSITY_$(UNIT)),)
export PLACE_DENSITY ?= $(PNR_DENSITY_$(UNIT))
endif

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)

# expanded once, every stage of the flow re-reads this file
export VERILOG_FILES := $(call pnr_sources,$(UNIT_FILELISTS))
