TESTS += test-curve-rom

CURVE_ROM_BUILD := $(BUILD)/curve_rom

$(CURVE_ROM_BUILD)/curve_rom: scripts/curve_rom.c
	@mkdir -p $(CURVE_ROM_BUILD)
	$(CC) -O2 -std=c11 -Wall -Wextra -o $@ $< -lcrypto

# Regenerate the committed curve ROM
.PHONY: curve-rom
curve-rom: $(CURVE_ROM_BUILD)/curve_rom
	$(CURVE_ROM_BUILD)/curve_rom rtl/core/ipk_curve_rom.sv
	verible-verilog-format --inplace rtl/core/ipk_curve_rom.sv

test-curve-rom:
	@mkdir -p $(CURVE_ROM_BUILD) $(BUILD)/results
	@rm -f $(BUILD)/results/$@.pass
	@( $(MAKE) --no-print-directory $(CURVE_ROM_BUILD)/curve_rom \
	  && $(CURVE_ROM_BUILD)/curve_rom $(CURVE_ROM_BUILD)/ipk_curve_rom.sv \
	  && verible-verilog-format --inplace $(CURVE_ROM_BUILD)/ipk_curve_rom.sv \
	  && diff rtl/core/ipk_curve_rom.sv $(CURVE_ROM_BUILD)/ipk_curve_rom.sv \
	  && echo "regenerated ROM equals the committed copy" \
	  && python3 dv/curve_rom/check_rom.py rtl/core/ipk_curve_rom.sv ) > $(BUILD)/results/$@.log 2>&1 \
	  && tail -n 1 $(BUILD)/results/$@.log | grep -q ' 0 failed$$' \
	  && touch $(BUILD)/results/$@.pass || (tail -n 20 $(BUILD)/results/$@.log; false)
