# Reduced core: synthesis, layout of its units and the netlist checks, all outside CI.
# CORE_WORDS is the word count of the package copy. Three is the smallest at which the
# multiplier's accumulator elaborates, as it needs more product words than saved words.
CORE_WORDS ?= 3
CORE_PACKAGE = $(SYN_WORK)/package/ipk_pkg_w$(CORE_WORDS).sv

# Exactly one max_words line must change, so a reformatted package fails here
$(CORE_PACKAGE): rtl/ipk_pkg.sv
	@mkdir -p $(dir $@)
	sed -E 's/^(\s*max_words:\s*)[0-9]+,$$/\1$(CORE_WORDS),/' $< > $@.tmp
	test "$$(diff $< $@.tmp | grep -c '^>')" = 1 && grep -qE '^\s*max_words:\s*$(CORE_WORDS),$$' $@.tmp
	mv $@.tmp $@

# Units laid out at reduced size. The register file and the ALU take their size through
# Cfg (syn/config_core.mk), the others through the package copy.
PNR_CORE_BLOCKS := ipk_rf_reduced ipk_alu_reduced ipk_mul_acc_reduced ipk_proto_scalar_reduced \
  ipk_mul_out_reduced ipk_proto_setup_reduced
CORE_PACKAGE_USERS := ipk_core_reduced ipk_mul_acc_reduced ipk_proto_scalar_reduced ipk_mul_out_reduced \
  ipk_proto_setup_reduced
core_package_of = $(if $(filter $(1),$(CORE_PACKAGE_USERS)),$(CORE_PACKAGE))

CORE_SYN_TOPS := ipk_core_reduced $(PNR_CORE_BLOCKS)

.PHONY: $(addprefix synth-,$(CORE_SYN_TOPS)) pnr-core pnr-core-report $(addprefix pnr-,$(PNR_CORE_BLOCKS))

# Synthesis and pre-placement timing of the reduced core or of one of its laid-out units
$(addprefix synth-,$(CORE_SYN_TOPS)): synth-%: synth-check $(CORE_PACKAGE)
	@rm -rf $(SYN_WORK)/$* $(SYN_WORK)/$*.log $(SYN_WORK)/$*.sta
	@mkdir -p $(SYN_WORK)
	@echo "synthesis of $*"
	@TERM=xterm TMPDIR=/tmp $(MAKE) --no-print-directory -j1 -C $(FLOW_HOME) DESIGN_CONFIG=$(SYN_CONFIG) \
	  SYN_TOP=$* CORE_PACKAGE=$(call core_package_of,$*) WORK_HOME=$(SYN_WORK)/$* \
	  NUM_CORES=$(SYN_THREADS) $(call syn_netlist,$*) > $(SYN_WORK)/$*.log 2>&1 \
	  || { tail -30 $(SYN_WORK)/$*.log; exit 1; }
	@echo "timing of $*"
	@STA_LEFS="$(SYN_LEFS)" STA_LIBS="$(SYN_SLOW_LIBS)" STA_TOP=$(patsubst %_reduced,%,$*) STA_PATHS=$(SYN_PATHS) \
	  STA_NETLIST=$(call syn_netlist,$*) STA_SDC=$(abspath syn/constraint.sdc) \
	  STA_RC=$(SYN_PLATFORM)/setRC.tcl $(SYN_STA) syn/sta.tcl > $(SYN_WORK)/$*.sta 2>&1 \
	  || { tail -30 $(SYN_WORK)/$*.sta; exit 1; }

# One layout at a time, as in make pnr
pnr-core:
	@status=0; for block in $(PNR_CORE_BLOCKS); do $(MAKE) --no-print-directory pnr-$$block || status=1; done; \
	  $(MAKE) --no-print-directory pnr-core-report || status=1; exit $$status

pnr-core-report:
	@python3 syn/report.py --layout $(PNR_WORK) $(PNR_CORE_BLOCKS) > $(PNR_WORK)/core_report.txt \
	  || { cat $(PNR_WORK)/core_report.txt; exit 1; }
	@cat $(PNR_WORK)/core_report.txt

$(addprefix pnr-,$(PNR_CORE_BLOCKS)): pnr-%: synth-check $(CORE_PACKAGE)
	@rm -rf $(PNR_WORK)/$* $(PNR_WORK)/$*.log
	@mkdir -p $(PNR_WORK)
	@echo "layout of $*"
	@TERM=xterm TMPDIR=/tmp $(MAKE) --no-print-directory -j1 -C $(FLOW_HOME) DESIGN_CONFIG=$(SYN_CONFIG) SYN_TOP=$* \
	  CORE_PACKAGE=$(call core_package_of,$*) WORK_HOME=$(PNR_WORK)/$* NUM_CORES=$(PNR_THREADS) finish \
	  > $(PNR_WORK)/$*.log 2>&1 || { tail -30 $(PNR_WORK)/$*.log; exit 1; }
	@python3 syn/report.py --layout $(PNR_WORK) $*

# make netlist-core-x and netlist-core-test: the netlist of make synth-ipk_core_reduced in
# simulation. netlist-core-x starts it from X in Icarus with the PDK's cell models, as
# netlist-x does for the top. netlist-core-test gives it Yosys's functions of the Liberty
# cells and runs one point multiplication and two verifications on loaded secp128r1 in
# Verilator under tb_core, with OpenSSL's results as the expected values.
CORE_GATE_WORK = $(GATE_WORK)/core
CORE_NETLIST = $(call syn_netlist,ipk_core_reduced)
CORE_CONTROLS = dispatch_ready_o bank_free_o_1 bank_free_o_0 release_ready_o kill_ready_o \
  stage_wr_ready_o stage_rd_ready_o stage_rd_data_valid_o done_valid_o key_req_valid_o \
  rng_ready_o busy_o row_issue_o row_dummy_o
CORE_GATE_SIM = $(CORE_GATE_WORK)/test/Vtb_core

.PHONY: netlist-core-x netlist-core-test

# The core is synthesized again when its RTL is newer than the netlist
$(CORE_NETLIST): $(shell cat rtl/ipk_core.f)
	$(MAKE) --no-print-directory synth-ipk_core_reduced

netlist-core-x: $(CORE_NETLIST)
	@mkdir -p $(CORE_GATE_WORK)
	iverilog -g2005 -DFUNCTIONAL -s tb_core_reset_x -o $(CORE_GATE_WORK)/reset_x.vvp dv/gate/tb_core_reset_x.v \
	  $(CORE_NETLIST) $(GATE_CELLS)/sg13g2_stdcell.v $(GATE_CELLS)/sg13g2_udp.v $(GATE_RAMS) \
	  2> $(CORE_GATE_WORK)/reset_x_build.log
	vvp -n $(CORE_GATE_WORK)/reset_x.vvp > $(CORE_GATE_WORK)/reset_x.log
	python3 dv/gate/check_reset_x.py $(CORE_GATE_WORK)/reset_x.log $(CORE_CONTROLS)

# The clock gate cells stay instances, because their Liberty cell has no function
CORE_FUNCTIONS = read_liberty -ignore_miss_func $(SYN_PLATFORM)/lib/sg13g2_stdcell_typ_1p20V_25C.lib; \
  read_liberty -lib $(GATE_RAM_LIBS); read_verilog $(CORE_NETLIST); hierarchy -top ipk_core; flatten; \
  opt_merge; opt_clean

$(CORE_GATE_WORK)/core_cells.v: $(CORE_NETLIST)
	@mkdir -p $(CORE_GATE_WORK)
	$(YOSYS) -q -l $(CORE_GATE_WORK)/core_cells.log -p '$(CORE_FUNCTIONS); write_verilog -noattr $@'

# Verilator writes about 200 MB of C++ for the core. Merged into one file a job, as it does
# by default, each file took gcc over five minutes and 1.7 GB before we stopped it, so the
# files are compiled one by one, and the code that runs once without optimization.
$(CORE_GATE_SIM): $(CORE_GATE_WORK)/core_cells.v $(CORE_PACKAGE) dv/core/tb_core.sv dv/gate/core_gate_test.cc \
  dv/gate/sg13g2_lgcp_1.v
	$(VERILATOR) --cc --exe --build -O1 -Wno-fatal -Wno-lint -Wno-style -DFUNCTIONAL --x-initial unique \
	  $(CORE_PACKAGE) dv/core/tb_core.sv $< dv/gate/sg13g2_lgcp_1.v $(GATE_RAMS) --top-module tb_core \
	  -Mdir $(CORE_GATE_WORK)/test -j $(JOBS) --output-groups 0 \
	  -MAKEFLAGS "OPT_FAST=$(GATE_OPT) OPT_SLOW=-O0 OPT_GLOBAL=$(GATE_OPT)" \
	  -CFLAGS "$(CORE_CFLAGS)" -LDFLAGS "$(CORE_LIBS)" dv/gate/core_gate_test.cc \
	  > $(CORE_GATE_WORK)/build.log 2>&1 || { tail -30 $(CORE_GATE_WORK)/build.log; exit 1; }

netlist-core-test: $(CORE_GATE_SIM)
	$(CORE_GATE_SIM) +verilator+rand+reset+2 +verilator+seed+5 > $(CORE_GATE_WORK)/test.log 2>&1; \
	  status=$$?; tail -8 $(CORE_GATE_WORK)/test.log; exit $$status

# The same test on the core's RTL at the same size, so that a failure of the netlist can be
# told from one of the reduced configuration. The accumulator's row placement lists word
# offsets 7 and 8, and at fewer than five words its offset has three bits, so offset 8 wraps
# to 0 and Verilator's unique-case check fires, while both items give the same value. The
# case check is therefore left out here.
CORE_RTL_SIM = $(CORE_GATE_WORK)/rtl/Vtb_core

.PHONY: netlist-core-rtl

$(CORE_RTL_SIM): $(shell cat rtl/ipk_core.f) $(CORE_PACKAGE) dv/core/tb_core.sv dv/gate/core_gate_test.cc
	@mkdir -p $(CORE_GATE_WORK)
	$(VERILATOR) --cc --exe --build --assert --no-assert-case -Wno-fatal -O2 --x-initial unique -Irtl \
	  rtl/lint/waivers.vlt $(CORE_PACKAGE) $(filter-out rtl/ipk_pkg.sv,$(shell cat rtl/ipk_core.f)) \
	  dv/core/tb_core.sv --top-module tb_core -Mdir $(CORE_GATE_WORK)/rtl --build-jobs $(JOBS) \
	  -CFLAGS "$(CORE_CFLAGS)" $(call sim_opt,-O2) -LDFLAGS "$(CORE_LIBS)" dv/gate/core_gate_test.cc \
	  > $(CORE_GATE_WORK)/rtl_build.log 2>&1 || { tail -30 $(CORE_GATE_WORK)/rtl_build.log; exit 1; }

netlist-core-rtl: $(CORE_RTL_SIM)
	$(CORE_RTL_SIM) +verilator+rand+reset+2 +verilator+seed+5 > $(CORE_GATE_WORK)/rtl_test.log 2>&1; \
	  status=$$?; tail -8 $(CORE_GATE_WORK)/rtl_test.log; exit $$status
