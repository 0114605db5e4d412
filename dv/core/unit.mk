TESTS += test-core

# The EC_KEY calls are deprecated in OpenSSL 3 but still the shortest route to ECDSA_do_verify
CORE_CFLAGS := -O2 -Wno-deprecated-declarations $(shell pkg-config --cflags libcrypto)
CORE_LIBS := $(shell pkg-config --libs libcrypto)

test-core:
	@mkdir -p $(BUILD)/core $(BUILD)/results
	@rm -f $(BUILD)/results/$@.pass
	@$(VERILATOR) --cc --exe --build --assert -Wall -O2 --x-initial unique \
	  -Irtl -Mdir $(BUILD)/core/obj -CFLAGS "$(CORE_CFLAGS)" -LDFLAGS "$(CORE_LIBS)" \
	  rtl/lint/waivers.vlt dv/core/core.vlt -f rtl/ipk_core.f dv/core/tb_core.sv dv/core/core_test.cc \
	  --top-module tb_core -j $(JOBS) > $(BUILD)/results/$@.log 2>&1 \
	  && $(BUILD)/core/obj/Vtb_core +verilator+rand+reset+2 +verilator+seed+7 \
	  >> $(BUILD)/results/$@.log 2>&1 \
	  && touch $(BUILD)/results/$@.pass || (tail -30 $(BUILD)/results/$@.log; false)
