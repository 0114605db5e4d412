# Transaction-level reference model, built once and linked by the top-level tests
MODEL_DIR := $(BUILD)/model
# OBJCACHE (ccache in CI) also serves the model and the top-level test objects, which every
# mutant copy of a top-level row compiles again
MODEL_CXX ?= $(strip $(OBJCACHE) g++)
MODEL_CXXFLAGS := -std=c++17 -O2 -g -Wall -Wextra -Wno-deprecated-declarations -Idv/model -Iinclude
MODEL_SOURCES := dv/model/ipk_curve.cc dv/model/ipk_ops.cc dv/model/ipk_job.cc dv/model/ipk_eddsa.cc
MODEL_HEADERS := $(wildcard dv/model/*.h) include/ipk_regs.h
MODEL_OBJECTS := $(patsubst dv/model/%.cc,$(MODEL_DIR)/%.o,$(MODEL_SOURCES))
MODEL_LIB := $(MODEL_DIR)/libipk_model.a

TESTS += test-model

$(MODEL_DIR)/%.o: dv/model/%.cc $(MODEL_HEADERS)
	@mkdir -p $(MODEL_DIR)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -c $< -o $@

$(MODEL_LIB): $(MODEL_OBJECTS)
	rm -f $@
	ar rcs $@ $^

MODEL_TEST_SOURCES := dv/model/model_test.cc dv/model/job_test.cc dv/model/edwards_test.cc

$(MODEL_DIR)/model_test: $(MODEL_TEST_SOURCES) $(MODEL_LIB) $(MODEL_HEADERS) dv/top/curve_builders.h
	$(MODEL_CXX) $(MODEL_CXXFLAGS) $(MODEL_TEST_SOURCES) $(MODEL_LIB) -lcrypto -o $@

test-model: $(MODEL_DIR)/model_test
	@mkdir -p $(BUILD)/results
	@rm -f $(BUILD)/results/$@.pass
	$(MODEL_DIR)/model_test > $(BUILD)/results/$@.log 2>&1 && touch $(BUILD)/results/$@.pass; \
	  tail -1 $(BUILD)/results/$@.log; test -f $(BUILD)/results/$@.pass
