TESTS += test-rf

RF_BUILD = $(BUILD)/rf
RF_SOURCES = $(shell cat rtl/ipk_rf.f) dv/rf/tb_rf.sv

$(RF_BUILD)/Vtb_rf: $(RF_SOURCES) dv/rf/rf_test.cc dv/rf/unit.mk
	@mkdir -p $(RF_BUILD)
	$(VERILATOR) --cc --exe --build --assert -Wall -O2 -Irtl --x-initial unique $(COVERAGE_FLAGS) \
	  -Mdir $(RF_BUILD) --top-module tb_rf rtl/lint/waivers.vlt $(RF_SOURCES) dv/rf/rf_test.cc \
	  $(call sim_opt,-O1) -o Vtb_rf > $(RF_BUILD)/build.log 2>&1 || (tail -30 $(RF_BUILD)/build.log; false)

test-rf: $(RF_BUILD)/Vtb_rf
	@mkdir -p $(BUILD)/results $(COVERAGE_DIR)
	@rm -f $(BUILD)/results/$@.pass
	@$(RF_BUILD)/Vtb_rf +verilator+rand+reset+2 +verilator+seed+7 $(call coverage_file,$@) > $(BUILD)/results/$@.log 2>&1 \
	  && tail -1 $(BUILD)/results/$@.log | grep -q ' 0 failed$$' \
	  && touch $(BUILD)/results/$@.pass || (tail -20 $(BUILD)/results/$@.log; false)
