# FORMAL
# Every proof is one task of an sby file, written as FILE or FILE:TASK. Each appends one PASS or
# FAIL line to the test results, and anything but a proved or covered status counts as FAIL.
SBY ?= sby
FORMAL_DIR := $(BUILD)/formal
FORMAL_RESULTS := $(FORMAL_DIR)/results.txt
FORMAL_TIMEOUT ?= 240
FORMAL_JOBS ?= 2
FORMAL_PROOFS := \
	mtr_sched:bmc_commit \
	mtr_sched:bmc_apart \
	mtr_sched:bmc \
	mtr_sched:cover \
	mtr_cmem:data \
	mtr_sched_cq \
	mtr_cmem:banks \
	mtr_cmem:partition \
	mtr_sched_issue:arb \
	mtr_sched_issue:turn \
	mtr_sched_issue:turn_cover \
	mtr_fifo:d4w8 \
	mtr_fifo:d2w8

FORMAL_TARGETS := $(addprefix formal-,$(subst :,/,$(FORMAL_PROOFS)))
.PHONY: formal $(FORMAL_TARGETS)

formal:
	@mkdir -p $(FORMAL_DIR); : > $(FORMAL_RESULTS); touch $(TEST_RESULTS)
	@$(MAKE) --no-print-directory -k -j $(FORMAL_JOBS) $(FORMAL_TARGETS) || true
	@passed=$$(grep -c '^PASS' $(FORMAL_RESULTS) || true); failed=$$(grep -c '^FAIL' $(FORMAL_RESULTS) || true); \
	grep '^FAIL' $(FORMAL_RESULTS) || true; \
	echo "$$passed passed, $$failed failed"; \
	[ "$$failed" -eq 0 ] && [ "$$passed" -eq $(words $(FORMAL_PROOFS)) ]

# The sby work folder of formal-FILE/TASK is $(FORMAL_DIR)/FILE_TASK.
$(FORMAL_TARGETS): formal-%:
	@file=$(firstword $(subst /, ,$*)); task=$(word 2,$(subst /, ,$*)); \
	dir=$(FORMAL_DIR)/$$(echo $* | tr / _); rm -rf $$dir; \
	start=$$(date +%s); \
	timeout $(FORMAL_TIMEOUT) $(SBY) -f -d $$dir dv/formal/$$file.sby $$task > $$dir.log 2>&1; \
	seconds=$$(( $$(date +%s) - start )); \
	status=$$(cut -d' ' -f1 $$dir/status 2>/dev/null); \
	if [ "$$status" = PASS ]; then \
	  echo "PASS formal $* ($${seconds} s)" | tee -a $(FORMAL_RESULTS) $(TEST_RESULTS); \
	else \
	  echo "FAIL formal $* ($${status:-no status} after $${seconds} s, see $$dir.log)" \
	    | tee -a $(FORMAL_RESULTS) $(TEST_RESULTS); \
	fi

# SIMULATION OF THE SAME PROPERTIES
# The unit tests of the proved blocks at both sizes, with the formal checkers bound beside the
# RTL ones.
FORMAL_CHK_F := dv/formal/checkers.f
.PHONY: formal-sim

formal-sim:
	@mkdir -p $(BUILD); touch $(TEST_RESULTS)
	$(call vl_test,formal_sim/mtr_fifo,mtr_fifo,DEPTH=4 WIDTH=8,$(MTR_FIFO_TB),11,-f $(FORMAL_CHK_F))
	$(call vl_test,formal_sim/mtr_cmem,mtr_cmem,ANT=8 LAY=4 TEN=4,$(MTR_CMEM_TB),52,-f $(FORMAL_CHK_F))
	$(call vl_test,formal_sim/mtr_sched,mtr_sched,ANT=8 LAY=4 TEN=4,$(MTR_SCHED_TB),22,-f $(FORMAL_CHK_F))
	$(call vl_test,formal_sim/mtr_cmem_full,mtr_cmem,ANT=64 LAY=16 TEN=4,$(MTR_CMEM_TB),51,-f $(FORMAL_CHK_F))
	$(call vl_test,formal_sim/mtr_sched_full,mtr_sched,ANT=64 LAY=16 TEN=4,$(MTR_SCHED_TB),21,-f $(FORMAL_CHK_F))

# The isolation scenarios at 8 antennas and 4 layers reach soft resets, aborts and every bank
# state, so they run with the formal checkers too. Not part of formal-sim, because of the build time.
.PHONY: formal-sim-top
formal-sim-top:
	@mkdir -p $(BUILD); touch $(TEST_RESULTS)
	$(call vl_build,$(BUILD)/formal_sim/top_small,mtr_top,$(TOP_SMALL_PARAMS),$(TOP_SOURCES),$(TOP_VFLAGS) -f $(FORMAL_CHK_F))
	$(call vl_run,formal_sim/top_small_isolation,$(BUILD)/formal_sim/top_small,$(ISOLATION_SEED),+test=isolation +scenarios=$(ISOLATION_SCENARIOS))
