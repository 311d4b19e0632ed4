TOP_TESTS += test-top

TOP_DIR := $(BUILD)/top
TOP_SOURCES := $(wildcard dv/top/*.cpp) $(wildcard dv/model/*.cpp)
TOP_VFLAGS := -CFLAGS "-std=c++17 -I$(abspath dv/top) -I$(abspath dv/model)" --output-split 10000 --output-split-cfuncs 500
TOP_VFLAGS += $(TOP_EXTRA_VFLAGS)
TOP_PARAMS := ANT=64 LAY=16 TEN=4
TOP_RUN_TIMEOUT ?= 900

# Test name and its fixed seed
TOP_CASES := \
	registers:101 \
	mmse_layers:102 \
	mmse_masks:103 \
	mmse_bundles:104 \
	mmse_fullscale:105 \
	pivot_floor:106 \
	throughput16:107 \
	backpressure:108 \
	latency:109 \
	filter_build:110 \
	reset_mid:111 \
	desc_errors:112 \
	est_abort:113 \
	lockstep:114 \
	ul_abort:115 \
	soft_reset:116 \
	rx_no_gap:117 \
	ul_abort_tenant3:118 \
	bank_shadow:119 \
	variance_range:120 \
	pivot_imag:121

TOP_NAMES := $(foreach c,$(TOP_CASES),$(word 1,$(subst :, ,$(c))))
top_seed = $(word 2,$(subst :, ,$(filter $(1):%,$(TOP_CASES))))

.PHONY: test-top top-build $(addprefix top-run-,$(TOP_NAMES))

top-build:
	$(call vl_build,$(TOP_DIR),mtr_top,$(TOP_PARAMS),$(TOP_SOURCES),$(TOP_VFLAGS))

$(addprefix top-run-,$(TOP_NAMES)): top-run-%:
	$(call vl_run,top/$*,$(TOP_DIR),$(call top_seed,$*),+test=$*)

top-run-%: TEST_TIMEOUT = $(TOP_RUN_TIMEOUT)

# One build, then every test as its own run of the same binary, in parallel.
test-top:
	@$(MAKE) --no-print-directory top-build
	@rm -f $(TOP_DIR)/run_top_*.log
	@$(MAKE) --no-print-directory -j $(NUM) $(addprefix top-run-,$(TOP_NAMES))
	@failed=0; for c in $(TOP_CASES); do \
	  name=$${c%%:*}; seed=$${c##*:}; log=$(TOP_DIR)/run_top_$${name}_$${seed}.log; \
	  if ! grep -q '^PASS' $$log 2>/dev/null || grep -q '^FAIL' $$log 2>/dev/null; then failed=$$((failed + 1)); fi; \
	done; \
	grep -h 'MEASURE' $(TOP_DIR)/run_top_*.log 2>/dev/null | sed 's/^\[ *[0-9]*\] //'; \
	echo "top-level tests: $$failed of $(words $(TOP_CASES)) failed"; [ $$failed -eq 0 ]
