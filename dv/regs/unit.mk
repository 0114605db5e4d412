# Register header against the interface tables, package codes against the status and opcode tables
REGS_BUILD := $(BUILD)/spec
REGS_CC ?= gcc

TESTS += test-regs

$(REGS_BUILD)/regs_dump: dv/regs/regs_dump.c include/ipk_regs.h
	@mkdir -p $(REGS_BUILD)
	$(REGS_CC) -std=c11 -O2 -Wall -Wextra -Werror -pedantic -Iinclude $< -o $@

test-regs: $(REGS_BUILD)/regs_dump
	@mkdir -p $(BUILD)/results
	@rm -f $(BUILD)/results/$@.pass
	@( $(REGS_BUILD)/regs_dump > $(REGS_BUILD)/regs.txt \
	  && python3 dv/regs/check_regs.py $(REGS_BUILD)/regs.txt doc/interface.rst doc/staging.rst rtl/ipk_pkg.sv \
	     include/ipk_regs.h dv/regs/regs_dump.c ) \
	  > $(BUILD)/results/$@.log 2>&1 && touch $(BUILD)/results/$@.pass; \
	  tail -1 $(BUILD)/results/$@.log; test -f $(BUILD)/results/$@.pass
