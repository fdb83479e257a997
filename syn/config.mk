# OpenROAD flow configuration shared by every unit; UNIT selects the top module
export PLATFORM            = asap7
export DESIGN_NAME         = $(UNIT)
export DESIGN_NICKNAME     = $(UNIT)
export LG_ROOT            ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
export VERILOG_FILES       = $(shell cat $(LG_ROOT)/build/pnr/$(UNIT)/files.txt)
export VERILOG_INCLUDE_DIRS = $(LG_ROOT)/rtl
export VERILOG_DEFINES     = -DLG_USE_MACROS
export SDC_FILE            = $(LG_ROOT)/syn/lg.sdc
export SYNTH_HDL_FRONTEND  = slang
# Yosys's resource sharing (SHARE) did not finish on the whole engine in 77
# minutes, so it is left out
export SYNTH_ARGS          = -noabc -noshare
export ADDER_MAP_FILE      =
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO    = 2 2
export GDS_ALLOW_EMPTY     = fake.*
export ADDITIONAL_LEFS     = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef $(PLATFORM_DIR)/lef/fakeram7_256x256.lef
export ADDITIONAL_LIBS     = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib
# The job contexts (lg_job_ctx) are flop arrays read at up to three slots a
# cycle, and lg_update's holds 32 x 506 bits, so the flow must take arrays
# past its default limit of 4,096 bits into flops
export SYNTH_MEMORY_MAX_BITS = 16384

# Per-unit floorplans
# Most modules have thousands of port bits, and a die sized for the cells
# alone has too few pin slots. A die whose pins fill every slot then fails
# global routing at its edges, so such a die is sized to keep its pins at
# about half of the slots, one track apart on the platform's pin layers (M4
# and M5). Pins on M6 and M7 are used only where M4 and M5 cannot hold them.
# With pins on M6 and M7 as well, the first detailed routing pass of
# lg_fp_add_pipe (2,400 cells, 101 pins) ran 17 minutes with its violations
# rising, and on M4 and M5 alone it took 4 minutes.
FEW_PORTS = lg_fp_add_pipe lg_fp_mul_pipe lg_reduce_lane lg_track_ring \
            lg_track_pick lg_output_addr lg_output_stream lg_update_jobs
ifeq ($(filter $(UNIT),$(FEW_PORTS)),)
export PLACE_PINS_ARGS     = -min_distance 1 -min_distance_in_tracks
endif

# A RAM tile blocks M1 to M4, so nets from pins on a side edge beside a tile
# near that edge can cross it only on M6. lg_queue_fetch, lg_track_front and
# lg_index_blocks failed global routing there, so that stretch gets no pins.
export PRE_IO_PLACEMENT_TCL = $(LG_ROOT)/syn/pin_keepout.tcl

# At 40 % the pins of these modules would take about 60 % of the pin slots
PIN_BOUND = lg_assemble_deliver lg_track_walk

ifeq ($(UNIT),lg_reconf)
export CORE_UTILIZATION   ?= 10
# With buffered ports about 5,000 of its 13,359 cells sat within 5 um of the
# die edge, and 3,480 violations were left after the first detailed-routing
# pass. Ports are left unbuffered and the cells spread over the die.
export DONT_BUFFER_PORTS   = 1
export PLACE_DENSITY       = 0.30
else ifeq ($(UNIT),lg_output_pack)
# At 40 % its 2,666 pins took 45 % of the pin slots, global routing used half
# of M2 and M3, and detailed routing ended its first pass with over 5,000
# violations. It gets a larger die and unbuffered ports.
export CORE_UTILIZATION   ?= 25
export DONT_BUFFER_PORTS   = 1
export PLACE_DENSITY       = 0.40
else ifeq ($(UNIT),lg_output_write)
# The 16-beat buffer is read through a 16:1 select of 577 bits. At 40 %
# detailed routing ended its first pass with 13,083 violations and grew
# past 20 GB, so it gets a larger die and a sparser placement.
export CORE_UTILIZATION   ?= 25
export PLACE_DENSITY       = 0.40
else ifneq ($(filter $(UNIT),$(PIN_BOUND)),)
export CORE_UTILIZATION   ?= 25
else ifeq ($(UNIT),lg_track_front)
# 5,272 pins on 2,501 um^2 of cells. At the default placement density its
# global routing ended with 2,907 overflows in local hot spots, 1,796 of them
# on M6, at 19 % of the routing resources used, so the cells are spread.
export CORE_UTILIZATION   ?= 14
export PLACE_DENSITY       = 0.30
else ifeq ($(UNIT),lg_queue_admit)
# 1,891 pins on 1,581 cells: at 40 % the die had 1,612 pin slots
export CORE_UTILIZATION   ?= 5
# Its 841 job record outputs meet hold with no margin, and buffering each to
# the flow's 20 ps margin passed the resizer's limit of 294 buffers in CTS
export HOLD_SLACK_MARGIN   = 0
else ifeq ($(UNIT),lg_regs)
export CORE_UTILIZATION   ?= 12
else ifeq ($(UNIT),lg_index_blocks)
# Its 16 RAM tiles are three quarters of its cell area. With 2 um halos they
# were packed 4 um apart and global routing overflowed over them. The macro
# placer finds no tiling for 4 um halos at 40 %.
export CORE_UTILIZATION   ?= 30
export MACRO_PLACE_HALO    = 4 4
else
export CORE_UTILIZATION   ?= 40
endif

# lg_track_entries is laid out with 64 of its 512 entries, because the full
# array is far past the size the flow can lay out on these machines
ifeq ($(UNIT),lg_track_entries)
export VERILOG_TOP_PARAMS  = NUM_ENTRIES 64 ENTRY_W 6
endif

export PLACE_DENSITY      ?= 0.55

# Every cell is padded by two sites on each side in global placement and one
# in detailed placement, which eases pin access on M1 and M2. On
# lg_update_jobs this cut pin access in global routing from 108 s to 39 s,
# the violations after the first and second detailed-routing passes from 737
# and 69 to 661 and 32, and the whole run from 1,082 s to 917 s.
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT ?= 2
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT ?= 1
export SKIP_INCREMENTAL_REPAIR = 1
export HOLD_SLACK_MARGIN  ?= 20

# The per-stage metrics take minutes on units with thousands of ports, and
# syn/pnr_report.tcl reads the final timing itself
export SKIP_REPORT_METRICS = 1
