# Ilfracombe-PKA build entry points
BUILD ?= build
JOBS ?= $(shell nproc)
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

export BUILD VERILATOR

# Line, branch and cover-point counters in the unit and top-level test builds.
# Each test run writes its own data file, and make coverage only merges them.
# The counters keep Verilator from splitting the bit-sliced adders, which it then reports as
# UNOPTFLAT. That warning is about simulation speed only, and make lint still checks for it.
COVERAGE_FLAGS ?= --coverage-line --coverage-user -Wno-UNOPTFLAT
COVERAGE_DIR := $(BUILD)/coverage
coverage_file = $(if $(COVERAGE_FLAGS),+verilator+coverage+file+$(COVERAGE_DIR)/$(1).dat)

# Each shipped build is rtl/<top>.f with <top> as its top module
BUILDS := $(basename $(notdir $(wildcard rtl/*.f)))

TESTS :=
include $(sort $(wildcard dv/*/unit.mk))
# Each formal/<name>/rules.mk adds its proofs to FORMAL_TARGETS
FORMAL_TARGETS :=
include $(sort $(wildcard formal/*/rules.mk))
include syn/rules.mk

.PHONY: all lint elab test coverage formal mutants model synth pnr clean $(TESTS)

formal: $(FORMAL_TARGETS)

all: lint elab test

lint: $(addprefix lint-,$(BUILDS))

lint-%:
	$(VERILATOR) --lint-only -Wall -Irtl rtl/lint/waivers.vlt -f rtl/$*.f --top-module $*
	$(SLANG) -q -f rtl/$*.f --top $*

elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/$*.log -p '$(call ELAB_SCRIPT,$*)'

# Structural check. The clock-gate wrapper holds the only intended latch.
ELAB_SCRIPT = read_slang -DSYNTHESIS -f rtl/$(1).f --top $(1); \
  hierarchy -check -top $(1); proc; opt_clean; \
  select -assert-none */t:$$dlatch */t:$$adlatch %u */t:$$dlatchsr %u */a:src=*ipk_clock_gate.sv* %d; \
  check -assert -noinit

# The longest tests start first, so that short ones fill the cores around them
TESTS_FIRST := test-top-trace-hash-p256 test-top-trace-hash-p224 test-top-dom-planted test-top-const-time-p256 \
  test-top-const-time-p224 test-top-trace-hash-b283 test-top-const-time-b233 test-top-const-time-b283 test-top-dom \
  test-top-trace-hash-b233 test-core-loaded-ops-p521 test-core-loaded-ops-b571 test-top-loaded-curves test-top-random-mix

test:
	@rm -rf $(BUILD)/results $(COVERAGE_DIR)
	@mkdir -p $(BUILD)/results $(COVERAGE_DIR)
	-@$(MAKE) --no-print-directory -k -j$(JOBS) $(filter $(TESTS),$(TESTS_FIRST)) $(filter-out $(TESTS_FIRST),$(TESTS))
	@scripts/summarize $(BUILD)/results dv/known_issues.txt $(TESTS)

# Tests that simulate no RTL of rtl/, or only the side-channel trace model, write no coverage data
UNCOVERED_TESTS := test-curve-rom test-model test-regs test-seq-ucode test-top-harness test-top-activity-trace \
  $(addprefix test-top-trace-hash-,$(SCA_CURVES)) test-top-dom test-top-dom-planted test-core-sign-mask \
  test-core-ladder-slots

# Merges the data files of the last make test and runs no test itself
coverage:
	scripts/coverage $(COVERAGE_DIR) dv/coverage_exclusions.txt dv/known_issues.txt \
	  $(filter-out $(UNCOVERED_TESTS),$(TESTS))

# Survivors proved equivalent in dv/mutants_proved.tsv are proved again first.
# The mutant copies are built without coverage counters.
mutants: mutant-proofs
	COVERAGE_FLAGS= scripts/mutants run

clean:
	rm -rf $(BUILD)
