ALU_TESTS = test-alu-prime test-alu-binary test-alu-masked test-alu-zeroize
TESTS += $(ALU_TESTS)

ALU_BUILD = $(BUILD)/alu
ALU_SOURCES = $(shell cat rtl/ipk_alu.f) dv/alu/tb_alu.sv

$(ALU_BUILD)/Vtb_alu: $(ALU_SOURCES) dv/alu/alu_test.cc dv/alu/unit.mk
	@mkdir -p $(ALU_BUILD)
	$(VERILATOR) --cc --exe --build --assert -Wall -O2 -Irtl --x-initial unique $(COVERAGE_FLAGS) \
	  -Mdir $(ALU_BUILD) --top-module tb_alu rtl/lint/waivers.vlt $(ALU_SOURCES) dv/alu/alu_test.cc \
	  $(call sim_opt,-O1) -LDFLAGS -lcrypto -o Vtb_alu > $(ALU_BUILD)/build.log 2>&1 \
	  || (tail -30 $(ALU_BUILD)/build.log; false)

$(ALU_TESTS): test-alu-%: $(ALU_BUILD)/Vtb_alu
	@mkdir -p $(BUILD)/results $(COVERAGE_DIR)
	@rm -f $(BUILD)/results/$@.pass
	@$(ALU_BUILD)/Vtb_alu +verilator+rand+reset+2 +verilator+seed+11 +mode=$* $(call coverage_file,$@) > $(BUILD)/results/$@.log 2>&1 \
	  && tail -1 $(BUILD)/results/$@.log | grep -q ' 0 failed$$' \
	  && touch $(BUILD)/results/$@.pass || (tail -20 $(BUILD)/results/$@.log; false)
