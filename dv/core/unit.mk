TESTS += test-core-p256 test-core-p224 test-core-worst test-proto-scalar
TESTS += test-core-secret-p256 test-core-secret-p224 test-core-secret-b233 test-core-secret-b283
TESTS += test-core-verify-b233 test-core-stage-drop test-core-entropy-header
TESTS += test-core-secret-ed25519 test-core-verify-ed25519 test-core-edwards-loaded
# Four nine-word verifications of about 700,000 cycles each
SIGNOFF_TESTS += test-core-edwards-loaded9

# The EC_KEY calls are deprecated in OpenSSL 3 but still the shortest route to ECDSA_do_verify
CORE_CFLAGS := -std=c++17 -Wno-deprecated-declarations $(shell pkg-config --cflags libcrypto)
CORE_LIBS := $(shell pkg-config --libs libcrypto)
CORE_SIM := $(BUILD)/core/obj/Vtb_core
# The job controller's cover points are counted here as well, because the Edwards checks and
# tables are reached at this level
CORE_COVER := $(if $(COVERAGE_FLAGS),dv/cover/ipk_proto_cover.sv)
CORE_SOURCES := $(shell cat rtl/ipk_core.f) dv/core/tb_core.sv dv/core/core_test.cc \
  dv/core/core.vlt rtl/lint/waivers.vlt $(CORE_COVER)

# Every part runs on one build
$(CORE_SIM): $(CORE_SOURCES)
	@mkdir -p $(BUILD)/core $(BUILD)/results
	@$(VERILATOR) --cc --exe --build --assert -Wall -O2 --x-initial unique $(COVERAGE_FLAGS) \
	  -Irtl -Mdir $(BUILD)/core/obj -CFLAGS "$(CORE_CFLAGS)" $(call sim_opt,-O2) -LDFLAGS "$(CORE_LIBS)" \
	  rtl/lint/waivers.vlt dv/core/core.vlt -f rtl/ipk_core.f $(CORE_COVER) dv/core/tb_core.sv \
	  dv/core/core_test.cc --top-module tb_core --build-jobs $(JOBS) > $(BUILD)/core/build.log 2>&1 \
	  || (tail -30 $(BUILD)/core/build.log; false)

test-core-p256 test-core-p224 test-core-worst test-core-secret-p256 test-core-secret-p224 \
  test-core-secret-b233 test-core-secret-b283 test-core-verify-b233 test-core-secret-ed25519 \
  test-core-verify-ed25519 test-core-edwards-loaded test-core-edwards-loaded9 \
  test-core-entropy-header: \
  test-core-%: $(CORE_SIM)
	@mkdir -p $(BUILD)/results $(COVERAGE_DIR)
	@rm -f $(BUILD)/results/$@.pass
	@$(CORE_SIM) +verilator+rand+reset+2 +verilator+seed+7 +part=$* $(call coverage_file,$@) \
	  > $(BUILD)/results/$@.log 2>&1 \
	  && touch $(BUILD)/results/$@.pass || (tail -30 $(BUILD)/results/$@.log; false)

test-proto-scalar:
	@mkdir -p $(BUILD)/core $(BUILD)/results $(COVERAGE_DIR)
	@rm -f $(BUILD)/results/$@.pass
	@$(VERILATOR) --binary --assert --timing -Wall -Irtl --x-initial unique $(COVERAGE_FLAGS) \
	  -Mdir $(BUILD)/core/scalar rtl/lint/waivers.vlt dv/core/scalar.vlt rtl/ipk_pkg.sv \
	  rtl/core/ipk_proto_scalar.sv rtl/core/ipk_curve_rom.sv dv/core/tb_proto_scalar.sv \
	  --top-module tb_proto_scalar > $(BUILD)/results/$@.log 2>&1 \
	  && $(BUILD)/core/scalar/Vtb_proto_scalar +verilator+rand+reset+2 +verilator+seed+7 +verilator+quiet $(call coverage_file,$@) \
	  >> $(BUILD)/results/$@.log 2>&1 \
	  && tail -n 1 $(BUILD)/results/$@.log | grep -q " 0 failed$$" \
	  && touch $(BUILD)/results/$@.pass || (tail -30 $(BUILD)/results/$@.log; false)

# A stage write withdrawn from a job that goes on, with a later write to its bank and with its
# dispatch. Each run passes only when the stage unit's assertion stops it.
test-core-stage-drop: $(CORE_SIM)
	@mkdir -p $(BUILD)/results
	@rm -f $(BUILD)/results/$@.pass $(BUILD)/results/$@.log
	@for case in "write:written again" "dispatch:dispatched"; do \
	  echo "+part=drop-$${case%%:*}" >> $(BUILD)/results/$@.log; \
	  ! $(CORE_SIM) +verilator+rand+reset+2 +verilator+seed+7 +part=drop-$${case%%:*} \
	    >> $(BUILD)/results/$@.log 2>&1 \
	  && grep -q "u_stage: stage write dropped while held off and its bank $${case#*:}" \
	    $(BUILD)/results/$@.log \
	  || { tail -30 $(BUILD)/results/$@.log; exit 1; }; \
	done; touch $(BUILD)/results/$@.pass
