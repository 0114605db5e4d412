# Register and control-signal lists of the elaborated ipk_top, read by the activity trace,
# the control-trace hash and the difference-of-means test
SCA_BUILD := $(BUILD)/sca
SCA_REGISTERS := $(SCA_BUILD)/registers.tsv
SCA_CONTROL := $(SCA_BUILD)/control.tsv
SCA_VLT := $(SCA_BUILD)/trace_public.vlt
SCA_TOP_RTL := $(filter %.sv %.svh %.v,$(shell cat rtl/ipk_top.f 2>/dev/null))
SCA_REGISTER_CELLS := t:$$dff t:$$dffe t:$$adff t:$$adffe t:$$aldff t:$$aldffe t:$$sdff t:$$sdffe t:$$sdffce \
  t:$$dffsr t:$$dffsre t:$$dlatch t:$$adlatch t:$$dlatchsr t:$$memwr t:$$memwr_v2

# Every cell but the registers is dropped before the netlist is written, to keep it small
define sca_netlist
	@mkdir -p $(dir $(2))
	$(YOSYS) -q -l $(2:.json=.log) -p 'read_slang $(1) --top $(3); hierarchy -top $(3); proc; \
	  select -set registers $(SCA_REGISTER_CELLS); delete t:* @registers %d; write_json -noscopeinfo $(2)'
endef

$(SCA_BUILD)/netlist.json: rtl/ipk_top.f $(SCA_TOP_RTL)
	$(call sca_netlist,-f rtl/ipk_top.f,$@,ipk_top)

# Only the types and ports are read here; lint warnings are make lint's business
$(SCA_BUILD)/json/Vipk_top.tree.json: rtl/ipk_top.f $(SCA_TOP_RTL)
	@mkdir -p $(SCA_BUILD)/json
	$(VERILATOR) --json-only -Wno-fatal -Irtl rtl/lint/waivers.vlt -f rtl/ipk_top.f --top-module ipk_top -Mdir $(SCA_BUILD)/json

$(SCA_REGISTERS): $(SCA_BUILD)/netlist.json $(SCA_BUILD)/json/Vipk_top.tree.json dv/sca/trace_signals.py
	python3 dv/sca/trace_signals.py --netlist $< --tree $(SCA_BUILD)/json/Vipk_top.tree.json \
	  --registers-out $@.new --control-out $(SCA_CONTROL).new --vlt-out $(SCA_VLT).new
	mv $(SCA_VLT).new $(SCA_VLT)
	mv $(SCA_CONTROL).new $(SCA_CONTROL)
	mv $@.new $@

$(SCA_CONTROL) $(SCA_VLT): $(SCA_REGISTERS)

# Register list of the probe design of test-top-activity-trace
$(SCA_BUILD)/probe/netlist.json: dv/top/trace_probe.sv
	$(call sca_netlist,dv/top/trace_probe.sv,$@,trace_probe)

$(SCA_BUILD)/probe/registers.tsv: $(SCA_BUILD)/probe/netlist.json dv/sca/trace_signals.py
	python3 dv/sca/trace_signals.py --netlist $< --top trace_probe --registers-out $@

# The difference-of-means test against a copy of the tree with the leak of
# dv/sca/planted_leak.patch (deliberate test bugs, listed in dv/sca/planted_bugs.tsv). It builds a
# second trace model, so it runs under make signoff.
SIGNOFF_TESTS += test-top-dom-planted

# The patch must still apply to the RTL, or the two planted runs of make signoff fail late
TESTS += test-sca-planted-applies
SCA_PATCH_CHECK := sh -c 'if patch -p1 --dry-run --force < dv/sca/planted_leak.patch; \
  then echo "1 passed, 0 failed"; else echo "0 passed, 1 failed"; exit 1; fi'
test-sca-planted-applies:
	$(call run_top_test,$@,$(SCA_PATCH_CHECK))
SCA_PLANTED := $(abspath $(SCA_BUILD)/planted)
SCA_COPY := $(SCA_PLANTED)/tree
# The copy builds inside its own tree, so that its compile lines match the main build's
# relative to the working folder and ccache can reuse the unchanged objects
SCA_COPY_BUILD := $(SCA_COPY)/build
SCA_COPY_SIM := $(SCA_COPY_BUILD)/top/trace/Vipk_top_trace

.PHONY: test-top-dom-planted sca-planted-tree test-sca-planted-applies

sca-planted-tree:
	@test -f dv/sca/planted_leak.patch || (echo "dv/sca/planted_leak.patch is missing"; false)
	rm -rf $(SCA_COPY)
	mkdir -p $(SCA_COPY)
	cp -r Makefile rtl ucode scripts dv include formal syn $(SCA_COPY)
	cd $(SCA_COPY) && patch -p1 --no-backup-if-mismatch < dv/sca/planted_leak.patch
	if grep -q '^+++ b/ucode/' dv/sca/planted_leak.patch; then $(MAKE) --no-print-directory -C $(SCA_COPY) ucode; fi

test-top-dom-planted:
	@mkdir -p $(BUILD)/results
	@rm -f $(BUILD)/results/$@.pass
	( $(MAKE) --no-print-directory sca-planted-tree \
	  && $(MAKE) --no-print-directory -C $(SCA_COPY) BUILD=$(SCA_COPY_BUILD) JOBS=$(JOBS) $(SCA_COPY_SIM) \
	     $(SCA_COPY_BUILD)/sca/control.tsv \
	  && $(SCA_COPY_SIM) +test=dom +seed=141 +curves=p256 +expect=leak +verilator+rand+reset+2 \
	     +registers=$(SCA_COPY_BUILD)/sca/registers.tsv +control=$(SCA_COPY_BUILD)/sca/control.tsv \
	  || echo "0 passed, 1 failed" ) > $(BUILD)/results/$@.log 2>&1; \
	  tail -1 $(BUILD)/results/$@.log; tail -1 $(BUILD)/results/$@.log | grep -q " 0 failed$$" \
	  && touch $(BUILD)/results/$@.pass
