TESTS += test-setup

SETUP_CFLAGS := -std=c++17 $(shell pkg-config --cflags libcrypto)
SETUP_LIBS := $(shell pkg-config --libs libcrypto)
SETUP_SIM := $(BUILD)/setup/obj/Vtb_setup
SETUP_RTL := rtl/ipk_pkg.sv rtl/core/ipk_mul_pkg.sv rtl/core/ipk_mul_adder.sv \
  rtl/core/ipk_curve_rom.sv rtl/core/ipk_proto_derive.sv rtl/core/ipk_proto_setup.sv rtl/core/ipk_mul_setup.sv \
  rtl/core/ipk_alu_setup.sv rtl/core/ipk_proto_scalar.sv

$(SETUP_SIM): $(SETUP_RTL) dv/setup/tb_setup.sv dv/setup/setup_test.cc rtl/lint/waivers.vlt
	@mkdir -p $(BUILD)/setup $(BUILD)/results
	@$(VERILATOR) --cc --exe --build --assert -Wall -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM -O2 --x-initial unique $(COVERAGE_FLAGS) \
	  -Irtl -Mdir $(BUILD)/setup/obj -CFLAGS "$(SETUP_CFLAGS)" $(call sim_opt,-O1) -LDFLAGS "$(SETUP_LIBS)" \
	  rtl/lint/waivers.vlt $(SETUP_RTL) dv/setup/tb_setup.sv dv/setup/setup_test.cc \
	  --top-module tb_setup --build-jobs $(JOBS) > $(BUILD)/setup/build.log 2>&1 \
	  || (tail -30 $(BUILD)/setup/build.log; false)

test-setup: $(SETUP_SIM)
	@mkdir -p $(BUILD)/results $(COVERAGE_DIR)
	@rm -f $(BUILD)/results/$@.pass
	@$(SETUP_SIM) +verilator+rand+reset+2 +verilator+seed+7 $(call coverage_file,$@) > $(BUILD)/results/$@.log 2>&1 \
	  && tail -n 1 $(BUILD)/results/$@.log | grep -q ' 0 failed$$' \
	  && touch $(BUILD)/results/$@.pass || (tail -30 $(BUILD)/results/$@.log; false)

# Loaded tables through a whole core
TESTS += test-core-loaded

# The two loaded-table builds verilate the same core as dv/core and use its compile flags. They
# start after its build, so ccache hands them its objects.
LOADED_CFLAGS := $(CORE_CFLAGS)
LOADED_SIM := $(BUILD)/setup/core/Vtb_core

$(LOADED_SIM): $(shell cat rtl/ipk_core.f) dv/core/tb_core.sv dv/core/core.vlt \
  dv/setup/core_loaded_test.cc rtl/lint/waivers.vlt | $(CORE_SIM)
	@mkdir -p $(BUILD)/setup $(BUILD)/results
	@$(VERILATOR) --cc --exe --build --assert -Wall -O2 --x-initial unique $(COVERAGE_FLAGS) \
	  -Irtl -Mdir $(BUILD)/setup/core -CFLAGS "$(LOADED_CFLAGS)" $(call sim_opt,-O2) -LDFLAGS "$(SETUP_LIBS)" \
	  rtl/lint/waivers.vlt dv/core/core.vlt -f rtl/ipk_core.f dv/core/tb_core.sv \
	  dv/setup/core_loaded_test.cc --top-module tb_core --build-jobs $(JOBS) > $(BUILD)/setup/core_build.log 2>&1 \
	  || (tail -30 $(BUILD)/setup/core_build.log; false)

test-core-loaded: $(LOADED_SIM)
	@mkdir -p $(BUILD)/results $(COVERAGE_DIR)
	@rm -f $(BUILD)/results/$@.pass
	@$(LOADED_SIM) +verilator+rand+reset+2 +verilator+seed+7 $(call coverage_file,$@) > $(BUILD)/results/$@.log 2>&1 \
	  && tail -n 1 $(BUILD)/results/$@.log | grep -q ' 0 failed$$' \
	  && touch $(BUILD)/results/$@.pass || (tail -30 $(BUILD)/results/$@.log; false)

# Secret operations and binary verification on loaded tables
# secp521r1 and sect571r1 take minutes each, and the nine-word parts (chunks9) one to two, so they
# run under make signoff. make test keeps the five-word parts, which check the same case of more
# field chunks than order chunks, and one nine-word point multiplication.
SIGNOFF_TESTS += test-core-loaded-ops-p521 test-core-loaded-ops-b571
SIGNOFF_TESTS += test-core-loaded-ops-chunks9-ecdh test-core-loaded-ops-chunks9-sign \
  test-core-loaded-ops-chunks9-verify test-core-loaded-ops-chunks9-binary \
  test-core-loaded-ops-chunks9-compare test-core-loaded-ops-chunks9-mont
TESTS += test-core-loaded-ops-small test-core-loaded-ops-b233 \
  test-core-loaded-ops-cofactor test-core-loaded-ops-wide \
  test-core-loaded-ops-switch test-core-loaded-ops-chunks5-kp test-core-loaded-ops-chunks5-sign \
  test-core-loaded-ops-chunks5-compare test-core-loaded-ops-chunks5-binary \
  test-core-loaded-ops-chunks5-mont test-core-loaded-ops-chunks9-kp test-core-loaded-ops-full-words

LOADED_OPS_SIM := $(BUILD)/setup/ops/Vtb_core

$(LOADED_OPS_SIM): $(shell cat rtl/ipk_core.f) dv/core/tb_core.sv dv/core/core.vlt \
  dv/setup/loaded_ops_test.cc rtl/lint/waivers.vlt | $(CORE_SIM)
	@mkdir -p $(BUILD)/setup $(BUILD)/results
	@$(VERILATOR) --cc --exe --build --assert -Wall -O2 --x-initial unique $(COVERAGE_FLAGS) \
	  -Irtl -Mdir $(BUILD)/setup/ops -CFLAGS "$(LOADED_CFLAGS)" $(call sim_opt,-O2) -LDFLAGS "$(SETUP_LIBS)" \
	  rtl/lint/waivers.vlt dv/core/core.vlt -f rtl/ipk_core.f dv/core/tb_core.sv \
	  dv/setup/loaded_ops_test.cc --top-module tb_core --build-jobs $(JOBS) > $(BUILD)/setup/ops_build.log 2>&1 \
	  || (tail -30 $(BUILD)/setup/ops_build.log; false)

test-core-loaded-ops-small test-core-loaded-ops-b233 test-core-loaded-ops-p521 \
  test-core-loaded-ops-b571 test-core-loaded-ops-cofactor test-core-loaded-ops-wide \
  test-core-loaded-ops-switch test-core-loaded-ops-chunks5-kp test-core-loaded-ops-chunks5-sign \
  test-core-loaded-ops-chunks5-compare test-core-loaded-ops-chunks9-kp \
  test-core-loaded-ops-chunks9-ecdh test-core-loaded-ops-chunks9-sign \
  test-core-loaded-ops-chunks9-verify test-core-loaded-ops-chunks5-binary \
  test-core-loaded-ops-chunks9-binary test-core-loaded-ops-chunks5-mont \
  test-core-loaded-ops-chunks9-compare test-core-loaded-ops-chunks9-mont \
  test-core-loaded-ops-full-words: \
  test-core-loaded-ops-%: $(LOADED_OPS_SIM)
	@mkdir -p $(BUILD)/results $(COVERAGE_DIR)
	@rm -f $(BUILD)/results/$@.pass
	@$(LOADED_OPS_SIM) +verilator+rand+reset+2 +verilator+seed+7 +part=$* $(call coverage_file,$@) \
	  > $(BUILD)/results/$@.log 2>&1 \
	  && tail -n 1 $(BUILD)/results/$@.log | grep -q ' 0 failed$$' \
	  && touch $(BUILD)/results/$@.pass || (tail -30 $(BUILD)/results/$@.log; false)
