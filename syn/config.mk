# Kaifeng-TM on IHP SG13G2, stock OpenROAD flow
export PLATFORM = ihp-sg13g2

KF_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
export KF_ROOT

# Unit to build on its own (make pnr), or the whole top level when empty.
# Each unit is its module with the sources of its folder and rtl/common.
KF_UNIT ?=
KF_UNIT_DIRS = kf_ing_port:ing kf_ing_port_ring:ing kf_egr_port:egr kf_egr_port_ring:egr kf_sched:que \
  kf_buf_mgr:buf kf_ddt:ddt kf_admit:adm kf_eof_pipe:pipe kf_queue_mgr:que \
  kf_regs:regs kf_stats:regs

ifeq ($(KF_UNIT),)
export DESIGN_NAME = kf_tm_top
export DESIGN_NICKNAME = kf_tm
KF_SOURCES = cat $(KF_FILE_LIST)
else
KF_UNIT_DIR = $(patsubst $(KF_UNIT):%,%,$(filter $(KF_UNIT):%,$(KF_UNIT_DIRS)))
ifeq ($(KF_UNIT_DIR),)
$(error KF_UNIT $(KF_UNIT) is not one of the units)
endif
export DESIGN_NAME = $(patsubst %_ring,%,$(KF_UNIT))
export DESIGN_NICKNAME = $(KF_UNIT)
# An egress port on an interlink (port 8) inserts the redundancy tag or
# trailer, which an edge port never does, and an ingress port on an
# interlink has no pause logic, so each is laid out as a unit of its own
ifneq ($(filter %_ring,$(KF_UNIT)),)
export VERILOG_TOP_PARAMS = PORT 8
endif
# Admission has over 50,000 cells at full size, past the 40,000 that the
# flow takes in one run here, and did not finish layout in two full-size
# runs. It is laid out with five ports instead of ten, which halves both the
# per-port counters and the pause pairs of kf_admit_pfc.
ifeq ($(KF_UNIT),kf_admit)
export VERILOG_TOP_PARAMS = NUM_PORTS 5
endif
# The buffer manager has 88,029 cells at full size, past the same limit, and
# 34,054 at five ports. Its 26 macros and its 2,048 buffer cells stay at full size,
# and the per-port request flops and picks shrink to five ports.
ifeq ($(KF_UNIT),kf_buf_mgr)
export VERILOG_TOP_PARAMS = NUM_PORTS 5
# The sixteen bank macros stand in two blocks of two columns and four rows
# beside the logic, and every data pin faces an 80 um channel between rows.
# The global route overflowed in those channels (capacity 0 in the gcells
# over the macros), so the rows get 200 um channels free of cells.
export MACRO_PLACE_HALO = 40 100
endif
# The duplicate discard table has 43,000 cells at full size, and its two
# full-size runs stopped in global route. It is laid out with 8 stash
# entries instead of 32. The sets, ways, sub-tables and their macros, and
# the compare and verdict, stay at full size.
ifeq ($(KF_UNIT),kf_ddt)
export VERILOG_TOP_PARAMS = STASH 8
# Channels of 120 um between the stacked macros, whose pins all face them.
# With the platform's 80 um the global route overflowed in the channels.
export MACRO_PLACE_HALO = 40 60
# Its detailed route had 40,226 violations at 80 % of the first iteration
# after four hours, like the register block before its Metal2 cut below.
export KF_METAL2_ADJUSTMENT = 0.5
# With the platform's placement density of 0.65 its detailed route kept six
# Metal2 spacing violations from the 34th iteration on; the cells are spread
# as in the register block.
export PLACE_DENSITY = 0.55
endif
# The register block's first detailed route ended its first iteration with
# 35,818 violations, 24,391 of them shorts and spacing on Metal2, while the
# global router had filled Metal2 to 52 % and Metal4 and Metal5 to 12 % and
# 6 %. Metal2 gets half its tracks in global route and the cells are spread
# closer to the die's 48 % utilization.
ifeq ($(KF_UNIT),kf_regs)
export KF_METAL2_ADJUSTMENT = 0.5
export PLACE_DENSITY = 0.55
endif
# Extraction took more than the 0.2 ns hold margin from one flop to flop
# wire of the frame pipeline, and a margin of 0.3 ns from clock tree
# synthesis on added more hold buffers than detailed placement could
# legalize. The repair after global route alone gets the larger margin.
ifeq ($(KF_UNIT),kf_eof_pipe)
export KF_GRT_HOLD_MARGIN = 0.3
endif
KF_SOURCES = { grep '^rtl/common/' rtl/kf_tm.f; echo '-f rtl/$(KF_UNIT_DIR)/$(KF_UNIT_DIR).f'; }
endif

# Sources from the shipped file lists, nested lists expanded
export KF_FILE_LIST ?= rtl/kf_tm.f
export VERILOG_FILES = $(shell cd $(KF_ROOT) && \
  expand() { while read -r word path; do \
    if [ "$$word" = -f ]; then expand < "$$path"; \
    elif [ -n "$$word" ]; then echo "$(KF_ROOT)/$$word"; fi; \
  done; }; \
  $(KF_SOURCES) | expand)
export SDC_FILE = $(KF_ROOT)/syn/constraint.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
# Every unit is synthesized once in its own hierarchy and then flattened,
# which takes the full-size run from most of an hour to minutes
export SYNTH_HIERARCHICAL = 1
export VERILOG_DEFINES = -D KF_MACROS
export CORNERS = slow fast

# SRAM macros the RAM wrappers can pick
SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
KF_SRAMS = \
  RM_IHPSG13_1P_2048x64_c2_bm_bist \
  RM_IHPSG13_1P_1024x64_c2_bm_bist \
  RM_IHPSG13_1P_1024x32_c2_bm_bist \
  RM_IHPSG13_1P_1024x16_c2_bm_bist \
  RM_IHPSG13_1P_512x64_c2_bm_bist \
  RM_IHPSG13_1P_512x32_c2_bm_bist \
  RM_IHPSG13_1P_512x16_c2_bm_bist \
  RM_IHPSG13_1P_256x64_c2_bm_bist \
  RM_IHPSG13_1P_256x48_c2_bm_bist \
  RM_IHPSG13_1P_256x32_c2_bm_bist \
  RM_IHPSG13_1P_256x16_c2_bm_bist \
  RM_IHPSG13_2P_1024x32_c2_bm_bist \
  RM_IHPSG13_2P_1024x16_c2_bm_bist \
  RM_IHPSG13_2P_512x32_c2_bm_bist \
  RM_IHPSG13_2P_512x16_c2_bm_bist \
  RM_IHPSG13_2P_512x8_c2_bm_bist \
  RM_IHPSG13_2P_256x32_c2_bm_bist \
  RM_IHPSG13_2P_256x16_c2_bm_bist \
  RM_IHPSG13_2P_256x8_c2_bm_bist

export ADDITIONAL_LEFS = $(foreach m,$(KF_SRAMS),$(SRAM_DIR)/lef/$(m).lef)
export ADDITIONAL_GDS = $(foreach m,$(KF_SRAMS),$(SRAM_DIR)/gds/$(m).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(KF_SRAMS),$(SRAM_DIR)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach m,$(KF_SRAMS),$(SRAM_DIR)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(KF_SRAMS),$(SRAM_DIR)/lib/$(m)_fast_1p32V_m55C.lib)
export ADDITIONAL_LIBS = $(ADDITIONAL_TYP_LIBS)

# Floorplan
export PDN_TCL = $(KF_ROOT)/syn/pdn.tcl
ifeq ($(KF_UNIT),)
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN ?= 20
else
# Each unit gets a square die of the side below (um), with the core 20 um
# inside. Macros and their halos set the size of the buffer manager, the
# duplicate discard table and the queue manager. The pins of the ports, two
# routing tracks apart, set it for the ports, the scheduler and the frame
# pipeline, whose configuration inputs run to thousands of bits. The frame
# pipeline's parks and hold repair fill 1,050 um past what detailed placement
# can legalize, so it gets 1,250 um.
KF_DIE_SIDE_kf_ing_port = 820
KF_DIE_SIDE_kf_ing_port_ring = 820
KF_DIE_SIDE_kf_egr_port = 760
KF_DIE_SIDE_kf_egr_port_ring = 760
KF_DIE_SIDE_kf_sched = 660
KF_DIE_SIDE_kf_buf_mgr = 4200
KF_DIE_SIDE_kf_ddt = 2700
KF_DIE_SIDE_kf_admit = 1200
KF_DIE_SIDE_kf_eof_pipe = 1250
KF_DIE_SIDE_kf_queue_mgr = 2800
KF_DIE_SIDE_kf_regs = 860
KF_DIE_SIDE_kf_stats = 1160
KF_DIE_SIDE ?= $(KF_DIE_SIDE_$(KF_UNIT))
export DIE_AREA = 0 0 $(KF_DIE_SIDE) $(KF_DIE_SIDE)
export CORE_AREA = 20 20 $(shell expr $(KF_DIE_SIDE) - 20) $(shell expr $(KF_DIE_SIDE) - 20)
endif

# Tracks at the technology LEF pitches (Metal2 and Metal4 at 0.48 um, on
# the cell pins) instead of the platform's. The platform's pitches do not
# divide the site and row, which made nearly every placed cell a pattern of
# its own for the router's pin access and took it from minutes to hours.
export MAKE_TRACKS = $(KF_ROOT)/syn/tracks.tcl

# Layout, used by make pnr
export FASTROUTE_TCL = $(KF_ROOT)/syn/fastroute.tcl
export HOLD_SLACK_MARGIN = 0.2
export PRE_CTS_TCL = $(KF_ROOT)/syn/repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(KF_ROOT)/syn/repair.tcl
