TOP_TESTS += test-top

TOP_DIR := $(BUILD)/top
TOP_SOURCES := $(wildcard dv/top/*.cpp) $(wildcard dv/model/*.cpp)
TOP_VFLAGS := -CFLAGS "-std=c++17 -I$(abspath dv/top) -I$(abspath dv/model)" --output-split 10000 --output-split-cfuncs 500
TOP_VFLAGS += $(abspath dv/top/tb_probe.sv) +define+MTR_CHOICE_HOOK $(TOP_EXTRA_VFLAGS)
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
	pivot_imag:121 \
	throughput2:130 \
	throughput2_burst:131 \
	isolation:140 \
	stall_deadline:141 \
	slot_reconfig:150 \
	one_layer_group:151 \
	fullscale_loaded:152 \
	arrival_profiles:153 \
	four_tenants:154 \
	four_tenants_admm:155 \
	reserved_wait:156 \
	admm_k5_mmse:157 \
	admm_bundle2_k8:158 \
	admm_iters:159 \
	admm_mmse_mix:160 \
	admm_auto:161 \
	admm_two_refused:162 \
	charge_ul_dl:163 \
	dl_layers:164 \
	dl_abort:165 \
	dl_soft_reset:166 \
	ul_dl_boundary:167 \
	dl_est_load:168 \
	dl_stall_ul:169 \
	cov_push_window:170 \
	cov_bundles_floor:171 \
	cov_overflow:172 \
	cov_partition:173 \
	cov_registers:174 \
	cov_reset_sweep:175 \
	cfg_commit_zf:180 \
	cfg_commit_auto:181 \
	cfg_commit_batch:182 \
	cfg_auto_count_reset:183 \
	cfg_budget_push:184 \
	late_refusal:176 \
	sched_flood:177 \
	mix4:178 \
	isolation_mix:179

TOP_NAMES := $(foreach c,$(TOP_CASES),$(word 1,$(subst :, ,$(c))))
top_seed = $(word 2,$(subst :, ,$(filter $(1):%,$(TOP_CASES))))

.PHONY: test-top top-build $(addprefix top-run-,$(TOP_NAMES))

top-build:
	$(call vl_build,$(TOP_DIR),mtr_top,$(TOP_PARAMS),$(TOP_SOURCES),$(TOP_VFLAGS))

$(addprefix top-run-,$(TOP_NAMES)): top-run-%:
	$(call vl_run,top/$*,$(TOP_DIR),$(call top_seed,$*),+test=$* $(top_args_$*))

top-run-%: TEST_TIMEOUT = $(TOP_RUN_TIMEOUT)

# Plusargs of a test, where it has any. The full slot and the 200 isolation
# scenarios run from their own targets below.
THROUGHPUT_SYMBOLS ?= 4
ISOLATION_FULL_SCENARIOS ?= 2
top_args_throughput2 = +symbols=$(THROUGHPUT_SYMBOLS)
top_args_throughput2_burst = +symbols=$(THROUGHPUT_SYMBOLS)
top_args_isolation = +scenarios=$(ISOLATION_FULL_SCENARIOS)
MIX4_SYMBOLS ?= 3
ISOLATION_MIX_FULL_SCENARIOS ?= 1
top_args_isolation_mix = +scenarios=$(ISOLATION_MIX_FULL_SCENARIOS)
top_args_mix4 = +symbols=$(MIX4_SYMBOLS)

# One build, then every test as its own run of the same binary, in parallel.
test-top:
	@$(MAKE) --no-print-directory top-build
	@rm -f $(TOP_DIR)/run_top_*.log
	@$(MAKE) --no-print-directory -j $(NUM) $(addprefix top-run-,$(TOP_NAMES))
	@failed=0; for c in $(TOP_CASES); do \
	  name=$${c%%:*}; seed=$${c##*:}; log=$(TOP_DIR)/run_top_$${name}_$${seed}.log; \
	  if ! grep -q '^PASS' $$log 2>/dev/null || grep -q '^FAIL' $$log 2>/dev/null; then \
	    grep -q "^top/$$name	" $(KNOWN_FAILURES) 2>/dev/null || failed=$$((failed + 1)); fi; \
	done; \
	grep -h 'MEASURE' $(TOP_DIR)/run_top_*.log 2>/dev/null | sed 's/^\[ *[0-9]*\] //'; \
	echo "top-level tests: $$failed of $(words $(TOP_CASES)) failed"; [ $$failed -eq 0 ]

# LAYOUT-SIZE TOP
# The isolation scenarios run at 8 antennas and 4 layers, where a scenario
# of two runs takes about a second, so make test holds ISOLATION_SCENARIOS of them.
TOP_TESTS += test-top-small
TOP_SMALL_DIR := $(BUILD)/top_small
TOP_SMALL_PARAMS := ANT=8 LAY=4 TEN=4
ISOLATION_SCENARIOS ?= 50
ISOLATION_SEED := 1000
ISOLATION_MIX_SCENARIOS ?= 10
ISOLATION_MIX_SEED := 2000

.PHONY: test-top-small top-small-build test-isolation test-throughput2-slot test-mix4-slot

top-small-build:
	$(call vl_build,$(TOP_SMALL_DIR),mtr_top,$(TOP_SMALL_PARAMS),$(TOP_SOURCES),$(TOP_VFLAGS))

test-top-small: TEST_TIMEOUT = $(TOP_RUN_TIMEOUT)
test-top-small:
	@$(MAKE) --no-print-directory top-small-build
	$(call vl_run,top_small/isolation,$(TOP_SMALL_DIR),$(ISOLATION_SEED),+test=isolation +scenarios=$(ISOLATION_SCENARIOS))
	$(call vl_run,top_small/isolation_mix,$(TOP_SMALL_DIR),$(ISOLATION_MIX_SEED),+test=isolation_mix +scenarios=$(ISOLATION_MIX_SCENARIOS))
	@grep -h 'MEASURE' $(TOP_SMALL_DIR)/run_top_small_isolation_$(ISOLATION_SEED).log \
	  $(TOP_SMALL_DIR)/run_top_small_isolation_mix_$(ISOLATION_MIX_SEED).log 2>/dev/null | sed 's/^\[ *[0-9]*\] //'

test-isolation:
	@$(MAKE) --no-print-directory test-top-small ISOLATION_SCENARIOS=200 ISOLATION_MIX_SCENARIOS=100

# The whole slot of 14 symbols of both throughput cases, at full size.
test-throughput2-slot: TEST_TIMEOUT = $(TOP_RUN_TIMEOUT)
test-throughput2-slot:
	@$(MAKE) --no-print-directory top-build
	$(call vl_run,top/throughput2_slot,$(TOP_DIR),130,+test=throughput2 +symbols=14)
	$(call vl_run,top/throughput2_burst_slot,$(TOP_DIR),131,+test=throughput2_burst +symbols=14)
	@grep -h 'MEASURE' $(TOP_DIR)/run_top_throughput2*_slot_*.log | sed 's/^\[ *[0-9]*\] //'

# The 100 + 40 + 40 + 20 MHz mix over a whole slot at full size.
test-mix4-slot: TEST_TIMEOUT = $(TOP_RUN_TIMEOUT)
test-mix4-slot:
	@$(MAKE) --no-print-directory top-build
	$(call vl_run,top/mix4_slot,$(TOP_DIR),178,+test=mix4 +symbols=14)
	@grep -h 'MEASURE' $(TOP_DIR)/run_top_mix4_slot_*.log | sed 's/^\[ *[0-9]*\] //'

# EVERY TOP TEST AT THE LAYOUT SIZE
# Tests listed here are not run at 8 antennas and 4 layers. Each measures the
# 11,400-cycle latency target of two 100 MHz carriers of 273 PRBs, and the
# coefficient memory of the layout build holds 64 PRBs per tenant of two.
# throughput2, throughput2_burst: two MMSE carriers at 16 layers
# arrival_profiles: two MMSE carriers under bursty arrivals
# admm_mmse_mix: one ADMM carrier at K = 3 beside one MMSE carrier
TOP_SMALL_SKIP := throughput2 throughput2_burst arrival_profiles admm_mmse_mix
TOP_SMALL_CASES := $(filter-out $(addsuffix :%,$(TOP_SMALL_SKIP)),$(TOP_CASES))
TOP_SMALL_NAMES := $(foreach c,$(TOP_SMALL_CASES),$(word 1,$(subst :, ,$(c))))

TOP_TESTS += test-top-small-all
.PHONY: test-top-small-all $(addprefix top-small-run-,$(TOP_SMALL_NAMES))

$(addprefix top-small-run-,$(TOP_SMALL_NAMES)): top-small-run-%:
	$(call vl_run,top_small/$*,$(TOP_SMALL_DIR),$(call top_seed,$*),+test=$* $(top_args_$*))

top-small-run-%: TEST_TIMEOUT = $(TOP_RUN_TIMEOUT)

test-top-small-all:
	@$(MAKE) --no-print-directory top-small-build
	@for c in $(TOP_SMALL_CASES); do rm -f $(TOP_SMALL_DIR)/run_top_small_$${c%%:*}_$${c##*:}.log; done
	@$(MAKE) --no-print-directory -j $(NUM) $(addprefix top-small-run-,$(TOP_SMALL_NAMES))
	@failed=0; for c in $(TOP_SMALL_CASES); do \
	  name=$${c%%:*}; seed=$${c##*:}; log=$(TOP_SMALL_DIR)/run_top_small_$${name}_$${seed}.log; \
	  if ! grep -q '^PASS' $$log 2>/dev/null || grep -q '^FAIL' $$log 2>/dev/null; then \
	    grep -q "^top_small/$$name	" $(KNOWN_FAILURES) 2>/dev/null || failed=$$((failed + 1)); fi; \
	done; \
	echo "top-level tests at the layout size: $$failed of $(words $(TOP_SMALL_CASES)) failed," \
	  "$(words $(TOP_SMALL_SKIP)) not run there"; [ $$failed -eq 0 ]
