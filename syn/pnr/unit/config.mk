ifeq ($(UNIT),)
$(error set UNIT to the top module of the unit and UNIT_FILELISTS to its .f lists)
endif

# Units and parts with many pins for their logic get a fixed square die of
# PNR_SIDE um, with the pins four tracks apart on M4 or M5 and at most about
# 80% of the slots taken. At two tracks apart vb_csr (8 queues, 120 by 120 um)
# filled every second track along most of each edge, and detailed routing was
# 70% through its first pass after an hour. vb_err passed at two tracks and
# keeps them. vb_inline takes a larger die than its pins need, because its
# inputs drive the data pins of its RAM macros, and with the I/O delays taken
# from the clock port the hold repair after the clock tree added about 10,000
# buffers, which detailed placement could not legalize on a 140 um die.
PNR_SIDE_vb_err := 60
PNR_PIN_TRACKS_vb_err := 2
PNR_SIDE_vb_csr := 180
PNR_DENSITY_vb_csr := 0.45
PNR_SIDE_vb_sched := 170
PNR_SIDE_vb_inline := 200
PNR_SIDE_vb_desc_admit := 40
PNR_SIDE_vb_desc_store := 100
PNR_SIDE_vb_desc_fetch := 90
PNR_SIDE_vb_desc_ctrl_rd := 90
PNR_SIDE_vb_desc_offer := 90
PNR_SIDE_vb_desc_cmpl := 160
PNR_SIDE_vb_desc_dst := 110
PNR_SIDE_vb_desc_cut := 150
PNR_SIDE_vb_desc_jobs := 170
PNR_SIDE_vb_dma_out_buf := 130
PNR_SIDE_vb_dma_axi_wr := 70
PNR_SIDE_vb_dma_land_buf := 140
PNR_SIDE_vb_dma_wr_data := 80
PNR_SIDE_vb_dma_rd := 90
PNR_SIDE_vb_dma_wr_take := 130
PNR_SIDE_vb_dma_records := 160
PNR_SIDE_vb_mode_post := 50
PNR_SIDE_vb_mode_dispatch := 90
PNR_SIDE_vb_mode_chunks := 110
PNR_SIDE_vb_mode_tweak := 130
PNR_SIDE_vb_mode_pre := 150
PNR_SIDE_vb_mode_gcm := 200

# reduced sizes, those of the small whole build
PNR_PARAMS_vb_keycache := CACHE_ENTRIES 4
PNR_PARAMS_vb_keystore := NUM_KEY_SLOTS 64
PNR_PARAMS_vb_csr := NUM_QUEUES 8
PNR_PARAMS_vb_sched := NUM_QUEUES 8 NUM_PIPES 1
PNR_PARAMS_vb_desc_cmpl := NUM_QUEUES 8 NUM_JOBS 64
PNR_PARAMS_vb_desc_cut := NUM_QUEUES 8 NUM_JOBS 64
PNR_PARAMS_vb_desc_fetch := NUM_QUEUES 8 NUM_JOBS 64
PNR_PARAMS_vb_desc_jobs := NUM_QUEUES 8 NUM_JOBS 64
PNR_PARAMS_vb_desc_ctrl_rd := NUM_QUEUES 8
PNR_PARAMS_vb_desc_dst := NUM_QUEUES 8
PNR_PARAMS_vb_desc_offer := NUM_QUEUES 8
PNR_PARAMS_vb_desc_store := NUM_JOBS 64
PNR_PARAMS_vb_dma_rd := NUM_PIPES 1
PNR_PARAMS_vb_dma_wr_data := NUM_PIPES 1
PNR_PARAMS_vb_dma_wr_take := NUM_PIPES 1
PNR_PARAMS_vb_mode_pre := NUM_STREAMS 9
PNR_PARAMS_vb_mode_chunks := NUM_STREAMS 9
PNR_PARAMS_vb_mode_tweak := NUM_STREAMS 9
PNR_PARAMS_vb_mode_gcm := NUM_STREAMS 9
PNR_PARAMS_vb_mode_dispatch := NUM_STREAMS 9 CACHE_ENTRIES 4

PNR_SIDE := $(PNR_SIDE_$(UNIT))
ifneq ($(PNR_SIDE),)
export DIE_AREA ?= 0 0 $(PNR_SIDE) $(PNR_SIDE)
export CORE_AREA ?= 4 4 $(shell expr $(PNR_SIDE) - 4) $(shell expr $(PNR_SIDE) - 4)
export PLACE_PINS_ARGS ?= -min_distance $(or $(PNR_PIN_TRACKS_$(UNIT)),4) -min_distance_in_tracks
endif
export VERILOG_TOP_PARAMS ?= $(PNR_PARAMS_$(UNIT))
ifneq ($(PNR_DENSITY_$(UNIT)),)
export PLACE_DENSITY ?= $(PNR_DENSITY_$(UNIT))
endif

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)

# expanded once, every stage of the flow re-reads this file
export VERILOG_FILES := $(call pnr_sources,$(UNIT_FILELISTS))
