.PHONY: coverage coverage-full cov-clean cov-top-build cov-top-runs cov-report

COV_DIR := $(BUILD)/cov
COV_DATA := $(COV_DIR)/data
COV_RESULTS := $(COV_DIR)/results.txt
COV_MERGED := $(COV_DIR)/merged.dat
COV_MIN ?= 90
COV_ISOLATION_SCENARIOS ?= 10
PYTHON3 ?= python3

COV_VFLAGS := --coverage-line --coverage-user dv/cov/exclusions.vlt dv/cov/mtr_cov_dump.sv dv/cov/mtr_cov_points.sv
COV_TOP_DIR := $(COV_DIR)/top_small

# TOP-LEVEL TESTS AT THE LAYOUT SIZE
# The other top-level tests set partitions, PRB counts or layer counts for the full size and run
# only there.
COV_TOP_CASES := \
	reset_mid:111 \
	est_abort:113 \
	lockstep:114 \
	ul_abort:115 \
	soft_reset:116 \
	ul_abort_tenant3:118 \
	pivot_imag:121 \
	isolation:140 \
	stall_deadline:141 \
	slot_reconfig:150 \
	one_layer_group:151 \
	fullscale_loaded:152 \
	admm_iters:159 \
	admm_auto:161 \
	admm_two_refused:162 \
	charge_ul_dl:163 \
	dl_abort:165 \
	dl_stall_ul:169
COV_TOP_CASES += $(filter cov_%,$(TOP_CASES))

COV_TOP_NAMES := $(foreach c,$(COV_TOP_CASES),$(word 1,$(subst :, ,$(c))))
cov_seed = $(word 2,$(subst :, ,$(filter $(1):%,$(COV_TOP_CASES))))
cov_args_isolation = +scenarios=$(COV_ISOLATION_SCENARIOS)

# $(call cov_run,NAME,DIR,SEED[,PLUSARGS]) runs DIR/sim as vl_run does and keeps its coverage data.
define cov_run
	@mkdir -p $(COV_DATA); log=$(2)/run_$(subst /,_,$(1))_$(3).log; data=$(COV_DATA)/$(subst /,_,$(1))_$(3).dat; \
	rm -f $$data; \
	if [ ! -x $(2)/sim ]; then \
	  echo "FAIL $(1) seed=$(3) (no simulator, see $(2)/build.log)" | tee -a $(COV_RESULTS); \
	elif MTR_COV_FILE=$$data timeout $(TEST_TIMEOUT) $(2)/sim +verilator+rand+reset+2 +verilator+seed+$(3) \
	    +seed=$(3) $(4) > $$log 2>&1 && grep -q '^PASS' $$log && ! grep -q '^FAIL' $$log; then \
	  echo "PASS $(1) seed=$(3)" | tee -a $(COV_RESULTS); \
	else \
	  tail -n 5 $$log; echo "FAIL $(1) seed=$(3) (see $$log)" | tee -a $(COV_RESULTS); \
	fi; \
	[ -s $$data ] || echo "FAIL $(1) seed=$(3) (no coverage data)" | tee -a $(COV_RESULTS)
endef

# $(call cov_unit,NAME,TOP,PARAMS,CPP_SOURCES,SEED[,EXTRA_VFLAGS]) builds a unit testbench with
# coverage in COV_DIR/unit/NAME and runs it once. The unit testbenches that never call final()
# write their data from the deleter of their model, which a forced include declares. GCC uses no
# precompiled header behind another forced include, so the model files are built without one.
define cov_unit
	$(call vl_build,$(COV_DIR)/unit/$(1),$(2),$(3),$(4) dv/cov/cov_write.cpp,$(6) $(COV_VFLAGS) \
	  +define+MTR_COV_BIND=$(2) -CFLAGS -DMTR_COV_MODEL=V$(2) -CFLAGS -include -CFLAGS $(abspath dv/cov/cov_hook.h) \
	  -MAKEFLAGS VK_PCH_I_FAST= -MAKEFLAGS VK_PCH_I_SLOW=)
	$(call cov_run,unit/$(1),$(COV_DIR)/unit/$(1),$(5))
endef

cov-top-build:
	$(call vl_build,$(COV_TOP_DIR),mtr_top,$(TOP_SMALL_PARAMS),$(TOP_SOURCES) dv/cov/cov_write.cpp,\
	  $(TOP_VFLAGS) $(COV_VFLAGS) +define+MTR_COV_BIND=mtr_top)

$(addprefix cov-top-run-,$(COV_TOP_NAMES)): cov-top-run-%:
	$(call cov_run,top_small/$*,$(COV_TOP_DIR),$(call cov_seed,$*),+test=$* $(cov_args_$*))

cov-top-run-%: TEST_TIMEOUT = $(TOP_RUN_TIMEOUT)
.PHONY: $(addprefix cov-top-run-,$(COV_TOP_NAMES))

cov-top-runs:
	@$(MAKE) --no-print-directory -j $(NUM) $(addprefix cov-top-run-,$(COV_TOP_NAMES))

# UNIT TESTS
# The CI set adds the leaf tables, whose every entry the top-level tests do not reach, the apply
# array with random shifts, and the demapper at 16 layers.
cov-unit-recip:
	$(call cov_unit,recip24,mtr_recip,IN_W=24,$(MTR_RECIP_TB),33)
	$(call cov_unit,rsqrt24,mtr_rsqrt,IN_W=24,$(MTR_RECIP_TB),35,-CFLAGS -DTB_RSQRT)
cov-unit-demap-full:
	$(call cov_unit,demap_full,mtr_demap,ANT=64 LAY=16 TEN=4,$(MTR_DEMAP_TB),51,$(MTR_DEMAP_FLAGS))
cov-unit-apply:
	$(call cov_unit,apply,mtr_apply,ANT=8 LAY=4 TEN=4,$(MTR_APPLY_TB),42,$(MTR_APPLY_FLAGS))

COV_UNITS := cov-unit-recip cov-unit-apply cov-unit-demap-full

# The full set adds every unit testbench at the layout size.
cov-unit-admm:
	$(call cov_unit,admm,mtr_admm,ANT=8 LAY=4 TEN=4,$(MTR_ADMM_TB),62,$(MTR_ADMM_FLAGS))
cov-unit-cmem:
	$(call cov_unit,cmem,mtr_cmem,ANT=8 LAY=4 TEN=4,$(MTR_CMEM_TB),52)
cov-unit-demap:
	$(call cov_unit,demap,mtr_demap,ANT=8 LAY=4 TEN=4,$(MTR_DEMAP_TB),52,$(MTR_DEMAP_FLAGS))
cov-unit-dlout:
	$(call cov_unit,dlout,mtr_dlout,ANT=8 LAY=4 TEN=4,$(MTR_DLOUT_TB),72)
cov-unit-filt:
	$(call cov_unit,filt,mtr_filt,ANT=8 LAY=4 TEN=4,$(MTR_FILT_TB),42)
cov-unit-gram:
	$(call cov_unit,gram,mtr_gram,ANT=8 LAY=4 TEN=4,$(MTR_GRAM_TB),42)
cov-unit-io:
	$(call cov_unit,io,mtr_io,ANT=8 LAY=4 TEN=4,$(MTR_IO_TB),32)
	$(call cov_unit,io_dl,mtr_io,ANT=8 LAY=4 TEN=4,$(MTR_IO_DL_TB),34)
cov-unit-ldl:
	$(call cov_unit,ldl,mtr_ldl,ANT=8 LAY=4 TEN=4,$(MTR_LDL_TB),32)
cov-unit-sched:
	$(call cov_unit,sched,mtr_sched,ANT=8 LAY=4 TEN=4,$(MTR_SCHED_TB),22)
cov-unit-fifo:
	$(call cov_unit,fifo_d4w8,mtr_fifo,DEPTH=4 WIDTH=8,$(MTR_FIFO_TB),11)
	$(call cov_unit,fifo_d2w64,mtr_fifo,DEPTH=2 WIDTH=64,$(MTR_FIFO_TB),13)

COV_UNITS_FULL := $(COV_UNITS) cov-unit-admm cov-unit-cmem cov-unit-demap cov-unit-dlout \
	cov-unit-filt cov-unit-gram cov-unit-io cov-unit-ldl cov-unit-sched cov-unit-fifo
.PHONY: $(COV_UNITS_FULL)

# MERGE AND REPORT
# A failed test or a missing data file fails the target, and so does a total below COV_MIN or a
# missed cover point.
cov-report:
	@ls $(COV_DATA)/*.dat > /dev/null 2>&1 || { echo "FAIL coverage: no data in $(COV_DATA)"; exit 1; }
	@verilator_coverage --write $(COV_MERGED) $(COV_DATA)/*.dat > $(COV_DIR)/merge.log 2>&1 \
	  || { cat $(COV_DIR)/merge.log; echo "FAIL coverage: merge"; exit 1; }
	@rm -rf $(COV_DIR)/annotated; verilator_coverage --annotate $(COV_DIR)/annotated --annotate-min 1 $(COV_MERGED) \
	  > $(COV_DIR)/annotate.log 2>&1 || true
	@status=0; $(PYTHON3) dv/cov/report.py $(COV_MERGED) --min $(COV_MIN) --missed $(COV_DIR)/missed.txt \
	  > $(COV_DIR)/report.txt || status=1; cat $(COV_DIR)/report.txt; \
	grep '^FAIL' $(COV_RESULTS) && status=1; \
	echo "tests: $$(grep -c '^PASS' $(COV_RESULTS)) passed, $$(grep -c '^FAIL' $(COV_RESULTS)) failed"; \
	echo "uncovered points: $(COV_DIR)/missed.txt, annotated sources: $(COV_DIR)/annotated"; exit $$status

cov-clean:
	@mkdir -p $(COV_DIR); rm -rf $(COV_DATA); : > $(COV_RESULTS)

coverage:
	@$(MAKE) --no-print-directory cov-clean
	@$(MAKE) --no-print-directory cov-top-build
	@$(MAKE) --no-print-directory -k cov-top-runs $(COV_UNITS) || true
	@$(MAKE) --no-print-directory cov-report

coverage-full:
	@$(MAKE) --no-print-directory cov-clean
	@$(MAKE) --no-print-directory cov-top-build
	@$(MAKE) --no-print-directory -k cov-top-runs $(COV_UNITS_FULL) || true
	@$(MAKE) --no-print-directory cov-report
