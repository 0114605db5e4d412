# Key-independence miter: the inductive proof with its reach check, the same property in
# simulation, and the planted leak that the miter must find
SBY ?= sby
KEYIND := $(BUILD)/keyind
KEYIND_DIR := formal/keyind

# The whole core
KEYIND_RTL = $(shell cat rtl/ipk_core.f)
KEYIND_OWN := $(addprefix $(KEYIND_DIR)/,ipk_keyind_pkg.sv ipk_keyind_core.sv ipk_keyind_miter.sv)

.PHONY: formal formal-keyind formal-keyind-reach formal-keyind-sim formal-keyind-planted

# The reach check and the planted leak each elaborate the miter again, so they run under make
# signoff with a result file
FORMAL_TARGETS += formal-keyind formal-keyind-sim
SIGNOFF_TESTS += formal-keyind-reach formal-keyind-planted

# $(1) run folder, $(2) tree holding rtl/ and formal/, $(3) SymbiYosys task, which elaborates
# the miter and places the cut points itself
define keyind_run
	rm -rf $(1)
	mkdir -p $(1)
	for file in $(KEYIND_RTL) $(KEYIND_OWN); do echo "$(abspath $(2))/$$file"; done > $(1)/keyind.f
	cp $(KEYIND_DIR)/keyind.sby $(KEYIND_DIR)/keyind_cut.ys $(1)/
	cd $(1) && $(SBY) -f keyind.sby $(3) > sby.log 2>&1; grep 'DONE' $(abspath $(1))/sby.log || true
endef

# Proof and its reach check. Anything but PASS is a failure.
formal-keyind:
	$(call keyind_run,$(KEYIND)/proof,.,prove)
	grep -q '^PASS' $(KEYIND)/proof/keyind_prove/status

formal-keyind-reach:
	@mkdir -p $(BUILD)/results
	@rm -f $(BUILD)/results/$@.pass
	$(call keyind_run,$(KEYIND)/reach,.,reach)
	cp $(KEYIND)/reach/sby.log $(BUILD)/results/$@.log
	grep -q '^PASS' $(KEYIND)/reach/keyind_reach/status && touch $(BUILD)/results/$@.pass

# The same property as concurrent SVA in Verilator, on whole secret jobs with no cut. It runs
# under make formal beside make test, which clears the results folder when it starts, so its
# log and pass file stay in its own folder.
formal-keyind-sim:
	@rm -rf $(KEYIND)/sim/result.log $(KEYIND)/sim/result.pass
	@mkdir -p $(KEYIND)/sim
	@$(VERILATOR) --binary --assert --timing -Wall -Wno-fatal -O2 --build-jobs 2 -Irtl --x-initial unique \
	  -Mdir $(KEYIND)/sim/obj -CFLAGS "-std=c++17 -Wno-deprecated-declarations" -LDFLAGS -lcrypto $(call sim_opt,-O1) \
	  $(KEYIND_RTL) $(KEYIND_OWN) $(KEYIND_DIR)/ipk_keyind_tb.sv $(KEYIND_DIR)/keyind_dpi.cc \
	  --top-module ipk_keyind_tb > $(KEYIND)/sim/result.log 2>&1 \
	  && $(KEYIND)/sim/obj/Vipk_keyind_tb +verilator+rand+reset+2 +verilator+seed+1 +verilator+quiet >> $(KEYIND)/sim/result.log 2>&1 \
	  && tail -1 $(KEYIND)/sim/result.log | grep -q " 0 failed$$" \
	  && touch $(KEYIND)/sim/result.pass || (tail -30 $(KEYIND)/sim/result.log; false)

# The planted leak of the side-channel test, on a copy of the tree. Passes only when the
# proof fails there with a counterexample trace.
formal-keyind-planted:
	@mkdir -p $(BUILD)/results
	@rm -f $(BUILD)/results/$@.pass
	rm -rf $(KEYIND)/planted
	mkdir -p $(KEYIND)/planted/tree
	cp -r rtl formal $(KEYIND)/planted/tree/
	patch -d $(KEYIND)/planted/tree -p1 < dv/sca/planted_leak.patch
	$(call keyind_run,$(KEYIND)/planted/run,$(KEYIND)/planted/tree,leak)
	cp $(KEYIND)/planted/run/sby.log $(BUILD)/results/$@.log
	grep -q -E '^(FAIL|UNKNOWN)' $(KEYIND)/planted/run/keyind_leak/status
	grep -q 'Assert failed in ipk_keyind_miter' $(KEYIND)/planted/run/sby.log
	ls $(KEYIND)/planted/run/keyind_leak/engine_0/trace*.vcd
	touch $(BUILD)/results/$@.pass
