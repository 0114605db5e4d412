# make synth: stock OpenROAD flow synthesis of one core and of the top level with the
# cores as boxes, then pre-placement timing at the slow corner. The two runs are
# independent, so make -j2 synth runs them side by side.
SYN_WORK ?= $(abspath $(BUILD))/syn
SYN_THREADS ?= 2
SYN_PATHS ?= 10
SYN_TOPS := ipk_core ipk_top
SYN_CONFIG := $(abspath syn/config.mk)
SYN_PLATFORM = $(FLOW_HOME)/platforms/ihp-sg13g2
SYN_SRAM = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
include syn/macros.mk
SYN_SLOW_LIBS = $(SYN_PLATFORM)/lib/sg13g2_stdcell_slow_1p08V_125C.lib \
  $(foreach m,$(SRAM_MACROS),$(SYN_SRAM)/lib/$(m)_slow_1p08V_125C.lib)
SYN_LEFS = $(SYN_PLATFORM)/lef/sg13g2_tech.lef $(SYN_PLATFORM)/lef/sg13g2_stdcell.lef \
  $(foreach m,$(SRAM_MACROS),$(SYN_SRAM)/lef/$(m).lef)

# Yosys's abc hangs when TERM is unset or dumb or TMPDIR is long, so the flow gets both.

# The flow stops at the netlist: its database step needs a LEF view of every box.
# For the same reason OpenROAD cannot load ipk_top with its core boxes, so the top
# is timed by OpenSTA alone, without the buffering that repair_design gives the core.
syn_netlist = $(SYN_WORK)/$(1)/results/ihp-sg13g2/$(1)/base/1_2_yosys.v
SYN_STA_ipk_core = openroad -no_splash -threads $(SYN_THREADS) -exit
SYN_STA_ipk_top = sta -no_splash -exit

.PHONY: synth $(addprefix synth-,$(SYN_TOPS)) synth-check

synth-check:
	@test -d "$(FLOW_HOME)" && test -d "$(PDK_ROOT)" || (echo "FLOW_HOME and PDK_ROOT must name the flow and the PDK"; false)

synth: $(addprefix synth-,$(SYN_TOPS))
	@python3 syn/report.py $(SYN_WORK) $(SYN_TOPS) > $(SYN_WORK)/report.txt \
	  || { cat $(SYN_WORK)/report.txt; exit 1; }
	@cat $(SYN_WORK)/report.txt

$(addprefix synth-,$(SYN_TOPS)): synth-%: synth-check
	@rm -rf $(SYN_WORK)/$* $(SYN_WORK)/$*.log $(SYN_WORK)/$*.sta
	@mkdir -p $(SYN_WORK)
	@echo "synthesis of $*"
	@TERM=xterm TMPDIR=/tmp $(MAKE) --no-print-directory -j1 -C $(FLOW_HOME) DESIGN_CONFIG=$(SYN_CONFIG) SYN_TOP=$* \
	  WORK_HOME=$(SYN_WORK)/$* NUM_CORES=$(SYN_THREADS) $(call syn_netlist,$*) > $(SYN_WORK)/$*.log 2>&1 \
	  || { tail -30 $(SYN_WORK)/$*.log; exit 1; }
	@echo "timing of $*"
	@STA_LEFS="$(SYN_LEFS)" STA_LIBS="$(SYN_SLOW_LIBS)" STA_TOP=$* STA_PATHS=$(SYN_PATHS) \
	  STA_NETLIST=$(call syn_netlist,$*) STA_SDC=$(abspath syn/constraint.sdc) STA_RC=$(SYN_PLATFORM)/setRC.tcl \
	  $(SYN_STA_$*) syn/sta.tcl > $(SYN_WORK)/$*.sta 2>&1 \
	  || { tail -30 $(SYN_WORK)/$*.sta; exit 1; }

# make pnr: the flow to the end (route and finish) on each top-level unit laid out
# as its own top, one block after another, then the layout report.
PNR_WORK ?= $(abspath $(BUILD))/pnr
PNR_THREADS ?= 2
PNR_BLOCKS := ipk_rng ipk_keys ipk_host ipk_dma ipk_sched

.PHONY: $(addprefix pnr-,$(PNR_BLOCKS)) pnr-report

# One layout at a time whatever -j says, so a failed block does not stop the rest
pnr:
	@status=0; for block in $(PNR_BLOCKS); do $(MAKE) --no-print-directory pnr-$$block || status=1; done; \
	  $(MAKE) --no-print-directory pnr-report || status=1; exit $$status

pnr-report:
	@python3 syn/report.py --layout $(PNR_WORK) $(PNR_BLOCKS) > $(PNR_WORK)/report.txt \
	  || { cat $(PNR_WORK)/report.txt; exit 1; }
	@cat $(PNR_WORK)/report.txt

$(addprefix pnr-,$(PNR_BLOCKS)): pnr-%: synth-check
	@rm -rf $(PNR_WORK)/$* $(PNR_WORK)/$*.log
	@mkdir -p $(PNR_WORK)
	@echo "layout of $*"
	@TERM=xterm TMPDIR=/tmp $(MAKE) --no-print-directory -j1 -C $(FLOW_HOME) DESIGN_CONFIG=$(SYN_CONFIG) SYN_TOP=$* \
	  WORK_HOME=$(PNR_WORK)/$* NUM_CORES=$(PNR_THREADS) finish > $(PNR_WORK)/$*.log 2>&1 \
	  || { tail -30 $(PNR_WORK)/$*.log; exit 1; }
	@python3 syn/report.py --layout $(PNR_WORK) $*
