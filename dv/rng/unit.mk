# ipk_rng unit test
TESTS += test-rng

RNG_BUILD = $(BUILD)/rng
RNG_SOURCES = $(shell cat rtl/ipk_rng.f) dv/rng/tb_ipk_rng.sv

$(RNG_BUILD)/Vtb_ipk_rng: $(RNG_SOURCES) rtl/ipk_rng.f dv/rng/unit.mk
	@mkdir -p $(RNG_BUILD)
	$(VERILATOR) --binary --assert --timing -O2 --x-initial unique --x-assign unique $(COVERAGE_FLAGS) \
	  -Irtl --top-module tb_ipk_rng -Mdir $(RNG_BUILD) -o Vtb_ipk_rng $(RNG_SOURCES) \
	  >$(RNG_BUILD)/build.log 2>&1 || (cat $(RNG_BUILD)/build.log; exit 1)

test-rng: $(RNG_BUILD)/Vtb_ipk_rng
	@mkdir -p $(BUILD)/results $(COVERAGE_DIR)
	@rm -f $(BUILD)/results/$@.pass
	timeout 300 $(RNG_BUILD)/Vtb_ipk_rng +verilator+rand+reset+2 +verilator+seed+3 +verilator+quiet $(call coverage_file,$@) \
	  >$(BUILD)/results/$@.log 2>&1; \
	  status=$$?; tail -1 $(BUILD)/results/$@.log; \
	  if [ $$status -eq 0 ] && tail -1 $(BUILD)/results/$@.log | grep -q ' passed, 0 failed$$'; then \
	    touch $(BUILD)/results/$@.pass; else exit 1; fi
