.PHONY: coverage coverage-full cov-report

COV_DIR := $(BUILD)/cov
COV_DATA := $(COV_DIR)/data
COV_MERGED := $(COV_DIR)/merged.dat
COV_MIN ?= 90
PYTHON3 ?= python3

# BUILDS WITH COVERAGE
# The layout-size top (dv/top/test.mk) and every unit testbench (vl_test) are built with these
# flags, so make test and make coverage share their builds and runs. Unit testbenches that never
# call final() write their data from the deleter of their model, which a forced include declares
# in the testbench objects only (cov_unit_cflags).
COV_VFLAGS := --coverage-line --coverage-user dv/cov/exclusions.vlt dv/cov/mtr_cov_dump.sv dv/cov/mtr_cov_points.sv
COV_CPP := dv/cov/cov_write.cpp
cov_unit_flags = $(COV_VFLAGS) +define+MTR_COV_BIND=$(1)
cov_unit_cflags = -DMTR_COV_MODEL=V$(1) -include $(abspath dv/cov/cov_hook.h)

# RUNS THAT COUNT
# Each run is NAME:SEED as the test results name it. The CI set is every top-level test at the
# layout size, the leaf tables (every entry), the apply array with random shifts, the demapper at
# 16 layers and the register pages. The full set adds every other unit testbench at that size.
COV_RUNS := $(addprefix top_small/,$(TOP_SMALL_CASES)) $(addprefix top_small/isolation:,$(ISOLATION_SEEDS)) \
	$(addprefix top_small/isolation_mix:,$(ISOLATION_MIX_SEEDS)) \
	$(addprefix top_small/isolation_admm:,$(ISOLATION_ADMM_SEEDS)) \
	mtr_ldl/recip24:33 mtr_ldl/rsqrt24:35 mtr_demap/full:51 mtr_apply/small:42 mtr_csr/small:22
COV_TARGETS := test-top-small-all test-mtr_ldl-recip24 test-mtr_ldl-rsqrt24 test-mtr_demap-full \
	test-mtr_apply-small test-mtr_csr-small

COV_RUNS_FULL := $(COV_RUNS) mtr_admm/small:62 mtr_cmem/small:52 mtr_demap/small:52 mtr_dlout/small:72 \
	mtr_filt/small:42 mtr_gram/small:42 mtr_io/small:32 mtr_io/dl_small:34 mtr_ldl/small:32 \
	mtr_sched/small:22 mtr_fifo/d4w8:11 mtr_fifo/d2w64:13
COV_TARGETS_FULL := $(COV_TARGETS) test-mtr_admm-small test-mtr_cmem-small test-mtr_demap-small \
	test-mtr_dlout-small test-mtr_filt test-mtr_gram-small test-mtr_io-small test-mtr_io-dl_small \
	test-mtr_ldl-small test-mtr_sched-small test-mtr_fifo-d4w8 test-mtr_fifo-d2w64

# With COV_REUSE=1 (make ci) the runs of make test count, read from TEST_RESULTS. Otherwise the
# targets that hold the runs are made first, with their results in COV_DIR.
COV_REUSE ?=
COV_RESULTS = $(if $(COV_REUSE),$(TEST_RESULTS),$(COV_DIR)/results.txt)

coverage:
	@$(MAKE) --no-print-directory cov-report COV_SET="$(COV_RUNS)" COV_MAKE="$(COV_TARGETS)"

coverage-full:
	@$(MAKE) --no-print-directory cov-report COV_SET="$(COV_RUNS_FULL)" COV_MAKE="$(COV_TARGETS_FULL)"

# MERGE AND REPORT
# Data counts only from a passing run. A run listed in KNOWN_FAILURES that fails (XFAIL) is
# left out without failing the target. Any other failure, a missing run or data file, a total
# below COV_MIN or a missed cover point fails it.
cov-report:
	@mkdir -p $(COV_DIR)
	@$(if $(COV_REUSE),,: > $(COV_RESULTS); $(MAKE) --no-print-directory -k $(JOBS) $(COV_MAKE) TEST_RESULTS=$(abspath $(COV_RESULTS)) || true)
	@status=0; : > $(COV_DIR)/files.txt; for run in $(COV_SET); do \
	  name=$${run%:*}; seed=$${run##*:}; data=$(COV_DATA)/$$(echo $$name | tr / _)_$$seed.dat; \
	  if grep -q "^PASS $$name seed=$$seed\( \|$$\)" $(COV_RESULTS); then \
	    if [ -s $$data ]; then echo $$data >> $(COV_DIR)/files.txt; \
	    else echo "FAIL coverage: $$name seed=$$seed left no data ($$data)"; status=1; fi; \
	  elif grep -q "^XFAIL $$name seed=$$seed\( \|$$\)" $(COV_RESULTS); then \
	    echo "XFAIL $$name seed=$$seed (known failure, its data is left out)"; \
	  else echo "FAIL coverage: no passing run of $$name seed=$$seed in $(COV_RESULTS)"; status=1; fi; \
	done; \
	echo "coverage of $$(wc -l < $(COV_DIR)/files.txt) runs"; \
	if [ ! -s $(COV_DIR)/files.txt ]; then echo "FAIL coverage: no data"; exit 1; fi; \
	verilator_coverage --write $(COV_MERGED) $$(cat $(COV_DIR)/files.txt) > $(COV_DIR)/merge.log 2>&1 \
	  || { cat $(COV_DIR)/merge.log; echo "FAIL coverage: merge"; exit 1; }; \
	rm -rf $(COV_DIR)/annotated; verilator_coverage --annotate $(COV_DIR)/annotated --annotate-min 1 $(COV_MERGED) \
	  > $(COV_DIR)/annotate.log 2>&1 || true; \
	$(PYTHON3) dv/cov/report.py $(COV_MERGED) --min $(COV_MIN) --missed $(COV_DIR)/missed.txt \
	  > $(COV_DIR)/report.txt || status=1; cat $(COV_DIR)/report.txt; \
	echo "uncovered points: $(COV_DIR)/missed.txt, annotated sources: $(COV_DIR)/annotated"; exit $$status
