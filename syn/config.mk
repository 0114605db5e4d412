# OpenROAD flow configuration for synthesis and layout, platform IHP SG13G2.
# SYN_TOP picks the block: ipk_core alone, ipk_top with the cores as boxes, or
# ipk_top_reduced, which is ipk_top at one core and four rings for the netlist checks.
SYN_DIR  := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
REPO_DIR := $(patsubst %/,%,$(dir $(SYN_DIR)))
SRAM_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram

SYN_TOP ?= ipk_core
SYN_DESIGN := $(patsubst %_reduced,%,$(SYN_TOP))

export PLATFORM         = ihp-sg13g2
export DESIGN_NAME      = $(SYN_DESIGN)
export DESIGN_NICKNAME  = $(SYN_TOP)
export VERILOG_FILES    = $(addprefix $(REPO_DIR)/,$(shell cat $(REPO_DIR)/rtl/$(SYN_DESIGN).f))
export VERILOG_INCLUDE_DIRS = $(REPO_DIR)/rtl
export VERILOG_DEFINES  = -D IPK_ASIC
export SDC_FILE         = $(SYN_DIR)/constraint.sdc

# ipk_sched is past 40,000 cells at full size, so it is laid out with two cores and
# four rings. slang sets the top's configuration struct from this Tcl dictionary.
ifeq ($(SYN_TOP),ipk_sched)
export VERILOG_TOP_PARAMS = Cfg {'{num_cores:2,num_rings:4,num_contexts:16,num_key_slots:32,max_words:9,rf_entries:32,staging_words:256,ucode_depth:1024,axi_addr_width:40,axi_id_width:4,reg_addr_width:16}}
endif

# The netlist checks take the top level at the core and ring counts that syn/rules.mk
# passes in (GATE_CORES, GATE_RINGS), because four cores do not fit a gate-level simulation.
ifeq ($(SYN_TOP),ipk_top_reduced)
ifeq ($(GATE_CORES)$(GATE_RINGS),)
$(error ipk_top_reduced needs GATE_CORES and GATE_RINGS)
endif
export VERILOG_TOP_PARAMS = Cfg {'{num_cores:$(GATE_CORES),num_rings:$(GATE_RINGS),num_contexts:16,num_key_slots:32,max_words:9,rf_entries:32,staging_words:256,ucode_depth:1024,axi_addr_width:40,axi_id_width:4,reg_addr_width:16}}
endif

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
export PLACE_DENSITY     = 0.60
export CORE_MARGIN       = 20
export PDN_TCL           = $(SYN_DIR)/pdn.tcl

# The units of ipk_top have thousands of ports each, which pull their logic into a band
# along the die edges. There the ports go on Metal4 and Metal5, above the cells' pin
# access, global routing keeps tracks free on Metal2 and Metal3, and a lower density
# target spreads the band out of the core's middle. The blocks with macros keep them in
# a row along the bottom edge.
ifneq ($(filter ipk_keys ipk_host ipk_dma ipk_sched,$(SYN_TOP)),)
export FASTROUTE_TCL = $(SYN_DIR)/fastroute.tcl
export IO_PLACER_V   = Metal4
export IO_PLACER_H   = Metal5
endif
ifneq ($(filter ipk_keys ipk_host,$(SYN_TOP)),)
export PLACE_DENSITY = 0.40
endif
ifneq ($(filter ipk_dma ipk_sched,$(SYN_TOP)),)
export PLACE_DENSITY = 0.45
endif
ifneq ($(filter ipk_keys ipk_dma,$(SYN_TOP)),)
export MACRO_PLACEMENT_TCL = $(SYN_DIR)/macro_row.tcl
export PLACE_PINS_ARGS = -exclude bottom:*
endif

# The key slot macro with its 40 um halos is 864 um wide, more than the core that
# 45% utilization gives ipk_keys, so the blocks with macros get a fixed die. The two
# DMA buffer macros side by side need a die 1550 um wide. The blocks whose ports need
# more pin positions than a 45% core's edge offers get a fixed die as well.
ifeq ($(SYN_TOP),ipk_keys)
export DIE_AREA  = 0 0 1200 1000
export CORE_AREA = 20 20 1180 980
else ifeq ($(SYN_TOP),ipk_host)
export DIE_AREA  = 0 0 1200 1200
export CORE_AREA = 20 20 1180 1180
else ifeq ($(SYN_TOP),ipk_dma)
export DIE_AREA  = 0 0 1550 1200
export CORE_AREA = 20 20 1530 1180
else ifeq ($(SYN_TOP),ipk_sched)
export DIE_AREA  = 0 0 1200 1200
export CORE_AREA = 20 20 1180 1180
else ifeq ($(SYN_TOP),ipk_seq)
export DIE_AREA  = 0 0 900 900
export CORE_AREA = 20 20 880 880
else
export CORE_UTILIZATION = 45
endif

# With the setup uncertainty applied to hold as well and a repair margin of 0.2 ns on
# top, hold repair reached its limit of buffers (a fifth of the cells) on the entropy
# intake, so we repair to 0.05 ns and sign off at zero.
export HOLD_SLACK_MARGIN = 0.05

# The key slot RAM wants 0.26 ns of hold on its address and data pins at the fast corner,
# and detailed routing took 0.13 ns from the repaired margin of the paths into it, which
# then failed hold by 0.08 ns, so ipk_keys repairs to 0.2 ns. ipk_dma passes with 0.05 ns.
ifeq ($(SYN_TOP),ipk_keys)
export HOLD_SLACK_MARGIN = 0.2
endif

# Layout figures for the report
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/signoff.tcl

# Reduced core and core units
include $(SYN_DIR)/config_core.mk
