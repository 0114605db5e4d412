TESTS += test-host-regs

HOST_RTL := rtl/ipk_pkg.sv rtl/top/ipk_host_axil.sv rtl/top/ipk_host.sv

test-host-regs:
	@mkdir -p $(BUILD)/host $(BUILD)/results $(COVERAGE_DIR)
	@$(VERILATOR) --binary --build-jobs $(JOBS) --assert --timing -Wall -Wno-fatal -Irtl --x-initial unique $(COVERAGE_FLAGS) \
	  -Mdir $(BUILD)/host/regs $(HOST_RTL) dv/host/tb_host.sv \
	  --top-module tb_host > $(BUILD)/results/$@.log 2>&1 \
	  && $(BUILD)/host/regs/Vtb_host +verilator+rand+reset+2 $(call coverage_file,$@) >> $(BUILD)/results/$@.log 2>&1 \
	  && grep -q '^[0-9]* passed, 0 failed$$' $(BUILD)/results/$@.log \
	  && touch $(BUILD)/results/$@.pass || (tail -20 $(BUILD)/results/$@.log; false)
