TESTS += test-seq test-seq-units test-seq-ucode test-seq-b233-slot test-seq-edwards

SEQ_BUILD := $(BUILD)/seq
UCODE_SOURCES := ucode/regs.uc $(filter-out ucode/regs.uc,$(sort $(wildcard ucode/*.uc)))
SEQ_TB := dv/seq/tb_seq_rf.sv dv/seq/tb_seq_mul.sv dv/seq/tb_seq_alu.sv dv/seq/tb_seq.sv

# Regenerate the committed microcode ROM
.PHONY: ucode
ucode:
	scripts/ucasm -o rtl/core/ipk_ucode_rom.sv $(UCODE_SOURCES)
	verible-verilog-format --inplace rtl/core/ipk_ucode_rom.sv

test-seq-ucode:
	@mkdir -p $(SEQ_BUILD) $(BUILD)/results
	@( scripts/ucasm -o $(SEQ_BUILD)/ipk_ucode_rom.sv -l $(SEQ_BUILD)/ucode.lst $(UCODE_SOURCES) \
	  && verible-verilog-format --inplace $(SEQ_BUILD)/ipk_ucode_rom.sv \
	  && diff rtl/core/ipk_ucode_rom.sv $(SEQ_BUILD)/ipk_ucode_rom.sv \
	  && echo "1 passed, 0 failed" || echo "0 passed, 1 failed" ) > $(BUILD)/results/$@.log 2>&1; \
	  tail -1 $(BUILD)/results/$@.log | grep -q "^1 passed" && touch $(BUILD)/results/$@.pass \
	  || (tail -20 $(BUILD)/results/$@.log; false)

# -Wno-fatal: the testbench's clocked processes use blocking assignments and DPI calls,
# which -Wall reports. The design itself passes make lint-ipk_seq.
test-seq:
	@mkdir -p $(SEQ_BUILD) $(BUILD)/results $(COVERAGE_DIR)
	@rm -f $(BUILD)/results/$@.pass
	@$(VERILATOR) --binary --assert --timing -Wall -Wno-fatal -O2 --build-jobs 4 -Irtl --x-initial unique $(COVERAGE_FLAGS) \
	  -Mdir $(SEQ_BUILD)/obj -CFLAGS "-std=c++17 -DVL_USER_FINISH" $(call sim_opt,-O1) -LDFLAGS -lcrypto \
	  -f rtl/ipk_seq.f $(SEQ_TB) dv/seq/seq_dpi.cc --top-module tb_seq \
	  > $(BUILD)/results/$@.log 2>&1 \
	  && $(SEQ_BUILD)/obj/Vtb_seq +verilator+rand+reset+2 +verilator+seed+1 +verilator+quiet $(call coverage_file,$@) >> $(BUILD)/results/$@.log 2>&1 \
	  && tail -1 $(BUILD)/results/$@.log | grep -q " 0 failed$$" \
	  && touch $(BUILD)/results/$@.pass || (tail -30 $(BUILD)/results/$@.log; false)

# The same testbench on the real register file, multiplier and ALU
SEQ_UNIT_SOURCES = $(shell cat rtl/ipk_seq.f rtl/ipk_rf.f rtl/ipk_mul.f rtl/ipk_alu.f | awk '!seen[$$0]++')

test-seq-units:
	@mkdir -p $(SEQ_BUILD) $(BUILD)/results $(COVERAGE_DIR)
	@rm -f $(BUILD)/results/$@.pass
	@$(VERILATOR) --binary --assert --timing -Wall -Wno-fatal -O2 --build-jobs 4 -Irtl --x-initial unique $(COVERAGE_FLAGS) \
	  -DSEQ_REAL_UNITS -Mdir $(SEQ_BUILD)/units -CFLAGS "-std=c++17 -DVL_USER_FINISH" $(call sim_opt,-O1) -LDFLAGS -lcrypto \
	  $(SEQ_UNIT_SOURCES) dv/seq/tb_seq.sv dv/seq/seq_dpi.cc --top-module tb_seq \
	  > $(BUILD)/results/$@.log 2>&1 \
	  && $(SEQ_BUILD)/units/Vtb_seq +verilator+rand+reset+2 +verilator+seed+1 +verilator+quiet $(call coverage_file,$@) >> $(BUILD)/results/$@.log 2>&1 \
	  && tail -n 1 $(BUILD)/results/$@.log | grep -q " 0 failed$$" \
	  && touch $(BUILD)/results/$@.pass || (tail -n 30 $(BUILD)/results/$@.log; false)

# The binary ladder alone on B-233, against the 48-cycle slot and the busy multiplier
SLOT_BUILD := $(BUILD)/slot

test-seq-b233-slot:
	@mkdir -p $(SLOT_BUILD) $(BUILD)/results $(COVERAGE_DIR)
	@rm -f $(BUILD)/results/$@.pass
	@$(VERILATOR) --binary --assert --timing -Wall -Wno-fatal -O2 --build-jobs 4 -Irtl -Idv/seq --x-initial unique $(COVERAGE_FLAGS) \
	  -DSEQ_REAL_UNITS -DSEQ_SLOT -Mdir $(SLOT_BUILD)/obj -CFLAGS "-std=c++17 -DVL_USER_FINISH" $(call sim_opt,-O1) -LDFLAGS -lcrypto \
	  $(SEQ_UNIT_SOURCES) dv/seq/tb_seq.sv dv/seq/seq_dpi.cc --top-module tb_seq \
	  > $(BUILD)/results/$@.log 2>&1 \
	  && $(SLOT_BUILD)/obj/Vtb_seq +verilator+rand+reset+2 +verilator+seed+1 +verilator+quiet $(call coverage_file,$@) >> $(BUILD)/results/$@.log 2>&1 \
	  && tail -n 1 $(BUILD)/results/$@.log | grep -q " 0 failed$$" \
	  && touch $(BUILD)/results/$@.pass || (tail -n 30 $(BUILD)/results/$@.log; false)

# The Edwards routines on the real units, on edwards25519 and on general-a curves
EDWARDS_BUILD := $(BUILD)/seq_edwards

test-seq-edwards:
	@mkdir -p $(EDWARDS_BUILD) $(BUILD)/results $(COVERAGE_DIR)
	@rm -f $(BUILD)/results/$@.pass
	@$(VERILATOR) --binary --assert --timing -Wall -Wno-fatal -O2 --build-jobs 3 -Irtl -Idv/seq --x-initial unique $(COVERAGE_FLAGS) \
	  -DSEQ_REAL_UNITS -DSEQ_EDWARDS -Mdir $(EDWARDS_BUILD)/obj -CFLAGS "-std=c++17 -DVL_USER_FINISH" $(call sim_opt,-O1) -LDFLAGS -lcrypto \
	  $(SEQ_UNIT_SOURCES) rtl/core/ipk_proto_scalar.sv dv/seq/tb_seq.sv dv/seq/seq_dpi.cc --top-module tb_seq \
	  > $(BUILD)/results/$@.log 2>&1 \
	  && $(EDWARDS_BUILD)/obj/Vtb_seq +verilator+rand+reset+2 +verilator+seed+1 +verilator+quiet $(call coverage_file,$@) >> $(BUILD)/results/$@.log 2>&1 \
	  && tail -n 1 $(BUILD)/results/$@.log | grep -q " 0 failed$$" \
	  && touch $(BUILD)/results/$@.pass || (tail -n 30 $(BUILD)/results/$@.log; false)
