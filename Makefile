NUM       := $(shell nproc)
BUILD     ?= build
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
VERIBLE_FORMAT ?= verible-verilog-format
PYTHON    ?= $(CURDIR)/build/venv/bin/python3
CCACHE    := $(shell command -v ccache 2> /dev/null)

export TMPDIR := /tmp

RTL_F := rtl/mtr.f
CHK_F := rtl/checkers.f
FORMAL_CHK_F := dv/formal/checkers.f
VLT   := rtl/lint/verilator.vlt
TEST_RESULTS := $(BUILD)/test_results.txt
TEST_TIMEOUT ?= 1800

# SHIPPED SIZES
SIZE_SETS := ANT=64,LAY=16,TEN=4 ANT=8,LAY=4,TEN=4

# Before rtl/mtr_top.v exists every module of the file list is linted as its own top.
RTL_MODULES := $(basename $(notdir $(filter %.v,$(shell cat $(RTL_F)))))
LINT_TOPS ?= $(if $(wildcard rtl/mtr_top.v),mtr_top,$(RTL_MODULES))
ELAB_TOPS ?= $(LINT_TOPS)

# Verilator lints the RTL without the checkers, whose disable iff counts as a synchronous use of
# the asynchronous reset (SYNCASYNCNET). slang checks the checkers and their bind statements.
VLINT_FLAGS := --lint-only -Wall --quiet +1364-2005ext+v $(VLT) -f $(RTL_F)
SLANG_FLAGS := -q -Werror --error-limit 20 -f $(RTL_F) -f $(CHK_F) -f $(FORMAL_CHK_F)
VFLAGS := --assert --x-assign unique --x-initial unique -O2 \
	--quiet +1364-2005ext+v -Irtl/include $(VLT) -f $(CHK_F) -f $(FORMAL_CHK_F)

.PHONY: all ci lint elab elab-ports test format format-check clean
all: ci

# LINT
# Modules with the size parameters are linted at both sizes, others at their defaults.
lint:
	@status=0; for top in $(LINT_TOPS); do \
	  src=$$(grep -E "(^|/)$$top\.s?v$$" $(RTL_F) | head -n 1); \
	  sets=default; \
	  if [ -n "$$src" ] && grep -Eq 'parameter[^;]*\bANT\b' $$src; then sets="$(SIZE_SETS)"; fi; \
	  for set in $$sets; do \
	    gen=$$(echo ",$$set" | sed 's/,default//; s/,/ -G/g'); \
	    echo "lint $$top $$set"; \
	    $(VERILATOR) $(VLINT_FLAGS) --top-module $$top $$gen || status=1; \
	    $(SLANG) $(SLANG_FLAGS) --top $$top $$gen || status=1; \
	  done; \
	done; exit $$status

# ELABORATION CHECKS
# Every top and size runs as its own Yosys job, all at once.
elab: elab-ports
	@mkdir -p $(BUILD)/elab; pids=""; for top in $(ELAB_TOPS); do for set in $(SIZE_SETS); do \
	  gen=$$(echo ",$$set" | sed 's/,/ -G/g'); \
	  log=$(BUILD)/elab/$$top-$$(echo $$set | tr -d ',=').log; \
	  echo "elab $$top $$set"; \
	  ( $(YOSYS) -q -l $$log -p "read_slang -f $(RTL_F) --top $$top $$gen" -p "script syn/elab.ys" \
	      > /dev/null 2>&1 || { grep -E '^(Warning|ERROR)' $$log | head -n 60; \
	      echo "elab of $$top $$set failed, see $$log"; exit 1; } ) & pids="$$pids $$!"; \
	done; done; status=0; for pid in $$pids; do wait $$pid || status=1; done; exit $$status

# PORT-TO-PORT PATHS
# Every layout run gives each port half the period, so no unit and no top of a layout run may have
# a path from an input port to an output port without a register. The only ones allowed are the
# paths that the port_paths table of syn/constraint.sdc budgets, from the inputs it names.
PORT_TOPS ?= $(SYN_UNITS) $(filter-out $(SYN_UNITS),$(foreach run,$(PNR_RUNS),$(call pnr_top,$(run))))
# The bind and claim answers of mtr_cmem and the soft reset of mtr_sched still have such paths.
PORT_KNOWN := mtr_cmem mtr_sched
PORT_SEQ := $$dff,$$adff,$$dffe,$$adffe,$$sdff,$$sdffe,$$sdffce,$$aldff,$$dffsr,$$mem_v2,$$memrd_v2

elab-ports:
	@mkdir -p $(BUILD)/elab; pids=""; for top in $(PORT_TOPS); do \
	  log=$(BUILD)/elab/ports-$$top.log; list=$(BUILD)/elab/ports-$$top.txt; rm -f $$list; \
	  ( $(YOSYS) -q -l $$log -p "read_slang -f $(RTL_F) --top $$top -G ANT=8 -G LAY=4 -G TEN=4" \
	      -p "hierarchy -check; proc; flatten; opt_clean; opt -fast" \
	      -p 'tee -q -o '"$$list"' select -list o:* %ci*:-$(PORT_SEQ) i:* %i' > /dev/null 2>&1 && \
	      [ -f $$list ] || { echo "port check of $$top did not run, see $$log"; exit 1; }; \
	    allowed=$$(sed -n '/^set port_paths {/,/^}/p' syn/constraint.sdc | awk -v t="{$$top" '$$1 == t {print $$2}' | sort -u | tr '\n' ' '); \
	    bad=$$(sed 's,.*/,,' $$list | grep -vxF -e _none_ $$(for a in $$allowed; do echo "-e $$a"; done)); \
	    if [ -n "$$bad" ] && echo " $(PORT_KNOWN) " | grep -q " $$top "; then \
	      echo "$$top: input to output paths from" $$bad "(known failure, README known issues)"; \
	    elif [ -n "$$bad" ]; then echo "$$top: input to output paths from" $$bad; exit 1; fi; \
	    echo "ports $$top: $$(wc -l < $$list) inputs reach an output, allowed: $${allowed:-none}" ) & \
	  pids="$$pids $$!"; \
	done; status=0; for pid in $$pids; do wait $$pid || status=1; done; exit $$status

# TESTS
# $(call vl_build,DIR,TOP,PARAMS,CPP_SOURCES[,EXTRA_VFLAGS[,MAKE_ARGS[,TB_CFLAGS]]]) builds DIR/sim, log in
# DIR/build.log. PARAMS is a space-separated list such as "ANT=8 LAY=4", also seen by the testbench
# C++ as PARAM_ANT and PARAM_LAY, and TB_CFLAGS reach only the testbench C++ (dv/sim.mk). A library
# among the C++ sources, such as MODEL_LIB, is made first and linked after the testbench.
# The C++ is compiled by a recursive make, so every build of one make -j shares its job slots, and
# only the generated files that changed are compiled again.
VERILATE = $(CURDIR)/dv/verilate.sh $(VERILATOR)

# A sub-make joins the job slots of the make above it, or takes NUM of its own without one.
JOBS = $(if $(findstring -j,$(MAKEFLAGS)),,-j $(NUM))

# $(call lib_make,LIB) makes a library of testbench C++ under its own lock, because several test
# targets may ask for it at once.
lib_make = mkdir -p $(dir $(1)) && flock $(1).lock $(MAKE) --no-print-directory $(JOBS) $(1)

# Two makes that build one folder at once take turns on its lock. The simulator stays in place
# while it is rebuilt, so that runs of it can go on, and a failed build removes it.
define vl_build
	@mkdir -p $(1)
	+@{ flock 9; \
	  { $(foreach lib,$(filter %.a,$(4)),$(call lib_make,$(lib)) && ) \
	  $(VERILATE) $(VFLAGS) $(5) --cc --exe --top-module $(2) $(addprefix -G,$(3)) \
	  --Mdir $(1)/obj -o ../sim -f $(RTL_F) $(abspath $(filter-out %.a,$(4))) && \
	  $(MAKE) --no-print-directory $(JOBS) -C $(1)/obj -f V$(2).mk -f $(CURDIR)/dv/sim.mk \
	    TB_CFLAGS="$(addprefix -DPARAM_,$(3)) $(7)" TB_LIBS="$(abspath $(filter %.a,$(4)))" CCACHE="$(CCACHE)" $(6); \
	  } > $(1)/build.log 2>&1 \
	  || { rm -f $(1)/sim; tail -n 30 $(1)/build.log; echo "build of $(1) failed"; }; } 9> $(1).lock
endef

# $(call vl_run,NAME,DIR,SEED[,PLUSARGS]) runs DIR/sim and records PASS or FAIL NAME.
# A run passes when it exits 0, prints a PASS line and prints no FAIL line. A failing test
# listed in KNOWN_FAILURES (name, tab, reason) is recorded as XFAIL, which the README's known
# issues must also list.
# A build with coverage writes its data to COV_DATA, named after the run.
KNOWN_FAILURES := dv/known_failures.txt
define vl_run
	@log=$(2)/run_$(subst /,_,$(1))_$(3).log; data=$(abspath $(COV_DATA))/$(subst /,_,$(1))_$(3).dat; \
	mkdir -p $(COV_DATA); rm -f $$data; start=$$(date +%s); \
	if [ ! -x $(2)/sim ]; then \
	  echo "FAIL $(1) seed=$(3) (no simulator, see $(2)/build.log)" | tee -a $(TEST_RESULTS); \
	elif MTR_COV_FILE=$$data timeout $(TEST_TIMEOUT) $(2)/sim +verilator+rand+reset+2 +verilator+seed+$(3) +seed=$(3) \
	    $(4) > $$log 2>&1 && grep -q '^PASS' $$log && ! grep -q '^FAIL' $$log; then \
	  echo "PASS $(1) seed=$(3) ($$(( $$(date +%s) - start )) s)" | tee -a $(TEST_RESULTS); \
	elif grep -q "^$(1)	" $(KNOWN_FAILURES) 2>/dev/null; then \
	  tail -n 20 $$log; echo "XFAIL $(1) seed=$(3) (known failure, see $$log)" | tee -a $(TEST_RESULTS); \
	else \
	  tail -n 20 $$log; echo "FAIL $(1) seed=$(3) (see $$log)" | tee -a $(TEST_RESULTS); \
	fi
endef

# $(call vl_test,NAME,TOP,PARAMS,CPP_SOURCES,SEED[,EXTRA_VFLAGS]) builds in build/unit/NAME with
# coverage and runs once. The same build and run serve make coverage.
define vl_test
	$(call vl_build,$(BUILD)/unit/$(1),$(2),$(3),$(4) $(COV_CPP),$(6) $(call cov_unit_flags,$(2)),,$(call cov_unit_cflags,$(2)))
	$(call vl_run,$(1),$(BUILD)/unit/$(1),$(5))
endef

UNIT_TESTS :=
TOP_TESTS :=
include $(wildcard dv/unit/*/test.mk)
-include dv/top/test.mk
.PHONY: $(UNIT_TESTS) $(TOP_TESTS)

# Every test target runs at once within NUM job slots, which the builds share.
test:
	@mkdir -p $(BUILD); rm -f $(TEST_RESULTS); touch $(TEST_RESULTS)
	@$(if $(strip $(UNIT_TESTS) $(TOP_TESTS)),$(MAKE) --no-print-directory -k $(JOBS) $(TEST_ORDER) \
	  || grep -q '^FAIL' $(TEST_RESULTS) || echo "FAIL make (a test target exited non-zero)" >> $(TEST_RESULTS),true)
	@$(call result_summary,$(TEST_RESULTS))

# Longest first, so that the full-size top starts building at once.
TEST_ORDER = $(filter $(TOP_TESTS),test-top) $(filter-out test-top,$(TOP_TESTS)) $(UNIT_TESTS)

# $(call result_summary,FILE) prints the FAIL lines and "N passed, M failed, K known failures" and
# fails on a FAIL line or when nothing passed.
result_summary = passed=$$(grep -c '^PASS' $(1) || true); failed=$$(grep -c '^FAIL' $(1) || true); \
	xfail=$$(grep -c '^XFAIL' $(1) || true); grep '^FAIL' $(1) || true; \
	echo "$$passed passed, $$failed failed, $$xfail known failures"; \
	[ "$$failed" -eq 0 ] && [ "$$passed" -gt 0 ]

# CI
# Every stage runs even after a failure, and lint and elab count as one result each. Lint, test,
# elab and formal run side by side within NUM job slots. Coverage then reads the runs of make
# test, and the mutants start from its full-size build and its results.
CI_RESULTS := $(BUILD)/ci_results.txt
ci:
	@mkdir -p $(BUILD); : > $(CI_RESULTS); rm -f $(BUILD)/ci_summary.txt $(BUILD)/ci_formal.txt
	@$(MAKE) --no-print-directory -k -j $(NUM) --output-sync=recurse ci-lint ci-test ci-elab ci-formal || true
	@$(MAKE) --no-print-directory ci-coverage COV_REUSE=1
	@$(MAKE) --no-print-directory ci-mutants MUTANT_BASE=. MUTANT_BASE_BUILD=$(abspath $(BUILD)) \
	  MUTANT_BASELINE=$(abspath $(TEST_RESULTS))
	@grep -v ' test$$' $(CI_RESULTS) > $(BUILD)/ci_all.txt; \
	cat $(TEST_RESULTS) $(BUILD)/ci_formal.txt >> $(BUILD)/ci_all.txt 2>/dev/null || true; \
	if grep -q '^FAIL test$$' $(CI_RESULTS) && ! grep -q '^FAIL' $(BUILD)/ci_all.txt; then \
	  echo "FAIL test" >> $(BUILD)/ci_all.txt; fi; \
	{ $(call result_summary,$(BUILD)/ci_all.txt); } | tee $(BUILD)/ci_summary.txt; \
	! grep -q '^FAIL' $(BUILD)/ci_all.txt && grep -q '^PASS' $(BUILD)/ci_all.txt

# The formal stage writes its own results file, because make test clears TEST_RESULTS when it starts.
CI_ARGS_formal = TEST_RESULTS=$(abspath $(BUILD))/ci_formal.txt
CI_STAGES := ci-lint ci-test ci-elab ci-formal ci-coverage ci-mutants
.PHONY: $(CI_STAGES)
$(CI_STAGES): ci-%:
	@if $(MAKE) --no-print-directory $* $(CI_ARGS_$*); then echo "PASS $*" >> $(CI_RESULTS); \
	else echo "FAIL $*" >> $(CI_RESULTS); fi

# FORMAT
FORMAT_FILES = $(shell find rtl -name '*.v' -o -name '*.sv')

format:
	$(VERIBLE_FORMAT) --inplace $(FORMAT_FILES)

format-check:
	@status=0; for f in $(FORMAT_FILES); do \
	  $(VERIBLE_FORMAT) --verify $$f > /dev/null 2>&1 || { echo "needs format: $$f"; status=1; }; \
	done; exit $$status

clean:
	rm -rf $(BUILD) obj_dir

# SYNTHESIS AND LAYOUT
# Not part of CI. The flow reads a copy of rtl/ and writes only below build/syn.
FLOW_HOME ?= /opt/orfs/flow
SYN_TOP   ?= mtr_apply
SYN_SIZE  ?= full
# Longest runs first, so that make -j2 synth keeps both slots busy to the end
SYN_UNITS ?= mtr_apply mtr_io mtr_dlout mtr_gram mtr_demap mtr_filt mtr_admm mtr_cmem mtr_csr mtr_sched mtr_ldl
SYN_ROOT   = $(abspath $(BUILD))/syn
SYN_WORK   = $(SYN_ROOT)/$(SYN_TOP)_$(SYN_SIZE)
SYN_RESULTS = $(SYN_WORK)/results/asap7/$(SYN_TOP)_$(SYN_SIZE)/base
SYN_LOG    = $(SYN_WORK)/logs/asap7/$(SYN_TOP)_$(SYN_SIZE)/base/1_4_sta.log
SYN_ABSTRACT_DIR = $(SYN_ROOT)/abstract_$(SYN_SIZE)
SYN_SUMMARY = $(SYN_ROOT)/summary_$(SYN_SIZE).txt
SYN_CORES ?= 3

# Each top and size has its own lock, so two different units can run at once (make -j2 synth)
# while a second run of the same unit waits.
SYN_FLOW   = flock $(SYN_WORK).lock $(MAKE) --no-print-directory -C $(FLOW_HOME) \
	DESIGN_CONFIG=$(SYN_WORK)/syn/config.mk WORK_HOME=$(SYN_WORK) SYN_TOP=$(SYN_TOP) SYN_SIZE=$(SYN_SIZE) \
	SYN_UNITS="$(SYN_UNITS)" SYN_ABSTRACT_DIR=$(SYN_ABSTRACT_DIR) NUM_CORES=$(SYN_CORES)
SYN_STA    = $(SYN_FLOW) OPENROAD_EXE=$(shell command -v sta) run

# The RTL record of a unit: a SHA-256 line for every source file it can read, relative to rtl/.
# A unit or sub-block reads its unit's folder, rtl/common and the files of rtl/include that these include.
syn_rtl_list = (cd $(1) && unit=$(2) && dir=$${unit\#mtr_} && dir=$${dir%%_*} && \
	{ find $$dir common -maxdepth 1 -type f \( -name '*.v' -o -name '*.vh' \); \
	  sed -n 's/^ *`include "\([^"]*\)".*/include\/\1/p' $$dir/*.v common/*.v | sort -u | while read f; do \
	    test -f $$f && echo $$f; done; } | LC_ALL=C sort -u | xargs sha256sum)

.PHONY: synth synth-unit synth-top synth-report syn-check syn-copy
synth-top: SYN_TOP = mtr_top
syn-check: SYN_TOP = mtr_top

# A run reads its own copy of rtl/ and syn/, so edits made during a long run do not reach it.
syn-copy:
	@mkdir -p $(SYN_WORK); rm -rf $(SYN_WORK)/rtl $(SYN_WORK)/syn; cp -rp rtl syn $(SYN_WORK)/

# Units run one at a time, or two at a time with make -j2 synth. A failed unit does not stop the
# others, and synth-top then stops at its missing abstract.
SYN_UNIT_TARGETS = $(addprefix synth-unit-,$(SYN_UNITS))
.PHONY: $(SYN_UNIT_TARGETS)
$(SYN_UNIT_TARGETS): synth-unit-%:
	@$(MAKE) --no-print-directory synth-unit SYN_TOP=$*

synth:
	@status=0; \
	$(MAKE) --no-print-directory -k $(SYN_UNIT_TARGETS) || status=1; \
	$(MAKE) --no-print-directory synth-top || status=1; \
	$(MAKE) --no-print-directory synth-report || status=1; \
	exit $$status

# The flow's own synth target also loads the netlist into OpenROAD, which does not hold the
# full-size units. Only the Yosys netlist is built, and OpenSTA times it. The abstracts and the
# RTL record are removed first and written last, so a failed run leaves no abstract behind.
synth-unit: syn-copy
	rm -f $(SYN_ABSTRACT_DIR)/$(SYN_TOP)_*.lib $(SYN_ABSTRACT_DIR)/$(SYN_TOP).rtl $(SYN_LOG)
	$(SYN_FLOW) $(SYN_RESULTS)/1_2_yosys.v
	$(SYN_STA) RUN_SCRIPT=$(SYN_WORK)/syn/model.tcl RUN_LOG_NAME_STEM=1_3_model
	$(SYN_STA) RUN_SCRIPT=$(SYN_WORK)/syn/sta.tcl RUN_LOG_NAME_STEM=1_4_sta
	{ sed -n 's/^yosys cells and area: \([0-9]*\) cells, \([0-9.]*\) um2$$/# cells \1 area \2/p' $(SYN_LOG); \
	  $(call syn_rtl_list,$(SYN_WORK)/rtl,$(SYN_TOP)); } > $(SYN_ABSTRACT_DIR)/$(SYN_TOP).rtl.new
	mv $(SYN_ABSTRACT_DIR)/$(SYN_TOP).rtl.new $(SYN_ABSTRACT_DIR)/$(SYN_TOP).rtl

# Every unit needs both abstracts and an RTL record equal to its RTL in this tree. A stale
# abstract stops the run, or with SYN_STALE_OK=1 is listed in the report and fails the target
# after the run.
syn-check:
	@mkdir -p $(SYN_WORK); rm -f $(SYN_WORK)/stale.txt; status=0; \
	for unit in $(SYN_UNITS); do \
	  for file in $${unit}_WC.lib $${unit}_BC.lib $$unit.rtl; do \
	    test -s $(SYN_ABSTRACT_DIR)/$$file || { echo "missing abstract file $(SYN_ABSTRACT_DIR)/$$file"; status=1; }; \
	  done; \
	  test -s $(SYN_ABSTRACT_DIR)/$$unit.rtl || continue; \
	  $(call syn_rtl_list,rtl,$$unit) > $(SYN_WORK)/$$unit.rtl; \
	  grep -v '^#' $(SYN_ABSTRACT_DIR)/$$unit.rtl > $(SYN_WORK)/$$unit.rtl.old; \
	  if ! cmp -s $(SYN_WORK)/$$unit.rtl $(SYN_WORK)/$$unit.rtl.old; then \
	    echo "stale abstract of $$unit, RTL files that differ:"; \
	    diff $(SYN_WORK)/$$unit.rtl.old $(SYN_WORK)/$$unit.rtl | sed -n 's/^[<>] [0-9a-f]*  /  /p' | sort -u; \
	    echo $$unit >> $(SYN_WORK)/stale.txt; \
	  fi; \
	done; \
	if [ $$status -ne 0 ]; then exit 1; fi; \
	if [ -s $(SYN_WORK)/stale.txt ] && [ "$(SYN_STALE_OK)" != 1 ]; then exit 1; fi

synth-top: syn-check syn-copy
	rm -f $(SYN_LOG)
	$(SYN_FLOW) $(SYN_RESULTS)/1_2_yosys.v
	$(SYN_STA) RUN_SCRIPT=$(SYN_WORK)/syn/model.tcl RUN_LOG_NAME_STEM=1_3_model
	$(SYN_STA) RUN_SCRIPT=$(SYN_WORK)/syn/sta.tcl RUN_LOG_NAME_STEM=1_4_sta
	@if [ -s $(SYN_WORK)/stale.txt ]; then echo "mtr_top was timed with stale abstracts of:" $$(cat $(SYN_WORK)/stale.txt); exit 1; fi

# One line per unit and for mtr_top from the SUMMARY line of each timing log. A missing log or
# line fails the target.
# Port budgets of a sub-block from the run of its enclosing unit, which must have been made at the
# same size: make syn-budget SYN_TOP=<unit> SYN_SIZE=layout SYN_BUDGET_INST=<instance>
# SYN_BUDGET_PINS="<pin patterns>". The BUDGET lines of 1_5_budget.log go into the SDC table.
.PHONY: syn-budget
syn-budget:
	@test -f $(SYN_RESULTS)/1_3_models.v || { echo "no synthesis of $(SYN_TOP) at $(SYN_SIZE)"; exit 1; }
	$(SYN_STA) RUN_SCRIPT=$(CURDIR)/syn/budget.tcl RUN_LOG_NAME_STEM=1_5_budget \
	  SYN_BUDGET_INST=$(SYN_BUDGET_INST) SYN_BUDGET_PINS="$(SYN_BUDGET_PINS)"

synth-report:
	@mkdir -p $(SYN_ROOT); status=0; { \
	echo "top cells area_um2 setup_wc setup_bc internal_setup_wc hold_wc hold_bc"; \
	for top in $(SYN_UNITS) mtr_top; do \
	  log=$(SYN_ROOT)/$${top}_$(SYN_SIZE)/logs/asap7/$${top}_$(SYN_SIZE)/base/1_4_sta.log; \
	  line=$$(grep -s '^SUMMARY ' $$log | tail -n 1 | cut -d' ' -f2-); \
	  if [ -z "$$line" ]; then line="$$top - - - - - - -"; echo "no result for $$top" >&2; status=1; fi; \
	  echo "$$line"; \
	done; } > $(SYN_SUMMARY); column -t $(SYN_SUMMARY); exit $$status

-include syn/pnr.mk
-include dv/gate/gate.mk
-include dv/mutants/mutants.mk
-include dv/formal/formal.mk
-include dv/cov/coverage.mk
