ifndef ACCURACY_MK
ACCURACY_MK := 1

UNIT_TESTS += test-accuracy

ACCURACY_DIR := $(BUILD)/accuracy

# $(call accuracy_run,NAME,SOURCE) builds one measurement against the model library and records its result line.
define accuracy_run
	@mkdir -p $(ACCURACY_DIR); log=$(ACCURACY_DIR)/$(1).log; \
	if ! { $(call lib_make,$(MODEL_LIB)) && \
	    g++ -std=c++17 -O2 -Wall -Idv/model -o $(ACCURACY_DIR)/$(1) $(2) $(MODEL_LIB); } \
	    > $(ACCURACY_DIR)/$(1).build.log 2>&1; then \
	  tail -n 20 $(ACCURACY_DIR)/$(1).build.log; echo "FAIL accuracy $(1) (build)" | tee -a $(TEST_RESULTS); \
	else \
	  $(ACCURACY_DIR)/$(1) > $$log 2>&1; cat $$log; \
	  if grep -q '^PASS' $$log && ! grep -q '^FAIL' $$log; then grep '^PASS' $$log >> $(TEST_RESULTS); \
	  else { grep '^FAIL' $$log || echo "FAIL accuracy $(1) (no result line)"; } >> $(TEST_RESULTS); fi; \
	fi
endef

test-accuracy:
	$(call accuracy_run,symbol_error,dv/accuracy/symbol_error.cpp)
	$(call accuracy_run,ber,dv/accuracy/ber.cpp)
	$(call accuracy_run,admm_ber,dv/accuracy/admm_ber.cpp)
	$(call accuracy_run,zf_error,dv/accuracy/zf_error.cpp)

endif
