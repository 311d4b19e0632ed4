TOP_TESTS += test-top

TOP_DIR := $(BUILD)/top
TOP_SOURCES := $(wildcard dv/top/*.cpp) $(wildcard dv/model/*.cpp)
TOP_TB = $(wildcard dv/top/*.cpp) $(MODEL_LIB)
TOP_VFLAGS := -CFLAGS "-std=c++17 -I$(abspath dv/top) -I$(abspath dv/model)" --output-split 10000 --output-split-cfuncs 500 --output-groups 0
# The DFG pass numbers its temporaries across the whole design, so a one-line mutant renamed
# them all and recompiled every file of the full-size top. Without it a mutant recompiles the
# few files that changed, and the simulation runs as fast.
TOP_VFLAGS += -fno-dfg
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
	dl_zf_beside_mmse:142 \
	egress_share:143 \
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
	cfg_deadline_job:185 \
	cfg_lead_job:186 \
	cfg_llr_scale_job:187 \
	cfg_dl_gain_job:188 \
	cfg_strobe_edge:189 \
	late_refusal:176 \
	admit_strobe_charge:219 \
	sched_flood:177 \
	mix4:178 \
	isolation_mix:179 \
	isolation_admm_load:185 \
	isolation_admm_fast:187 \
	isolation_admm:186

# Turn-credit arbiter and host page
TOP_CASES += \
	arb_rsv20:190 \
	arb_quantum_one:191 \
	arb_debt:192 \
	arb_disable_live:193 \
	arb_enable_refused:194 \
	arb_zf_boundary:195 \
	arb_auto_late:196 \
	arb_strobe_choice:197 \
	arb_shift_ring:198

# Drain turns
TOP_CASES += \
	arb_auto_drain:198 \
	arb_auto_late_mmse:199 \
	arb_admm_cover:200 \
	arb_drain_egress:201 \
	arb_drain_reset:202 \
	arb_drain_job_end:203

# ADMM tile term, AUTO budgets and hold order
TOP_CASES += \
	admm_short_batch_cost:204 \
	auto_budget_lowered:205 \
	hold_order:5 \
	hold_order_s8:8

# Soft reset against ended jobs, job starts sixteen jobs apart, and a faulted DL header
TOP_CASES += \
	reset_closed_ul:210 \
	reset_closed_dl:211 \
	job_id_wrap_ul:212 \
	job_id_wrap_dl:213 \
	dl_power_wrap:214 \
	dl_fault_scale:215

# Two ADMM carriers at low K
TOP_CASES += \
	admm_two_carriers:216

# Soft reset against a moved egress partition and against close reports of other tenants
TOP_CASES += \
	reset_kept_partition:217 \
	reset_close_contention:218

# Egress partition of a disabled tenant counted until its last beat has left
TOP_CASES += \
	egress_busy_unlock:230

# Two tile shadow sets and UL headers named by the scheduler
TOP_CASES += \
	admm_tile_order:240 \
	admm_k1_gap:241 \
	dl_fault_scale_first:242

# Soft reset against the tile shadow sets and against a waiting demapper parameter set
TOP_CASES += \
	review_pf_drop_sweep:250 \
	review_dummy_order:251 \
	review_dl_drop:252

# One ADMM or AUTO carrier alone, and an ADMM carrier beside an MMSE carrier, against the interval
TOP_CASES += \
	interval_admm_lone:260 \
	interval_auto_lone:261 \
	interval_admm_mmse:262

# Tests listed here run at 8 antennas and 4 layers only, because their cases do not need the
# full-size array and the layout build runs them in a fraction of the time.
TOP_FULL_SKIP := arb_auto_late_mmse arb_drain_reset arb_admm_cover arb_drain_egress reset_close_contention
TOP_FULL_CASES = $(filter-out $(addsuffix :%,$(TOP_FULL_SKIP)),$(TOP_CASES))
TOP_FULL_NAMES = $(foreach c,$(TOP_FULL_CASES),$(word 1,$(subst :, ,$(c))))

# Tests that run longest at either size, in that order. They start first, so that no slot
# waits on one of them at the end.
TOP_LONG := isolation isolation_mix isolation_admm arb_drain_reset reset_close_contention isolation_admm_load isolation_admm_fast dl_zf_beside_mmse egress_share throughput2 throughput2_burst sched_flood mix4 arb_shift_ring admm_k5_mmse admm_mmse_mix arrival_profiles latency \
	four_tenants four_tenants_admm admm_two_carriers admm_tile_order admm_k1_gap filter_build ul_dl_boundary dl_layers dl_est_load admm_iters \
	review_dl_drop review_pf_drop_sweep review_dummy_order interval_admm_lone interval_auto_lone interval_admm_mmse
long_first = $(filter $(1),$(TOP_LONG)) $(filter-out $(TOP_LONG),$(1))

TOP_NAMES := $(foreach c,$(TOP_CASES),$(word 1,$(subst :, ,$(c))))
top_seed = $(word 2,$(subst :, ,$(filter $(1):%,$(TOP_CASES))))

.PHONY: test-top top-build $(addprefix top-run-,$(TOP_NAMES))

top-build:
	$(call vl_build,$(TOP_DIR),mtr_top,$(TOP_PARAMS),$(TOP_TB),$(TOP_VFLAGS))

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
ISOLATION_ADMM_SYMBOLS ?= 3
ISOLATION_ADMM_FULL_SCENARIOS ?= 2
top_args_isolation_admm_load = +symbols=$(ISOLATION_ADMM_SYMBOLS)
top_args_isolation_admm_fast = +symbols=$(ISOLATION_ADMM_SYMBOLS)
top_args_isolation_admm = +scenarios=$(ISOLATION_ADMM_FULL_SCENARIOS)

# One build, then every test as its own run of the same binary, in parallel, longest first. The
# recipe makes the build itself, so that make -j starts it as soon as it reaches the target.
test-top:
	@$(MAKE) --no-print-directory top-build
	@rm -f $(TOP_DIR)/run_top_*.log
	@$(MAKE) --no-print-directory $(JOBS) $(addprefix top-run-,$(call long_first,$(TOP_FULL_NAMES)))
	@failed=0; for c in $(TOP_FULL_CASES); do \
	  name=$${c%%:*}; seed=$${c##*:}; log=$(TOP_DIR)/run_top_$${name}_$${seed}.log; \
	  if ! grep -q '^PASS' $$log 2>/dev/null || grep -q '^FAIL' $$log 2>/dev/null; then \
	    grep -q "^top/$$name	" $(KNOWN_FAILURES) 2>/dev/null || failed=$$((failed + 1)); fi; \
	done; \
	grep -h 'MEASURE' $(TOP_DIR)/run_top_*.log 2>/dev/null | sed 's/^\[ *[0-9]*\] //'; \
	echo "top-level tests: $$failed of $(words $(TOP_FULL_CASES)) failed, $(words $(TOP_FULL_SKIP)) run at the layout size only"; \
	[ $$failed -eq 0 ]

# LAYOUT-SIZE TOP
# The isolation scenarios run at 8 antennas and 4 layers, where a scenario is
# short enough that make test holds ISOLATION_SCENARIOS of them.
TOP_SMALL_DIR := $(BUILD)/top_small
TOP_SMALL_PARAMS := ANT=8 LAY=4 TEN=4
ISOLATION_SCENARIOS ?= 50
ISOLATION_SEED := 1000
ISOLATION_MIX_SCENARIOS ?= 10
ISOLATION_MIX_SEED := 2000
ISOLATION_ADMM_SCENARIOS ?= 10
ISOLATION_ADMM_SEED := 3000
ISOLATION_DRAIN_SCENARIOS ?= 4
ISOLATION_DRAIN_SEED := 4000

# Scenario n of a run with seed s has the seed s + n, so the scenarios run as parallel runs of
# ISOLATION_CHUNK each, with the seeds ISOLATION_SEED, ISOLATION_SEED + ISOLATION_CHUNK and so on.
ISOLATION_CHUNK := 10
ISOLATION_SEEDS = $(shell seq $(ISOLATION_SEED) $(ISOLATION_CHUNK) $$(($(ISOLATION_SEED) + $(ISOLATION_SCENARIOS) - 1)))
ISOLATION_MIX_SEEDS = $(shell seq $(ISOLATION_MIX_SEED) $(ISOLATION_CHUNK) $$(($(ISOLATION_MIX_SEED) + $(ISOLATION_MIX_SCENARIOS) - 1)))
ISOLATION_ADMM_SEEDS = $(shell seq $(ISOLATION_ADMM_SEED) $(ISOLATION_CHUNK) $$(($(ISOLATION_ADMM_SEED) + $(ISOLATION_ADMM_SCENARIOS) - 1)))
# A drain scenario runs two slots at 11,400 cycles a symbol, so its runs hold two scenarios each.
ISOLATION_DRAIN_CHUNK := 2
ISOLATION_DRAIN_SEEDS = $(shell seq $(ISOLATION_DRAIN_SEED) $(ISOLATION_DRAIN_CHUNK) $$(($(ISOLATION_DRAIN_SEED) + $(ISOLATION_DRAIN_SCENARIOS) - 1)))

.PHONY: test-top-small top-small-build top-small-isolation top-small-isolation_mix top-small-isolation_admm top-small-isolation_drain \
	test-isolation test-throughput2-slot test-mix4-slot test-isolation-admm-slot

# The layout-size top is built with coverage, and its test runs are the coverage runs.
top-small-build:
	$(call vl_build,$(TOP_SMALL_DIR),mtr_top,$(TOP_SMALL_PARAMS),$(TOP_TB) $(COV_CPP),\
	  $(TOP_VFLAGS) $(COV_VFLAGS) +define+MTR_COV_BIND=mtr_top)

top-small-isolation-%: TEST_TIMEOUT = $(TOP_RUN_TIMEOUT)
top-small-isolation-%:
	$(call vl_run,top_small/isolation,$(TOP_SMALL_DIR),$*,+test=isolation +scenarios=$(ISOLATION_CHUNK))

top-small-isolation: $(addprefix top-small-isolation-,$(ISOLATION_SEEDS))

top-small-isolation_mix-%: TEST_TIMEOUT = $(TOP_RUN_TIMEOUT)
top-small-isolation_mix-%:
	$(call vl_run,top_small/isolation_mix,$(TOP_SMALL_DIR),$*,+test=isolation_mix +scenarios=$(ISOLATION_CHUNK))

top-small-isolation_mix: $(addprefix top-small-isolation_mix-,$(ISOLATION_MIX_SEEDS))

top-small-isolation_admm-%: TEST_TIMEOUT = $(TOP_RUN_TIMEOUT)
top-small-isolation_admm-%:
	$(call vl_run,top_small/isolation_admm,$(TOP_SMALL_DIR),$*,+test=isolation_admm +scenarios=$(ISOLATION_CHUNK))

top-small-isolation_admm: $(addprefix top-small-isolation_admm-,$(ISOLATION_ADMM_SEEDS))

top-small-isolation_drain-%: TEST_TIMEOUT = $(TOP_RUN_TIMEOUT)
top-small-isolation_drain-%:
	$(call vl_run,top_small/isolation_drain,$(TOP_SMALL_DIR),$*,+test=isolation_drain +scenarios=$(ISOLATION_DRAIN_CHUNK))

top-small-isolation_drain: $(addprefix top-small-isolation_drain-,$(ISOLATION_DRAIN_SEEDS))

# make test runs these scenarios beside the other layout-size runs (test-top-small-all).
test-top-small:
	@$(MAKE) --no-print-directory top-small-build
	@$(MAKE) --no-print-directory $(JOBS) top-small-isolation top-small-isolation_mix top-small-isolation_admm \
	  top-small-isolation_drain
	@grep -h 'MEASURE' $(addprefix $(TOP_SMALL_DIR)/run_top_small_isolation_,$(addsuffix .log,$(ISOLATION_SEEDS))) \
	  $(addprefix $(TOP_SMALL_DIR)/run_top_small_isolation_mix_,$(addsuffix .log,$(ISOLATION_MIX_SEEDS))) \
	  $(addprefix $(TOP_SMALL_DIR)/run_top_small_isolation_admm_,$(addsuffix .log,$(ISOLATION_ADMM_SEEDS))) \
	  $(addprefix $(TOP_SMALL_DIR)/run_top_small_isolation_drain_,$(addsuffix .log,$(ISOLATION_DRAIN_SEEDS))) \
	  | sed 's/^\[ *[0-9]*\] //'

# The ADMM mix also runs at full size in make test-isolation, ISOLATION_ADMM_FULL_LONG scenarios in
# runs of ISOLATION_ADMM_FULL_CHUNK, because a full-size scenario takes minutes.
ISOLATION_ADMM_FULL_LONG ?= 20
ISOLATION_ADMM_FULL_CHUNK := 2
ISOLATION_ADMM_FULL_SEED := 3500
ISOLATION_ADMM_FULL_SEEDS = $(shell seq $(ISOLATION_ADMM_FULL_SEED) $(ISOLATION_ADMM_FULL_CHUNK) \
	$$(($(ISOLATION_ADMM_FULL_SEED) + $(ISOLATION_ADMM_FULL_LONG) - 1)))

.PHONY: top-isolation-admm-long
top-isolation_admm-%: TEST_TIMEOUT = 3600
top-isolation_admm-%:
	$(call vl_run,top/isolation_admm,$(TOP_DIR),$*,+test=isolation_admm +scenarios=$(ISOLATION_ADMM_FULL_CHUNK))

top-isolation-admm-long: $(addprefix top-isolation_admm-,$(ISOLATION_ADMM_FULL_SEEDS))

test-isolation:
	@$(MAKE) --no-print-directory top-build
	@$(MAKE) --no-print-directory test-top-small ISOLATION_SCENARIOS=200 ISOLATION_MIX_SCENARIOS=100 \
	  ISOLATION_ADMM_SCENARIOS=100 ISOLATION_DRAIN_SCENARIOS=40
	@$(MAKE) --no-print-directory $(JOBS) top-isolation-admm-long
	@grep -h 'MEASURE' $(addprefix $(TOP_DIR)/run_top_isolation_admm_,$(addsuffix .log,$(ISOLATION_ADMM_FULL_SEEDS))) \
	  | sed 's/^\[ *[0-9]*\] //'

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

# The same mix with ADMM and AUTO load at K = 8 beside the 100 MHz tenant, a whole slot at full size.
test-isolation-admm-slot: TEST_TIMEOUT = $(TOP_RUN_TIMEOUT)
test-isolation-admm-slot:
	@$(MAKE) --no-print-directory top-build
	$(call vl_run,top/isolation_admm_load_slot,$(TOP_DIR),185,+test=isolation_admm_load +symbols=14)
	$(call vl_run,top/isolation_admm_fast_slot,$(TOP_DIR),187,+test=isolation_admm_fast +symbols=14)
	@grep -h 'MEASURE' $(TOP_DIR)/run_top_isolation_admm_*_slot_*.log | sed 's/^\[ *[0-9]*\] //'

# EVERY TOP TEST AT THE LAYOUT SIZE
# Tests listed here are not run at 8 antennas and 4 layers. The first six measure
# the 11,400-cycle latency target of two 100 MHz carriers of 273 PRBs, and the
# coefficient memory of the layout build holds 64 PRBs per tenant of two.
# throughput2, throughput2_burst: two MMSE carriers at 16 layers
# arrival_profiles: two MMSE carriers under bursty arrivals
# admm_mmse_mix: one ADMM carrier at K = 3 beside one MMSE carrier
# dl_zf_beside_mmse, egress_share: two 100 MHz carriers at 16 layers and their rings and egress
# arb_drain_job_end: two drain turns allow more at 8 x 4 than the MMSE backlog of 2,048 ring
# entries and 16 queued jobs lasts, so the case would show nothing there
# admm_k1_gap: the batch spacing of a 273-PRB ADMM carrier at K = 2 and K = 1 against its charge
# interval_admm_lone, interval_auto_lone: one 273-PRB ADMM or AUTO carrier against 11,400 cycles
# interval_admm_mmse: a 264-PRB ADMM carrier at K = 6 and a 273-PRB MMSE carrier sharing 11,400 cycles
TOP_SMALL_SKIP := throughput2 throughput2_burst arrival_profiles admm_mmse_mix dl_zf_beside_mmse egress_share \
	arb_drain_job_end admm_k1_gap interval_admm_lone interval_auto_lone interval_admm_mmse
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
	@$(MAKE) --no-print-directory $(JOBS) $(addprefix top-small-isolation-,$(ISOLATION_SEEDS)) \
	  $(addprefix top-small-isolation_mix-,$(ISOLATION_MIX_SEEDS)) \
	  $(addprefix top-small-isolation_admm-,$(ISOLATION_ADMM_SEEDS)) \
	  $(addprefix top-small-isolation_drain-,$(ISOLATION_DRAIN_SEEDS)) \
	  $(addprefix top-small-run-,$(call long_first,$(TOP_SMALL_NAMES)))
	@grep -h 'MEASURE' $(addprefix $(TOP_SMALL_DIR)/run_top_small_isolation_,$(addsuffix .log,$(ISOLATION_SEEDS))) \
	  2>/dev/null | sed 's/^\[ *[0-9]*\] //'
	@failed=0; for c in $(TOP_SMALL_CASES); do \
	  name=$${c%%:*}; seed=$${c##*:}; log=$(TOP_SMALL_DIR)/run_top_small_$${name}_$${seed}.log; \
	  if ! grep -q '^PASS' $$log 2>/dev/null || grep -q '^FAIL' $$log 2>/dev/null; then \
	    grep -q "^top_small/$$name	" $(KNOWN_FAILURES) 2>/dev/null || failed=$$((failed + 1)); fi; \
	done; \
	echo "top-level tests at the layout size: $$failed of $(words $(TOP_SMALL_CASES)) failed," \
	  "$(words $(TOP_SMALL_SKIP)) not run there"; [ $$failed -eq 0 ]
