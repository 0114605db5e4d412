# OpenROAD flow configuration for synthesis and layout, platform IHP SG13G2.
# SYN_TOP picks the block: ipk_core alone, or ipk_top with the cores as boxes.
SYN_DIR  := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
REPO_DIR := $(patsubst %/,%,$(dir $(SYN_DIR)))
SRAM_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram

SYN_TOP ?= ipk_core

export PLATFORM         = ihp-sg13g2
export DESIGN_NAME      = $(SYN_TOP)
export DESIGN_NICKNAME  = $(SYN_TOP)
export VERILOG_FILES    = $(addprefix $(REPO_DIR)/,$(shell cat $(REPO_DIR)/rtl/$(SYN_TOP).f))
export VERILOG_INCLUDE_DIRS = $(REPO_DIR)/rtl
export VERILOG_DEFINES  = -D IPK_ASIC
export SDC_FILE         = $(SYN_DIR)/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export SYNTH_HIERARCHICAL = 1
# The flow's speed script (five rounds of restructuring) runs for hours on a whole
# core here, so technology mapping uses the area script. Timing is left to sizing and
# buffering in layout, and the pre-placement figures are the pessimistic side.
export ABC_AREA = 1
export SYNTH_CANONICALIZE_TCL = $(SYN_DIR)/rom.tcl

include $(SYN_DIR)/macros.mk

export CORNERS = slow fast
export ADDITIONAL_LEFS      = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lef/$(m).lef)
export ADDITIONAL_GDS       = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/gds/$(m).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS  = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_fast_1p32V_m55C.lib)

# Layout
export CORE_UTILIZATION  = 45
export PLACE_DENSITY     = 0.60
export HOLD_SLACK_MARGIN = 0.2
