UNIT_TESTS += test-model test-model-ring test-model-py

MODEL_SRCS := $(wildcard dv/model/*.cpp)
MODEL_CXX ?= $(CCACHE) g++
MODEL_CXXFLAGS := -std=c++17 -O2 -Wall -Wextra -Idv/model
MODEL_DIR := $(BUILD)/unit/model
MODEL_OBJS := $(patsubst dv/model/%.cpp,$(MODEL_DIR)/obj/%.o,$(MODEL_SRCS))
MODEL_LIB := $(MODEL_DIR)/libmtr_model.a

# REFERENCE MODEL LIBRARY
# Every testbench links $(MODEL_LIB) and makes it with lib_make. Its objects go through ccache,
# so the copies of the tree that the mutants build find them there.
$(MODEL_DIR)/obj/%.o: dv/model/%.cpp dv/model/mtr_model.h
	@mkdir -p $(dir $@)
	@$(MODEL_CXX) $(MODEL_CXXFLAGS) -c $< -o $@

$(MODEL_LIB): $(MODEL_OBJS)
	@rm -f $@; ar rcs $@ $^

# $(call model_cxx,OUTPUT,SOURCE) links one program against the model, 0 on success.
model_cxx = { $(call lib_make,$(MODEL_LIB)) > $(MODEL_DIR)/lib.log 2>&1 && $(MODEL_CXX) $(MODEL_CXXFLAGS) -o $(1) $(2) $(MODEL_LIB) > $(1).build.log 2>&1; }

# SELF-TEST
MODEL_TEST_SRCS := dv/unit/model/model_test.cpp dv/unit/model/model_test_admm_dl.cpp dv/unit/model/model_test_arb.cpp dv/unit/model/model_test_drain.cpp dv/unit/model/model_test_drain_sim.cpp

test-model:
	@mkdir -p $(MODEL_DIR); log=$(MODEL_DIR)/run.log; \
	if ! $(call model_cxx,$(MODEL_DIR)/model_test,$(MODEL_TEST_SRCS)); then \
	  tail -n 20 $(MODEL_DIR)/lib.log $(MODEL_DIR)/model_test.build.log; \
	  echo "FAIL model (build, see $(MODEL_DIR))" | tee -a $(TEST_RESULTS); \
	elif $(MODEL_DIR)/model_test > $$log 2>&1 && grep -q '^PASS' $$log && ! grep -q '^FAIL' $$log; then \
	  echo "PASS model" | tee -a $(TEST_RESULTS); \
	else \
	  grep '^FAIL' $$log | head -n 20; echo "FAIL model (see $$log)" | tee -a $(TEST_RESULTS); \
	fi

# RING SIMULATION of the drain turn examples against the model's ring bound
test-model-ring: test-model
	@log=$(MODEL_DIR)/ring.log; \
	if [ ! -x $(MODEL_DIR)/model_test ]; then \
	  echo "FAIL model-ring (no model_test, see $(MODEL_DIR))" | tee -a $(TEST_RESULTS); \
	elif $(MODEL_DIR)/model_test ring > $$log 2>&1 && grep -q '^PASS' $$log && ! grep -q '^FAIL' $$log; then \
	  echo "PASS model-ring" | tee -a $(TEST_RESULTS); \
	elif grep -q "^model-ring	" $(KNOWN_FAILURES) 2>/dev/null; then \
	  grep '^FAIL' $$log | head -n 20; echo "XFAIL model-ring (known failure, see $$log)" | tee -a $(TEST_RESULTS); \
	else \
	  grep '^FAIL' $$log | head -n 20; echo "FAIL model-ring (see $$log)" | tee -a $(TEST_RESULTS); \
	fi

# WORKED EXAMPLES of the scheduling section and the microarchitecture notes, printed from the model
.PHONY: model-examples
model-examples:
	@$(call model_cxx,$(MODEL_DIR)/model_examples,dv/unit/model/model_examples.cpp) || \
	  { tail -n 20 $(MODEL_DIR)/lib.log $(MODEL_DIR)/model_examples.build.log; exit 1; }
	@$(MODEL_DIR)/model_examples

# SYMBOL LENGTH that admission needs for an ADMM or AUTO tenant whose batches do not alternate with
# another tenant's, and the rated symbol beside an MMSE carrier, from the model's cycle simulation
.PHONY: model-lone
model-lone:
	@mkdir -p $(MODEL_DIR)
	@$(call model_cxx,$(MODEL_DIR)/model_test,$(MODEL_TEST_SRCS)) || \
	  { tail -n 20 $(MODEL_DIR)/lib.log $(MODEL_DIR)/model_test.build.log; exit 1; }
	@$(MODEL_DIR)/model_test lone

# PYTHON CROSS-CHECKS of the double path and the QAM labels
test-model-py:
	@mkdir -p $(MODEL_DIR); log=$(MODEL_DIR)/crosscheck.log; \
	if ! $(call model_cxx,$(MODEL_DIR)/model_dump,dv/unit/model/model_dump.cpp); then \
	  echo "FAIL model crosscheck (build of model_dump, see $(MODEL_DIR))" | tee -a $(TEST_RESULTS); \
	elif [ ! -x "$(PYTHON)" ]; then \
	  echo "FAIL model crosscheck (no Python at $(PYTHON))" | tee -a $(TEST_RESULTS); \
	else \
	  $(PYTHON) dv/py/crosscheck.py $(MODEL_DIR)/model_dump > $$log 2>&1; cat $$log; \
	  if grep -q '^PASS' $$log && ! grep -q '^FAIL' $$log; then grep '^PASS' $$log >> $(TEST_RESULTS); \
	  else { grep '^FAIL' $$log || echo "FAIL model crosscheck (see $$log)"; } >> $(TEST_RESULTS); fi; \
	fi

-include dv/accuracy/test.mk
