TESTS += test-sched

SCHED_RTL := rtl/ipk_pkg.sv rtl/common/ipk_fifo.sv rtl/core/ipk_curve_rom.sv \
  rtl/top/ipk_sched_arb.sv rtl/top/ipk_sched_rom.sv rtl/top/ipk_sched_decode.sv \
  rtl/top/ipk_sched_range.sv rtl/top/ipk_sched_front.sv rtl/top/ipk_sched_comp.sv \
  rtl/top/ipk_sched_ring.sv rtl/top/ipk_sched_dispatch.sv rtl/top/ipk_sched.sv

test-sched:
	@mkdir -p $(BUILD)/sched $(BUILD)/results $(COVERAGE_DIR)
	@$(VERILATOR) --binary --build-jobs $(JOBS) --assert --timing -Wall -Wno-fatal -Irtl --x-initial unique $(COVERAGE_FLAGS) \
	  -Mdir $(BUILD)/sched/sched $(SCHED_RTL) dv/sched/tb_sched.sv \
	  --top-module tb_sched > $(BUILD)/results/$@.log 2>&1 \
	  && $(BUILD)/sched/sched/Vtb_sched +verilator+rand+reset+2 $(call coverage_file,$@) >> $(BUILD)/results/$@.log 2>&1 \
	  && grep -q '^[0-9]* passed, 0 failed$$' $(BUILD)/results/$@.log \
	  && touch $(BUILD)/results/$@.pass || (tail -20 $(BUILD)/results/$@.log; false)

TESTS += test-sched-arb

test-sched-arb:
	@mkdir -p $(BUILD)/sched $(BUILD)/results $(COVERAGE_DIR)
	@$(VERILATOR) --binary --build-jobs $(JOBS) --assert --timing -Wall -Wno-fatal -Irtl --x-initial unique $(COVERAGE_FLAGS) \
	  -Mdir $(BUILD)/sched/arb rtl/ipk_pkg.sv rtl/top/ipk_sched_arb.sv dv/sched/tb_sched_arb.sv \
	  --top-module tb_sched_arb > $(BUILD)/results/$@.log 2>&1 \
	  && $(BUILD)/sched/arb/Vtb_sched_arb +verilator+rand+reset+2 $(call coverage_file,$@) >> $(BUILD)/results/$@.log 2>&1 \
	  && grep -q '^[0-9]* passed, 0 failed$$' $(BUILD)/results/$@.log \
	  && touch $(BUILD)/results/$@.pass || (tail -20 $(BUILD)/results/$@.log; false)

# The same phases with the real bus manager, an AXI memory and the real key store
TESTS += test-sched-units

SCHED_UNITS_RTL := $(SCHED_RTL) rtl/common/ipk_ram_1p.sv rtl/common/ipk_ram_2p.sv \
  rtl/top/ipk_dma_split.sv rtl/top/ipk_dma_rd.sv rtl/top/ipk_dma_wr.sv rtl/top/ipk_dma.sv \
  rtl/top/ipk_keys_sweep.sv rtl/top/ipk_keys.sv

test-sched-units:
	@mkdir -p $(BUILD)/sched $(BUILD)/results $(COVERAGE_DIR)
	@$(VERILATOR) --binary --build-jobs $(JOBS) --assert --timing -Wall -Wno-fatal -Irtl --x-initial unique $(COVERAGE_FLAGS) \
	  +define+IPK_SCHED_REAL_UNITS -Mdir $(BUILD)/sched/units $(SCHED_UNITS_RTL) dv/sched/tb_sched.sv \
	  --top-module tb_sched > $(BUILD)/results/$@.log 2>&1 \
	  && $(BUILD)/sched/units/Vtb_sched +verilator+rand+reset+2 $(call coverage_file,$@) >> $(BUILD)/results/$@.log 2>&1 \
	  && grep -q '^[0-9]* passed, 0 failed$$' $(BUILD)/results/$@.log \
	  && touch $(BUILD)/results/$@.pass || (tail -20 $(BUILD)/results/$@.log; false)
