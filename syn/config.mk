# Kaifeng-TM on IHP SG13G2, stock OpenROAD flow
export DESIGN_NAME = kf_tm_top
export DESIGN_NICKNAME = kf_tm
export PLATFORM = ihp-sg13g2

KF_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
export KF_ROOT

# Sources from the shipped file list, nested lists expanded
export KF_FILE_LIST ?= rtl/kf_tm.f
export VERILOG_FILES = $(shell cd $(KF_ROOT) && \
  expand() { while read -r word path; do \
    if [ "$$word" = -f ]; then expand < "$$path"; \
    elif [ -n "$$word" ]; then echo "$(KF_ROOT)/$$word"; fi; \
  done; }; \
  expand < $(KF_FILE_LIST))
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
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN ?= 20

# Layout, used by make pnr
export HOLD_SLACK_MARGIN = 0.2
