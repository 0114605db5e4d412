# Top-level testbench: the ipk_top tests need rtl/ipk_top.f
TOP_BUILD := $(BUILD)/top
VERILATOR_ROOT_DIR := $(shell $(VERILATOR) --getenv VERILATOR_ROOT 2>/dev/null)
TOP_CXXFLAGS := -std=c++17 -O2 -Wall -Wno-deprecated-declarations -Idv/top -Idv/model -Iinclude
TOP_HEADERS := $(wildcard dv/top/*.h) $(MODEL_HEADERS)

# One line of log per test; the pass file appears only when the run exits 0
define run_top_test
	@mkdir -p $(BUILD)/results $(COVERAGE_DIR)
	@rm -f $(BUILD)/results/$(1).pass
	$(2) > $(BUILD)/results/$(1).log 2>&1 && touch $(BUILD)/results/$(1).pass; \
	  tail -1 $(BUILD)/results/$(1).log; test -f $(BUILD)/results/$(1).pass
endef

VERILATOR_INCLUDES := -isystem $(VERILATOR_ROOT_DIR)/include -isystem $(VERILATOR_ROOT_DIR)/include/vltstd

# Activity trace on a small probe design with known register activity
TESTS += test-top-activity-trace

# The probe's register list comes from Yosys like that of ipk_top (dv/sca/unit.mk)
$(TOP_BUILD)/probe/Vtrace_probe_test: dv/top/trace_probe.sv dv/top/trace_probe_test.cc dv/top/activity_trace.cc dv/top/activity_trace.h
	@mkdir -p $(TOP_BUILD)/probe
	$(VERILATOR) --cc --exe --build -O2 --assert --public-flat-rw dv/top/trace_probe.sv --top-module trace_probe \
	  -Mdir $(TOP_BUILD)/probe -o Vtrace_probe_test \
	  -CFLAGS "-std=c++17 -O2 -I$(CURDIR)/dv/top -I$(CURDIR)/dv/model" \
	  dv/top/trace_probe_test.cc dv/top/activity_trace.cc

test-top-activity-trace: $(TOP_BUILD)/probe/Vtrace_probe_test $(SCA_BUILD)/probe/registers.tsv
	$(call run_top_test,$@,$< +registers=$(SCA_BUILD)/probe/registers.tsv)

# Self-test of the harness's bus rules and key scanner on a C++ stand-in, with no design.
# Verilator's runtime is compiled here without our warnings, for the harness's context.
TESTS += test-top-harness
HARNESS_TEST := $(TOP_BUILD)/harness/harness_test

$(TOP_BUILD)/harness/%.o: $(VERILATOR_ROOT_DIR)/include/%.cpp
	@mkdir -p $(dir $@)
	$(MODEL_CXX) -std=c++17 -O2 -w $(VERILATOR_INCLUDES) -c $< -o $@

$(HARNESS_TEST): dv/top/test_harness.cc $(TOP_HEADERS) $(MODEL_LIB) $(TOP_BUILD)/harness/verilated.o \
  $(TOP_BUILD)/harness/verilated_threads.o
	$(MODEL_CXX) $(TOP_CXXFLAGS) -DIPK_HARNESS_TEST $(VERILATOR_INCLUDES) dv/top/test_harness.cc \
	  $(TOP_BUILD)/harness/verilated.o $(TOP_BUILD)/harness/verilated_threads.o $(MODEL_LIB) -lcrypto -pthread -o $@

.PHONY: test-top-harness
test-top-harness: $(HARNESS_TEST)
	$(call run_top_test,$@,$<)

# Top-level tests: target name, then the runner's +test name and its fixed seed
TOP_TESTS := \
  test-top-verify:verify:101 \
  test-top-verify-ranges:verify-ranges:102 \
  test-top-sum-infinity:sum-infinity:103 \
  test-top-random-mix:random-mix:104 \
  test-top-reset:reset:105 \
  test-top-abort:abort:106 \
  test-top-result-order:result-order:107 \
  test-top-bounds-bus:bounds-bus:108 \
  test-top-irq:irq:109 \
  test-top-no-key-leak:no-key-leak:110 \
  test-top-verify-cycles:verify-cycles:111 \
  test-top-kp:kp:113 \
  test-top-kp-thesis:kp-thesis:114 \
  test-top-sign:sign:115 \
  test-top-ecdh:ecdh:116 \
  test-top-keygen-sign:keygen-sign:117 \
  test-top-keyload:keyload:130 \
  test-top-scalar-edges:scalar-edges:131 \
  test-top-op-errors:op-errors:132 \
  test-top-entropy-fail:entropy-fail:133 \
  test-top-curve-change:curve-change:134 \
  test-top-ladder-length:ladder-length:135 \
  test-top-kp-cofactor:kp-cofactor:136 \
  test-top-bounds-context:bounds-context:122 \
  test-top-arbitration:arbitration:123 \
  test-top-fault:fault:118 \
  test-top-fault-secret:fault-secret:119 \
  test-top-fault-proto:fault-proto:128 \
  test-top-fault-binary:fault-binary:129 \
  test-top-key-policy:key-policy:120 \
  test-top-key-sweep:key-sweep:121 \
  test-top-abort-secret:abort-secret:124 \
  test-top-verify-cofactor:verify-cofactor:125 \
  test-top-loaded-curves:loaded-curves:126 \
  test-top-curve-switch:curve-switch:127

# Signing on loaded curves whose field and order word counts differ (quadratic twists)
TOP_TESTS += test-top-sign-order-words:sign-order-words:150 test-top-sign-field-words:sign-field-words:151
# Random words of a signature, a point multiplication and an ECDH on the twists with wp = wn + 1
TOP_TESTS += test-top-mask-field-words:mask-field-words:174

# Loaded prime curves whose field takes more 256-bit chunks than n, and s with a word at index wp
TOP_TESTS += test-top-loaded-wide:loaded-wide:152 test-top-loaded-wide-nine:loaded-wide-nine:154
TOP_TESTS += test-top-sign-top-word:sign-top-word:153

# A signature drawn again after s = 0, and cores left idle with a job staged for them
TOP_TESTS += test-top-sign-redraw:sign-redraw:155 test-top-dispatch-idle:dispatch-idle:156
# A signature whose first nonce gives r = 0, on a loaded curve with G' = k0^-1 (0, sqrt(b))
TOP_TESTS += test-top-sign-redraw-r:sign-redraw-r:158

# make test runs the first 16 jobs of the random mix, make signoff all 48
TOP_TESTS += test-top-random-mix-full:random-mix:104
TOP_ARGS_test-top-random-mix := +jobs=16
# Cover points: abort, zeroize and entropy failure aimed at each phase of a job and at each
# state of the job table, every descriptor field error, a full ring, and resets during a
# register access and the key sweep
TOP_TESTS += test-top-cover-phases:cover-phases:198 test-top-cover-ring:cover-ring:161
TOP_TESTS += test-top-cover-reset:cover-reset:162 test-top-cover-key-zeroize:cover-key-zeroize:163
# A context window that shrinks under a curve table read and under a result write
TOP_TESTS += test-top-cover-window-read:cover-window-read:165 test-top-cover-window-write:cover-window-write:166
# The record, error capture and interrupt of a job that ends with FAULT
TOP_TESTS += test-top-fault-record:fault-record:168
# Key writers whose slots are zeroized in the cycles around their dispatch (about a CPU-minute)
TOP_TESTS += test-top-key-zeroize-writer:key-zeroize-writer:167
# A zeroize of a key writer's slot one cycle before, in and one cycle after the cycle of its commit
TOP_TESTS += test-top-key-commit-zeroize:key-commit-zeroize:170
# Readers staged behind a KEY_GEN whose write of Q fails after its commit, in its ring and another
TOP_TESTS += test-top-key-writer-window:key-writer-window:171
# Verifications on loaded c2pnb368w1 and sect409k1 (six and seven binary field words)
TOP_TESTS += test-top-cover-words:cover-words:164
# One job for each cover point that the rest of make test leaves to make signoff
TOP_TESTS += test-top-cover-points:cover-points:172
# Point multiplications and ECDH on binary fields of degree 128, 192 and 256, which fill their words
TOP_TESTS += test-top-binary-full-words:binary-full-words:173
# The same on curves of degree 320 to 576, each a ladder of up to about 640 slots
TOP_TESTS += test-top-binary-full-words-wide:binary-full-words:169
TOP_ARGS_test-top-binary-full-words-wide := +degrees=320:384:448:512:576
# Ring resets aimed at each cycle around a job's completion record, and one-cycle entropy
# failures aimed at the cycles in which a secret job's status becomes final
TOP_TESTS += test-top-reset-record:reset-record:201 test-top-entropy-late:entropy-late:202

# Twisted Edwards curves: edwards25519 point multiplication, ECDH, keys and EdDSA verification
# against OpenSSL's X25519, Ed25519 and Ed448, loaded Edwards curves, descriptor and table errors,
# and curve changes, aborts and entropy failures with Edwards jobs
TOP_TESTS += test-top-edwards-kp:edwards-kp:180 test-top-edwards-ecdh:edwards-ecdh:181
TOP_TESTS += test-top-edwards-keys:edwards-keys:182 test-top-edwards-eddsa:edwards-eddsa:183
TOP_TESTS += test-top-edwards-rules:edwards-rules:184 test-top-edwards-loaded:edwards-loaded:185
TOP_TESTS += test-top-edwards-curve-change:edwards-curve-change:186 test-top-edwards-abort:edwards-abort:187
TOP_TESTS += test-top-edwards-entropy:edwards-entropy:188
# Cycles of edwards25519 point multiplications and EdDSA verifications, each alone in the block
TOP_TESTS += test-top-edwards-cycles:edwards-cycles:195
TOP_ARGS_test-top-edwards-curve-change := +jobs=4
# make signoff: Ed448 with four keys, the nine-word curve (a ladder of 960 slots), a longer burst
TOP_TESTS += test-top-edwards-eddsa-full:edwards-eddsa:189 test-top-edwards-loaded-nine:edwards-loaded-nine:190
TOP_TESTS += test-top-edwards-curve-change-full:edwards-curve-change:191
TOP_ARGS_test-top-edwards-eddsa-full := +jobs=4
TOP_ARGS_test-top-edwards-curve-change-full := +jobs=16

# Ring error and abort of a job whose staging is held off by the clear of its core's other bank
TOP_TESTS += test-top-stage-discard:stage-discard:205
# Entropy health failure held high before, during and after reset
TOP_TESTS += test-top-reset-entropy-fail:reset-entropy-fail:206
# Ring resets written with ENABLE, and ring register writes performed in the cycles around a reset's end
TOP_TESTS += test-top-reset-enable:reset-enable:207
# Entropy failure states that clear in the cycles around the start of a secret job on its core
TOP_TESTS += test-top-entropy-start:entropy-start:208

TOP_RTL := $(filter %.sv %.svh %.v,$(shell cat rtl/ipk_top.f 2>/dev/null))
# The control-trace hash runs as one target per ROM curve and the timing test as one per curve and
# operation, so that make -j runs them side by side. make test runs the hash over 64 scalars on
# B-233 and the -short ones, with fewer scalars, on P-256 and B-233 (one prime and one binary
# ladder); make signoff runs the full counts on every ROM curve.
# edwards25519 has no signing and times its key load instead.
SCA_CURVES := p256 p224 b283 b233 ed25519
SCA_OPERATIONS := kp ecdh keygen sign
SCA_OPERATIONS_ed25519 := kp ecdh keygen keyload
sca_operations = $(or $(SCA_OPERATIONS_$(1)),$(SCA_OPERATIONS))
SCA_HASH_FULL := $(addprefix test-top-trace-hash-,$(SCA_CURVES))
SCA_HASH_SHORT := test-top-trace-hash-p256-short test-top-trace-hash-ed25519-short
SCA_TIME_FULL := $(foreach c,$(SCA_CURVES),$(addprefix test-top-const-time-$(c)-,$(call sca_operations,$(c))))
SCA_TIME_SHORT := test-top-const-time-p256-short test-top-const-time-b233-short test-top-const-time-ed25519-short
SCA_TESTS := test-top-trace-hash-b233 $(SCA_HASH_SHORT) $(SCA_TIME_SHORT) test-top-dom test-top-dom-ed25519
SCA_SIGNOFF := $(filter-out test-top-trace-hash-b233,$(SCA_HASH_FULL)) $(SCA_TIME_FULL)

TOP_TEST_TARGETS := $(foreach t,$(TOP_TESTS),$(word 1,$(subst :, ,$(t))))
TOP_TEST_TARGETS += test-core-sign-mask test-core-ladder-slots
TOP_TEST_TARGETS += $(SCA_TESTS) $(SCA_SIGNOFF)
# Three nine-word ladders take test-top-loaded-wide-nine to 3.1 million cycles. The others here
# take three to eight CPU-minutes each, too long for the per-landing CI on two cores.
TOP_LONG := test-top-loaded-wide-nine test-top-curve-switch test-top-keyload test-top-ladder-length \
  test-top-key-sweep test-top-curve-change test-top-fault-proto test-top-fault-secret test-top-loaded-wide
# These repeat checks that other tests make in CI (doc/testplan.rst, Where the tests run)
TOP_LONG += test-top-loaded-curves test-top-kp test-top-sign test-top-ecdh test-top-sign-order-words
TOP_LONG += test-top-verify-cofactor test-top-sign-redraw test-top-random-mix-full
# Two binary verifications of 134,000 and 167,000 cycles, 81 CPU-seconds with coverage counters
TOP_LONG += test-top-cover-words
# Ten binary ladders of five to nine words (degree 320 to 576)
TOP_LONG += test-top-binary-full-words-wide
TOP_LONG += test-top-edwards-eddsa-full test-top-edwards-loaded-nine test-top-edwards-curve-change-full
TOP_SIGNOFF := $(TOP_LONG) $(SCA_SIGNOFF)
TOP_SIM := $(TOP_BUILD)/Vipk_top_tests
# Cover points, bound into this model only, and no counters in the four cores (dv/cover/top.vlt)
COVER_SOURCES := $(if $(COVERAGE_FLAGS),$(sort $(wildcard dv/cover/*.sv)) dv/cover/top.vlt)
TOP_SOURCES := dv/top/main.cc $(wildcard dv/top/test_*.cc)

TOP_TRACE_SIM := $(TOP_BUILD)/trace/Vipk_top_trace
TOP_TRACE_SOURCES := $(TOP_SOURCES) dv/top/trace_hash.cc dv/top/activity_trace.cc dv/sca/dom_test.cc

.PHONY: $(TOP_TEST_TARGETS) test-top-activity-trace test-top-trace-hash test-top-const-time \
  $(addprefix test-top-const-time-,$(SCA_CURVES))

# Each runs its four curves at full counts
test-top-trace-hash test-top-const-time: %: $(addprefix %-,$(SCA_CURVES))
$(foreach c,$(SCA_CURVES),$(eval test-top-const-time-$(c): $(addprefix test-top-const-time-$(c)-,$(call sca_operations,$(c)))))

ifneq ($(wildcard rtl/ipk_top.f),)
TESTS += $(filter-out $(TOP_SIGNOFF),$(TOP_TEST_TARGETS))
SIGNOFF_TESTS += $(TOP_SIGNOFF)

# The model is verilated and compiled once into a library. Test sources link against it, so a
# change to a test rebuilds only that test's object. model_access.vlt makes the registers that
# the fault and zeroize checks reach public.
TOP_MODEL_DIR := $(TOP_BUILD)/obj
TOP_MODEL := $(TOP_MODEL_DIR)/libVipk_top.a
TOP_VERILATED := $(TOP_MODEL_DIR)/libverilated.a
TOP_OBJECTS := $(patsubst dv/top/%.cc,$(TOP_BUILD)/tests/%.o,$(TOP_SOURCES))
TOP_VM_FLAGS := -DVM_COVERAGE=$(if $(COVERAGE_FLAGS),1,0) -DVM_SC=0 -DVM_TIMING=0 -DVM_TRACE=0 -DVM_TRACE_FST=0 -DVM_TRACE_VCD=0 -DVM_TRACE_SAIF=0

# Ring pointer checks of formal/host, bound into this build's scheduler
TOP_BINDS := formal/host/ipk_ring_bind.sv

$(TOP_MODEL): rtl/ipk_top.f $(TOP_RTL) $(TOP_BINDS) dv/top/model_access.vlt $(COVER_SOURCES)
	@mkdir -p $(TOP_BUILD)
	$(VERILATOR) --cc --build -O2 --assert --x-initial unique --x-assign unique $(COVERAGE_FLAGS) \
	  -Irtl rtl/lint/waivers.vlt dv/top/model_access.vlt -f rtl/ipk_top.f $(TOP_BINDS) $(COVER_SOURCES) --top-module ipk_top \
	  -Mdir $(TOP_MODEL_DIR) --build-jobs $(JOBS) --output-groups 0 $(call sim_opt,-O2)

$(TOP_VERILATED): $(TOP_MODEL)

$(TOP_BUILD)/tests/%.o: dv/top/%.cc $(TOP_HEADERS) $(TOP_MODEL)
	@mkdir -p $(dir $@)
	$(MODEL_CXX) $(TOP_CXXFLAGS) $(TOP_VM_FLAGS) -I$(TOP_MODEL_DIR) $(VERILATOR_INCLUDES) -c $< -o $@

$(TOP_SIM): $(TOP_OBJECTS) $(TOP_MODEL) $(TOP_VERILATED) $(MODEL_LIB)
	$(MODEL_CXX) $(TOP_OBJECTS) $(TOP_MODEL) $(TOP_VERILATED) $(MODEL_LIB) -lcrypto -pthread -latomic -o $@

# A second model for the activity trace and the control-trace hash, in which the registers and
# control fields of the signal lists (dv/sca/unit.mk) are public. Public variables cannot be split,
# so bit-sliced adders show up as UNOPTFLAT; that warning is about simulation speed only and is off
# in this build.
$(TOP_TRACE_SIM): rtl/ipk_top.f $(TOP_RTL) $(TOP_TRACE_SOURCES) $(TOP_HEADERS) $(MODEL_LIB) $(SCA_VLT)
	@mkdir -p $(TOP_BUILD)
	$(VERILATOR) --cc --exe --build -O2 --assert --x-initial unique --x-assign unique -Wno-UNOPTFLAT \
	  -Irtl rtl/lint/waivers.vlt $(SCA_VLT) -f rtl/ipk_top.f --top-module ipk_top \
	  -Mdir $(TOP_BUILD)/trace -o Vipk_top_trace --build-jobs $(JOBS) $(call sim_opt,-O1) \
	  -CFLAGS "-DIPK_TRACE_BUILD $(subst -Idv,-I$(CURDIR)/dv,$(subst -Iinclude,-I$(CURDIR)/include,$(filter-out -O2,$(TOP_CXXFLAGS))))" \
	  -LDFLAGS "$(abspath $(MODEL_LIB)) -lcrypto" \
	  $(TOP_TRACE_SOURCES)

# Control-trace hash and key-independent timing, and the difference-of-means test. Each batch of
# the first two runs four jobs at once, one on each core. The test plan gives the scalar counts
# and the time each target takes. The timing test's full count is the five edge scalars and 67
# random ones, a multiple of four.
SCA_HASH_RUNS := 64
SCA_HASH_SHORT_RUNS := 8
SCA_TIME_RUNS := 72
SCA_TIME_SHORT_RUNS := p256:8 p224:8 b283:8 b233:8 ed25519:8
# The ROM curves share the seeds 112 and 140, and edwards25519 has its own
SCA_HASH_SEED_ed25519 := 192
SCA_TIME_SEED_ed25519 := 193
sca_hash_seed = $(or $(SCA_HASH_SEED_$(1)),112)
sca_time_seed = $(or $(SCA_TIME_SEED_$(1)),140)

define sca_curve_rules
test-top-trace-hash-$(1): $(TOP_TRACE_SIM) $(SCA_CONTROL)
	$$(call run_top_test,$$@,$(TOP_TRACE_SIM) +test=trace-hash +seed=$(call sca_hash_seed,$(1)) +curves=$(1) +runs_$(1)=$(SCA_HASH_RUNS) \
	  +control=$(SCA_CONTROL) +verilator+rand+reset+2)

test-top-trace-hash-$(1)-short: $(TOP_TRACE_SIM) $(SCA_CONTROL)
	$$(call run_top_test,$$@,$(TOP_TRACE_SIM) +test=trace-hash +seed=$(call sca_hash_seed,$(1)) +curves=$(1) +runs_$(1)=$(SCA_HASH_SHORT_RUNS) \
	  +control=$(SCA_CONTROL) +verilator+rand+reset+2)

$(addprefix test-top-const-time-$(1)-,$(call sca_operations,$(1))): test-top-const-time-$(1)-%: $(TOP_SIM)
	$$(call run_top_test,$$@,$(TOP_SIM) +test=const-time +seed=$(call sca_time_seed,$(1)) +curves=$(1) +operations=$$* \
	  +runs_$(1)=$(SCA_TIME_RUNS) +verilator+rand+reset+2 $$(call coverage_file,$$@))

test-top-const-time-$(1)-short: $(TOP_SIM)
	$$(call run_top_test,$$@,$(TOP_SIM) +test=const-time +seed=$(call sca_time_seed,$(1)) +curves=$(1) +runs_$(1)=$(2) +verilator+rand+reset+2 $$(call coverage_file,$$@))
endef
$(foreach c,$(SCA_CURVES),$(eval $(call sca_curve_rules,$(c),$(patsubst $(c):%,%,$(filter $(c):%,$(SCA_TIME_SHORT_RUNS))))))

# The list is held in a variable, because a comma would end the argument of call
SCA_DOM_CURVES := p256,p224,b233,b283
test-top-dom: $(TOP_TRACE_SIM) $(SCA_CONTROL)
	$(call run_top_test,$@,$(TOP_TRACE_SIM) +test=dom +seed=141 +curves=$(SCA_DOM_CURVES) +registers=$(SCA_REGISTERS) \
	  +control=$(SCA_CONTROL) +verilator+rand+reset+2)

test-top-dom-ed25519: $(TOP_TRACE_SIM) $(SCA_CONTROL)
	$(call run_top_test,$@,$(TOP_TRACE_SIM) +test=dom +seed=194 +curves=ed25519 +registers=$(SCA_REGISTERS) \
	  +control=$(SCA_CONTROL) +verilator+rand+reset+2)

# The multiplier's request port in each core is watched through the trace model, where the control list makes it public
test-core-sign-mask: $(TOP_TRACE_SIM)
	$(call run_top_test,$@,$(TOP_TRACE_SIM) +test=sign-mask +seed=137 +verilator+rand+reset+2)

test-core-ladder-slots: $(TOP_TRACE_SIM)
	$(call run_top_test,$@,$(TOP_TRACE_SIM) +test=ladder-slots +seed=138 +verilator+rand+reset+2)

# Secret scalars and keys against every register word, read through the trace model's register list
TESTS += test-top-key-watch
.PHONY: test-top-key-watch
test-top-key-watch: $(TOP_TRACE_SIM) $(SCA_REGISTERS)
	$(call run_top_test,$@,$(TOP_TRACE_SIM) +test=key-watch +seed=157 +registers=$(SCA_REGISTERS) +verilator+rand+reset+2)

define top_test_rule
$(word 1,$(1)): $(TOP_SIM)
	$$(call run_top_test,$$@,$(TOP_SIM) +test=$(word 2,$(1)) +seed=$(word 3,$(1)) $(TOP_ARGS_$(word 1,$(1))) +verilator+rand+reset+2 $$(call coverage_file,$$@))
endef
$(foreach t,$(TOP_TESTS),$(eval $(call top_test_rule,$(subst :, ,$(t)))))

else
ifneq ($(filter test $(TOP_TEST_TARGETS),$(MAKECMDGOALS)),)
$(info top-level tests not run: rtl/ipk_top.f does not exist yet)
endif

$(TOP_TEST_TARGETS):
	@echo "$@: rtl/ipk_top.f does not exist, so ipk_top cannot be built"
	@exit 1
endif
