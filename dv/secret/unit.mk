TESTS += test-secret

# Blinded prime ladder, affine conversion and signing on the real sequencer, register file,
# multiplier, ALU and scalar register, against OpenSSL
SECRET_BUILD := $(BUILD)/secret
SECRET_SOURCES = $(shell cat rtl/ipk_seq.f rtl/ipk_rf.f rtl/ipk_mul.f rtl/ipk_alu.f | awk '!seen[$$0]++') \
  rtl/core/ipk_proto_scalar.sv

test-secret:
	@mkdir -p $(SECRET_BUILD) $(BUILD)/results $(COVERAGE_DIR)
	@rm -f $(BUILD)/results/$@.pass
	@$(VERILATOR) --binary --assert --timing -Wall -O2 --build-jobs 2 -Irtl --x-initial unique $(COVERAGE_FLAGS) \
	  -Mdir $(SECRET_BUILD)/obj -CFLAGS "-std=c++17 -DVL_USER_FINISH" $(call sim_opt,-O1) \
	  -LDFLAGS -lcrypto rtl/lint/waivers.vlt $(SECRET_SOURCES) dv/secret/tb_secret.sv \
	  dv/secret/secret_dpi.cc --top-module tb_secret > $(BUILD)/results/$@.log 2>&1 \
	  && $(SECRET_BUILD)/obj/Vtb_secret +verilator+rand+reset+2 +verilator+seed+1 +verilator+quiet $(call coverage_file,$@) >> $(BUILD)/results/$@.log 2>&1 \
	  && tail -n 1 $(BUILD)/results/$@.log | grep -q " 0 failed$$" \
	  && touch $(BUILD)/results/$@.pass || (tail -n 30 $(BUILD)/results/$@.log; false)
