# ipk_keys unit test
TESTS += test-keys

KEYS_BUILD = $(BUILD)/keys
KEYS_SOURCES = $(shell cat rtl/ipk_keys.f) dv/keys/tb_ipk_keys.sv
# Cover points of dv/cover that the top level cannot reach are counted here
KEYS_COVER = $(if $(COVERAGE_FLAGS),dv/cover/ipk_keys_cover.sv)

$(KEYS_BUILD)/Vtb_ipk_keys: $(KEYS_SOURCES) $(KEYS_COVER) rtl/ipk_keys.f dv/keys/unit.mk
	@mkdir -p $(KEYS_BUILD)
	$(VERILATOR) --binary --assert --timing -O2 --x-initial unique --x-assign unique $(COVERAGE_FLAGS) \
	  -Irtl --top-module tb_ipk_keys -Mdir $(KEYS_BUILD) -o Vtb_ipk_keys $(KEYS_SOURCES) $(KEYS_COVER) \
	  >$(KEYS_BUILD)/build.log 2>&1 || (cat $(KEYS_BUILD)/build.log; exit 1)

test-keys: $(KEYS_BUILD)/Vtb_ipk_keys
	@mkdir -p $(BUILD)/results $(COVERAGE_DIR)
	@rm -f $(BUILD)/results/$@.pass
	timeout 300 $(KEYS_BUILD)/Vtb_ipk_keys +verilator+rand+reset+2 +verilator+seed+5 +verilator+quiet $(call coverage_file,$@) \
	  >$(BUILD)/results/$@.log 2>&1; \
	  status=$$?; tail -1 $(BUILD)/results/$@.log; \
	  if [ $$status -eq 0 ] && tail -1 $(BUILD)/results/$@.log | grep -q ' passed, 0 failed$$'; then \
	    touch $(BUILD)/results/$@.pass; else exit 1; fi
