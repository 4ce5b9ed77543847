# one configuration for every unit; the caller gives UNIT, UNIT_NETLIST and PNR_DIR

export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)

export SYNTH_NETLIST_FILES = $(UNIT_NETLIST)
export VERILOG_FILES = $(UNIT_NETLIST)
export SDC_FILE = $(PNR_DIR)/unit.sdc

# slow corner for repair, both corners reported
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# macros of the level-buffer tile, the merge-accumulator, the DMA and the command processor
MACRO_DIR = $(PLATFORM_DIR)
ifeq ($(UNIT),fb_lb_tile)
  # four 166.6 um tall macros need a core taller than they are
  export CORE_UTILIZATION = 30
  export ADDITIONAL_LEFS = $(MACRO_DIR)/lef/fakeram7_2048x39.lef
  export ADDITIONAL_LIBS = $(MACRO_DIR)/lib/NLDM/fakeram7_2048x39.lib
endif
ifneq ($(filter $(UNIT),fb_merge_acc fb_dma fb_cmd_proc fb_dma_rob fb_dma_wr fb_dma_wr_stage fb_dma_wr_resp),)
  # the register files' pins crowd M4; a 2 um halo left shorts and spacing faults beside them
  export CORE_UTILIZATION = 35
  export MACRO_PLACE_HALO = 5 5
  export ADDITIONAL_LEFS = $(MACRO_DIR)/lef/fakeregfile_128x64.lef
  export ADDITIONAL_LIBS = $(MACRO_DIR)/lib/NLDM/fakeregfile_128x64.lib
endif
# DMA units that take every read or write stream's table entry as ports (about 13,100 pins for the
# read requests and the gather rows, 5,000 for the staging and the write engine, 5,500 for the DMA
# at one cluster) place pins on every track of M4 to M7
ifneq ($(filter $(UNIT),fb_dma fb_dma_rd_req fb_dma_gather fb_dma_wr fb_dma_wr_stage),)
  export IO_PLACER_H = M4 M6
  export IO_PLACER_V = M5 M7
  export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif
ifeq ($(UNIT),fb_dma_gather)
  # its few cells would give a die too small for its pins
  export CORE_UTILIZATION = 10
endif
# 16 and 8 register files in edge columns need a core taller than four of them
ifeq ($(UNIT),fb_dma_rob)
  export CORE_UTILIZATION = 15
endif
ifeq ($(UNIT),fb_dma_wr_stage)
  export CORE_UTILIZATION = 20
endif
export MACRO_PLACE_HALO ?= 2 2

# Repair meets hold on global-route wires, and detailed route took up to 22 ps of it from the inputs
# of the staging register files, so the units that hold them keep 25 ps in hand.
ifneq ($(filter $(UNIT),fb_dma fb_dma_wr fb_dma_wr_stage),)
  export HOLD_SLACK_MARGIN = 25
endif

# register files are placed by pnr/regfile_place.tcl, and the macro placer gives such fixed macros
# no halo, so rows keep 6 um off their sides instead and leave no cell, rail or rail via in front
# of the pins
ifneq ($(findstring fakeregfile,$(ADDITIONAL_LEFS)),)
  export MACRO_PLACEMENT_TCL = $(PNR_DIR)/regfile_place.tcl
  export MACRO_ROWS_HALO_X = 6
endif
export GDS_ALLOW_EMPTY = fake.*

export PRE_CTS_TCL = $(PNR_DIR)/reset_timing.tcl
export POST_FINAL_REPORT_TCL = $(PNR_DIR)/final_checks.tcl
