TESTS += test-fifo

test-fifo:
	@mkdir -p $(BUILD)/common $(BUILD)/results $(COVERAGE_DIR)
	@$(VERILATOR) --binary --assert --timing -Wall -Wno-fatal -Irtl --x-initial unique $(COVERAGE_FLAGS) \
	  -Mdir $(BUILD)/common/fifo rtl/ipk_pkg.sv rtl/common/ipk_fifo.sv dv/common/tb_fifo.sv \
	  --top-module tb_fifo > $(BUILD)/results/$@.log 2>&1 \
	  && $(BUILD)/common/fifo/Vtb_fifo +verilator+rand+reset+2 $(call coverage_file,$@) >> $(BUILD)/results/$@.log 2>&1 \
	  && touch $(BUILD)/results/$@.pass || (tail -20 $(BUILD)/results/$@.log; false)
