# ipk_mul testbench: one Verilator model, three test groups
MUL_DIR := $(BUILD)/mul
MUL_SIM := $(MUL_DIR)/obj/Vipk_mul
MUL_RTL := $(shell cat rtl/ipk_mul.f)
MUL_TB := dv/mul/tb_mul.cc dv/mul/mul_model.cc
MUL_TESTS := test-mul-prime test-mul-binary test-mul-binary-mont test-mul-throughput test-mul-latency test-mul-control

TESTS += $(MUL_TESTS)

$(MUL_SIM): $(MUL_RTL) $(MUL_TB) dv/mul/mul_model.h rtl/ipk_mul.f
	@mkdir -p $(MUL_DIR)
	$(VERILATOR) --cc --exe --build --build-jobs $(JOBS) --assert --x-initial unique -Wall $(COVERAGE_FLAGS) \
	  -Irtl -Idv/mul --top-module ipk_mul rtl/lint/waivers.vlt -f rtl/ipk_mul.f $(abspath $(MUL_TB)) \
	  -CFLAGS "-std=c++17 -I$(abspath dv/mul)" $(call sim_opt,-O1) -LDFLAGS -lcrypto \
	  -Mdir $(MUL_DIR)/obj > $(MUL_DIR)/build.log 2>&1 || (tail -30 $(MUL_DIR)/build.log; false)

$(MUL_TESTS): test-mul-%: $(MUL_SIM)
	@mkdir -p $(BUILD)/results $(COVERAGE_DIR)
	@rm -f $(BUILD)/results/$@.pass
	@$(MUL_SIM) +verilator+rand+reset+2 +verilator+seed+7 $(call coverage_file,$@) --group=$* > $(BUILD)/results/$@.log 2>&1 \
	  && touch $(BUILD)/results/$@.pass; tail -1 $(BUILD)/results/$@.log; test -f $(BUILD)/results/$@.pass
