TESTS += test-chk

test-chk:
	@mkdir -p $(BUILD)/chk $(BUILD)/results $(COVERAGE_DIR)
	@rm -f $(BUILD)/results/$@.pass
	@$(VERILATOR) --binary --assert --timing -Wall -Irtl --x-initial unique $(COVERAGE_FLAGS) \
	  -Mdir $(BUILD)/chk/obj rtl/lint/waivers.vlt dv/chk/chk.vlt -f rtl/ipk_chk.f dv/chk/tb_chk.sv \
	  --top-module tb_chk > $(BUILD)/results/$@.log 2>&1 \
	  && $(BUILD)/chk/obj/Vtb_chk +verilator+rand+reset+2 +verilator+seed+7 $(call coverage_file,$@) \
	  >> $(BUILD)/results/$@.log 2>&1 \
	  && touch $(BUILD)/results/$@.pass || (tail -30 $(BUILD)/results/$@.log; false)
