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
# OpenROAD needs a module for every instance, so for timing the core boxes of ipk_top
# become instances of an empty ipk_core, whose ports come from the idle core box of
# the netlist checks.
syn_netlist = $(SYN_WORK)/$(1)/results/ihp-sg13g2/$(1)/base/1_2_yosys.v
SYN_STA = openroad -no_splash -threads $(SYN_THREADS) -exit
SYN_EMPTY_CORE = read_verilog -lib dv/gate/ipk_core_box.v; write_verilog -noattr -blackboxes
syn_boxes = $(YOSYS) -q -l $(SYN_WORK)/$(1)/boxed.log -p '$(call GATE_BOXED,$(1)); \
  write_verilog -noattr $(SYN_WORK)/$(1)/boxed.v; design -reset; $(SYN_EMPTY_CORE) $(SYN_WORK)/$(1)/core_box.v'
sta_netlists = $(if $(filter ipk_top%,$(1)),$(SYN_WORK)/$(1)/core_box.v $(SYN_WORK)/$(1)/boxed.v,$(call syn_netlist,$(1)))

# ipk_top_reduced is ipk_top at GATE_CORES cores and GATE_RINGS rings for the netlist
# checks, synthesized on demand and not part of make synth
GATE_CORES := 1
GATE_RINGS := 4

.PHONY: synth $(addprefix synth-,$(SYN_TOPS) ipk_top_reduced) synth-check

synth-check:
	@test -d "$(FLOW_HOME)" && test -d "$(PDK_ROOT)" || (echo "FLOW_HOME and PDK_ROOT must name the flow and the PDK"; false)

synth: $(addprefix synth-,$(SYN_TOPS))
	@python3 syn/report.py $(SYN_WORK) $(SYN_TOPS) > $(SYN_WORK)/report.txt \
	  || { cat $(SYN_WORK)/report.txt; exit 1; }
	@cat $(SYN_WORK)/report.txt

$(addprefix synth-,$(SYN_TOPS) ipk_top_reduced): synth-%: synth-check
	@rm -rf $(SYN_WORK)/$* $(SYN_WORK)/$*.log $(SYN_WORK)/$*.sta
	@mkdir -p $(SYN_WORK)
	@echo "synthesis of $*"
	@TERM=xterm TMPDIR=/tmp $(MAKE) --no-print-directory -j1 -C $(FLOW_HOME) DESIGN_CONFIG=$(SYN_CONFIG) SYN_TOP=$* \
	  GATE_CORES=$(GATE_CORES) GATE_RINGS=$(GATE_RINGS) \
	  WORK_HOME=$(SYN_WORK)/$* NUM_CORES=$(SYN_THREADS) $(call syn_netlist,$*) > $(SYN_WORK)/$*.log 2>&1 \
	  || { tail -30 $(SYN_WORK)/$*.log; exit 1; }
	@echo "timing of $*"
	@$(if $(filter ipk_top%,$*),$(call syn_boxes,$*))
	@STA_LEFS="$(SYN_LEFS)" STA_LIBS="$(SYN_SLOW_LIBS)" STA_TOP=$(patsubst %_reduced,%,$*) STA_PATHS=$(SYN_PATHS) \
	  STA_NETLIST="$(call sta_netlists,$*)" STA_SDC=$(abspath syn/constraint.sdc) STA_RC=$(SYN_PLATFORM)/setRC.tcl \
	  $(SYN_STA) syn/sta.tcl > $(SYN_WORK)/$*.sta 2>&1 \
	  || { tail -30 $(SYN_WORK)/$*.sta; exit 1; }

# make reset-timing: recovery and removal of the reset release on an estimated reset
# tree. Each core box of the netlist of make synth-ipk_top is filled with the reset
# tree of the core netlist of make synth-$(RESET_CORE), every sink is placed in a die
# of the area of the whole block, and the net is buffered as a clock tree. The
# netlists are taken as they are, so a full-size core netlist can be timed where it
# was synthesized.
RESET_WORK ?= $(SYN_WORK)/reset
RESET_CORE ?= ipk_core
SYN_FAST_LIBS = $(SYN_PLATFORM)/lib/sg13g2_stdcell_fast_1p32V_m40C.lib \
  $(foreach m,$(SRAM_MACROS),$(SYN_SRAM)/lib/$(m)_fast_1p32V_m55C.lib)
RESET_ENV = RESET_LEFS="$(SYN_LEFS)" RESET_LIBS_SLOW="$(SYN_SLOW_LIBS)" RESET_LIBS_FAST="$(SYN_FAST_LIBS)" \
  RESET_CORE_AREA=$(RESET_WORK)/core_area RESET_CORE_TREE=$(RESET_WORK)/core_tree.v

.PHONY: reset-timing

reset-timing: synth-check
	@for netlist in $(call syn_netlist,ipk_top) $(call syn_netlist,$(RESET_CORE)); do \
	  test -f $$netlist || { echo "$$netlist is missing"; exit 1; }; done
	@rm -rf $(RESET_WORK)
	@mkdir -p $(RESET_WORK)
	@echo "reset tree of $(RESET_CORE)"
	@$(RESET_ENV) RESET_STAGE=core RESET_NETLISTS=$(call syn_netlist,$(RESET_CORE)) RESET_DESIGN=ipk_core \
	  $(SYN_STA) syn/reset.tcl > $(RESET_WORK)/core.log 2>&1 || { tail -30 $(RESET_WORK)/core.log; exit 1; }
	@echo "reset release of ipk_top"
	@$(YOSYS) -q -l $(RESET_WORK)/boxed.log -p '$(call GATE_BOXED,ipk_top); write_verilog -noattr $(RESET_WORK)/boxed.v'
	@cores=$$(grep -cE '^\s*ipk_core\s' $(RESET_WORK)/boxed.v); \
	  $(RESET_ENV) RESET_STAGE=top RESET_NETLISTS="$(RESET_WORK)/core_tree.v $(RESET_WORK)/boxed.v" RESET_DESIGN=ipk_top \
	  RESET_CORES=$$cores RESET_SDC=$(abspath syn/constraint.sdc) RESET_RC=$(SYN_PLATFORM)/setRC.tcl \
	  $(SYN_STA) syn/reset.tcl > $(RESET_WORK)/top.log 2>&1 || { tail -30 $(RESET_WORK)/top.log; exit 1; }
	@python3 syn/report.py --reset $(RESET_WORK)/top.log $(RESET_CORE) > $(RESET_WORK)/report.txt \
	  || { cat $(RESET_WORK)/report.txt; exit 1; }
	@cat $(RESET_WORK)/report.txt

# make pnr: the flow to the end (route and finish) on each top-level unit laid out
# as its own top, one block after another, then the layout report.
PNR_WORK ?= $(abspath $(BUILD))/pnr
PNR_THREADS ?= 2
PNR_BLOCKS := ipk_rng ipk_keys ipk_host ipk_dma ipk_sched ipk_seq ipk_chk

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

# make netlist-x, netlist-x-reduced and netlist-test: the top-level netlist in simulation.
# netlist-x starts the netlist of make synth-ipk_top from X in Icarus, with the PDK's cell
# models and an idle box for each core, and netlist-x-reduced does the same for
# ipk_top_reduced. netlist-test gives ipk_top_reduced Yosys's functions of the Liberty cells
# and the core's RTL, and runs it under the top-level harness in Verilator.
GATE_WORK ?= $(abspath $(BUILD))/gate
GATE_CELLS = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
GATE_RAMS = $(foreach m,$(SRAM_MACROS),$(SYN_SRAM)/verilog/$(m).v) \
  $(SYN_SRAM)/verilog/RM_IHPSG13_1P_core_behavioral_bm_bist.v \
  $(SYN_SRAM)/verilog/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v
GATE_RAM_LIBS = $(foreach m,$(SRAM_MACROS),$(SYN_SRAM)/lib/$(m)_typ_1p20V_25C.lib)
GATE_SIM := $(GATE_WORK)/test/Vipk_top_gate
GATE_BOXED = read_liberty -lib $(SYN_SLOW_LIBS); read_verilog $(call syn_netlist,$(1)); \
  chtype -set ipk_core t:ipk_core$$*
# Each flop cell comes out of flatten with its own inverter on the reset, and Verilator
# makes a trigger of every such net, so opt_merge joins them. The 9,580 flops of
# ipk_top_reduced then share 33 sensitivity lists instead of having one each.
GATE_FUNCTIONS = read_liberty -ignore_miss_func $(SYN_PLATFORM)/lib/sg13g2_stdcell_typ_1p20V_25C.lib; \
  read_liberty -lib $(GATE_RAM_LIBS); read_verilog $(call syn_netlist,$(1)); \
  chtype -set ipk_core t:ipk_core$$*; hierarchy -top ipk_top; flatten; opt_merge; opt_clean

.PHONY: netlist-x netlist-x-reduced netlist-test

# The reduced top is synthesized when the top-level RTL changes. The cores are boxes in it.
$(call syn_netlist,ipk_top_reduced): rtl/ipk_top.f $(filter-out rtl/core/%,$(TOP_RTL)) rtl/core/ipk_core.sv syn/config.mk
	$(MAKE) --no-print-directory synth-ipk_top_reduced

# $(1) the synthesized top, $(2) the target. Icarus's warnings about the cells' timing
# paths are kept in the build log.
define gate_reset_rules
$(GATE_WORK)/$(1)/top_boxed.v: $(call syn_netlist,$(1))
	@mkdir -p $(GATE_WORK)/$(1)
	$(YOSYS) -q -l $(GATE_WORK)/$(1)/top_boxed.log -p '$$(call GATE_BOXED,$(1)); write_verilog -noattr $$@'

$(2): $(GATE_WORK)/$(1)/top_boxed.v
	iverilog -g2005 -DFUNCTIONAL -s tb_reset_x -o $(GATE_WORK)/$(1)/reset_x.vvp dv/gate/tb_reset_x.v $$< \
	  dv/gate/ipk_core_box.v $(GATE_CELLS)/sg13g2_stdcell.v $(GATE_CELLS)/sg13g2_udp.v $(GATE_RAMS) \
	  2> $(GATE_WORK)/$(1)/reset_x_build.log
	vvp -n $(GATE_WORK)/$(1)/reset_x.vvp > $(GATE_WORK)/$(1)/reset_x.log
	python3 dv/gate/check_reset_x.py $(GATE_WORK)/$(1)/reset_x.log
endef
$(eval $(call gate_reset_rules,ipk_top,netlist-x))
$(eval $(call gate_reset_rules,ipk_top_reduced,netlist-x-reduced))

$(GATE_WORK)/top_cells.v: $(call syn_netlist,ipk_top_reduced)
	@mkdir -p $(GATE_WORK)
	$(YOSYS) -q -l $(GATE_WORK)/top_cells.log -p '$(call GATE_FUNCTIONS,ipk_top_reduced); write_verilog -noattr $@'

# Light optimization in Verilator and in the C++ compiler keeps the build to minutes,
# and the two jobs of the test still run in well under a minute
GATE_OPT ?= -O1

$(GATE_SIM): $(GATE_WORK)/top_cells.v dv/gate/test_gate.cc $(TOP_HEADERS) $(MODEL_LIB) $(TOP_RTL)
	$(VERILATOR) --cc --exe --build -O1 -Wno-fatal -Wno-lint -Wno-style -DFUNCTIONAL \
	  -Irtl rtl/lint/waivers.vlt $< -f rtl/ipk_core.f $(GATE_RAMS) --top-module ipk_top \
	  -Mdir $(GATE_WORK)/test -o Vipk_top_gate -j $(JOBS) \
	  -MAKEFLAGS "OPT_FAST=$(GATE_OPT) OPT_SLOW=$(GATE_OPT) OPT_GLOBAL=$(GATE_OPT)" \
	  -CFLAGS "$(subst -O2,,$(subst -Idv,-I$(CURDIR)/dv,$(subst -Iinclude,-I$(CURDIR)/include,$(TOP_CXXFLAGS))))" \
	  -LDFLAGS "$(abspath $(MODEL_LIB)) -lcrypto" dv/gate/test_gate.cc

netlist-test: $(GATE_SIM)
	$(GATE_SIM) +seed=160 +cores=$(GATE_CORES) +rings=$(GATE_RINGS) +verilator+rand+reset+2 > $(GATE_WORK)/test.log 2>&1; \
	  status=$$?; tail -3 $(GATE_WORK)/test.log; exit $$status

# Reduced core: synthesis, unit layouts and netlist checks
include syn/core.mk
