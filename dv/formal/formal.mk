# FORMAL
# Every proof is one task of an sby file, written as FILE or FILE:TASK. Each appends one PASS or
# FAIL line to the test results, and anything but a proved or covered status counts as FAIL.
SBY ?= sby
FORMAL_DIR := $(BUILD)/formal
FORMAL_RESULTS := $(FORMAL_DIR)/results.txt
# The deepest BMC (mtr_sched_issue:wait, depth 28) takes 9 to 11 minutes under the load of a full
# CI run, so a task has 20 minutes before its time-out counts as a failure.
FORMAL_TIMEOUT ?= 1200
FORMAL_JOBS ?= 2
FORMAL_PROOFS := \
	mtr_sched:deep_ops \
	mtr_sched:bmc \
	mtr_sched:cover_ops \
	mtr_sched:deep_est \
	mtr_sched:cover_est \
	mtr_cmem:data \
	mtr_sched_cq \
	mtr_cmem:banks \
	mtr_cmem:bases \
	mtr_cmem:partition \
	mtr_cmem:cover \
	mtr_sched_issue:arb \
	mtr_sched_issue:gap \
	mtr_sched_issue:credit \
	mtr_sched_issue:wait \
	mtr_sched_issue:cover \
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
