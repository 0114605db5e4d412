# Ilfracombe-PKA build entry points
BUILD ?= build
JOBS ?= $(shell nproc)
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

export BUILD VERILATOR

# C++ optimization of a Verilator model: $(1) for the code that runs every cycle, none for the
# code that runs once (constructors and initial values), which is a third of the C++ of ipk_top.
# -CFLAGS must not carry a -O of its own, because it comes after these on the compile line.
sim_opt = -MAKEFLAGS "OPT_FAST=$(1) OPT_SLOW=-O0"
# The models build with --build-jobs, not -j, and ipk_top also with --output-groups 0, so that
# Verilator does not merge its generated files into one per job. Kept apart, most of them compile
# the same for a mutant, and ccache hands the mutant copy every object its fault leaves unchanged.

# Line, branch and cover-point counters in the unit and top-level test builds.
# Each test run writes its own data file, and make coverage only merges them.
# The counters keep Verilator from splitting the bit-sliced adders, which it then reports as
# UNOPTFLAT. That warning is about simulation speed only, and make lint still checks for it.
# make COVERAGE=1 test coverage builds them in; plain make test builds without them.
COVERAGE ?= 0
COVERAGE_FLAGS ?= $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user -Wno-UNOPTFLAT dv/cover/coverage.vlt)
COVERAGE_DIR := $(BUILD)/coverage
coverage_file = $(if $(COVERAGE_FLAGS),+verilator+coverage+file+$(COVERAGE_DIR)/$(1).dat)

# Each shipped build is rtl/<top>.f with <top> as its top module
BUILDS := $(basename $(notdir $(wildcard rtl/*.f)))

# make test runs TESTS in CI; make signoff runs SIGNOFF_TESTS, the full-size runs that do not fit there
TESTS :=
SIGNOFF_TESTS :=
include $(sort $(wildcard dv/*/unit.mk))
# Each formal/<name>/rules.mk adds its proofs to FORMAL_TARGETS
FORMAL_TARGETS :=
include $(sort $(wildcard formal/*/rules.mk))
include syn/rules.mk

.PHONY: all lint lint-format elab test signoff coverage formal mutants mutant-rows model synth pnr clean $(TESTS) $(SIGNOFF_TESTS)

formal: $(FORMAL_TARGETS)

all: lint elab test

lint: $(addprefix lint-,$(BUILDS)) lint-format

# Every RTL, testbench and proof source must be as verible-verilog-format writes it
FORMAT_SOURCES := $(sort $(shell find rtl dv formal -name '*.sv' -o -name '*.svh' -o -name '*.v'))

lint-format:
	@status=0; for file in $(FORMAT_SOURCES); do \
	  verible-verilog-format --verify $$file > /dev/null 2>&1 || { echo "not Verible-formatted: $$file"; status=1; }; \
	done; exit $$status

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

# The longest tests start first, so that short ones fill the cores around them. Make starts the
# goals in this order as their models are built, so a long test that waits behind several others
# of the same model goes near the front.
TESTS_FIRST := test-top-random-mix test-top-cover-points test-top-const-time-p256-short test-top-verify-cofactor \
  test-top-trace-hash-b233 test-top-dom test-top-const-time-b233-short test-top-no-key-leak \
  test-top-scalar-edges test-top-entropy-fail test-top-entropy-start test-top-fault test-top-trace-hash-p256-short \
  test-core-secret-p256 test-core-secret-p224 test-core-loaded test-core-loaded-ops-chunks9-kp
SIGNOFF_FIRST := test-top-dom-planted formal-keyind-reach test-top-loaded-curves test-top-curve-switch test-top-keyload test-top-const-time-p256-kp test-top-const-time-p256-ecdh \
  test-top-const-time-p256-keygen test-top-const-time-p256-sign test-top-const-time-p224-kp \
  test-top-const-time-p224-ecdh test-top-const-time-p224-keygen test-top-const-time-p224-sign \
  test-top-trace-hash-p256 test-top-trace-hash-p224 test-top-loaded-wide-nine test-core-loaded-ops-p521

# $(1) the tests, $(2) those of them to start first. Their old results go first, because a test
# whose model does not build runs no recipe and would leave the last run's log and pass file.
define run_tests
	@mkdir -p $(BUILD)/results
	@cd $(BUILD)/results && rm -f $(addsuffix .log,$(1)) $(addsuffix .pass,$(1))
	-@$(MAKE) --no-print-directory -k -j$(JOBS) $(filter $(1),$(2)) $(filter-out $(2),$(1))
	@scripts/summarize $(BUILD)/results dv/known_issues.txt $(1)
endef

test:
	@rm -rf $(BUILD)/results $(COVERAGE_DIR)
	@mkdir -p $(COVERAGE_DIR)
	$(call run_tests,$(TESTS),$(TESTS_FIRST))

# Full-size runs outside CI. Results of make test are kept.
signoff:
	@mkdir -p $(COVERAGE_DIR)
	$(call run_tests,$(SIGNOFF_TESTS),$(SIGNOFF_FIRST))

# Tests that simulate no RTL of rtl/, or only the side-channel trace model, write no coverage data,
# and neither does test-core-stage-drop, whose runs must end at an assertion
UNCOVERED_TESTS := test-curve-rom test-model test-regs test-seq-ucode test-top-harness test-top-activity-trace \
  $(addprefix test-top-trace-hash-,$(SCA_CURVES)) $(SCA_HASH_SHORT) test-top-dom test-top-dom-ed25519 test-top-dom-planted test-core-sign-mask test-sca-planted-applies \
  test-core-ladder-slots test-top-key-watch test-core-stage-drop

# Merges the data files of the last make test and runs no test itself
coverage:
	scripts/coverage $(COVERAGE_DIR) dv/coverage_exclusions.txt dv/known_issues.txt \
	  $(filter-out $(UNCOVERED_TESTS),$(TESTS))

# Survivors proved in dv/mutants_proved.tsv are proved again first and run no test. The copies
# are built with the flags of this make, COVERAGE included, so that they share ccache's objects
# with a make test of the same flags.
mutants: mutant-proofs
	scripts/mutants run

mutant-rows:
	scripts/mutants run

clean:
	rm -rf $(BUILD)
