# GATE LEVEL
# Not part of CI. mtr_top at the layout size is too large to simulate as one netlist, so each
# group below replaces the RTL of a few units with their layout-size netlists
# (make syn-netlist SYN_TOP=<unit> SYN_SIZE=layout) and keeps the other units as RTL. Every
# unit is in exactly one group.
GATE_DIR      := $(BUILD)/gate
GATE_PARAMS   := ANT=8 LAY=4 TEN=4
GATE_CELL_DIR  = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_COMB      = $(addprefix $(GATE_CELL_DIR)/asap7sc7p5t_,$(addsuffix _RVT_TT_201020.v,AO OA INVBUF SIMPLE))
GATE_MACROS   := $(shell cat rtl/common/asap7/models.f)
GATE_RTL      := $(filter %.v,$(shell cat $(RTL_F)))
GATE_JOBS     ?= 2
GATE_OPT      ?= -O0
GATE_TIMEOUT  ?= 14400

# GROUPS
# A group is named after its first unit and holds about 300,000 cells or less, so that its
# Verilator build stays near 8 GB.
GATE_GROUPS := io gram apply filt sched demap
GATE_UNITS_io    := mtr_io mtr_cmem mtr_admm
GATE_UNITS_gram  := mtr_gram mtr_ldl
GATE_UNITS_apply := mtr_apply
GATE_UNITS_filt  := mtr_filt
GATE_UNITS_sched := mtr_sched mtr_csr
GATE_UNITS_demap := mtr_demap mtr_dlout

# Every group runs an MMSE test, and a group that holds mtr_admm, mtr_dlout or mtr_io (with its
# DL path) also an ADMM and a DL test.
GATE_UL_TESTS   := mmse_layers
GATE_FULL_TESTS := mmse_layers admm_iters dl_layers
gate_tests = $(if $(filter mtr_io mtr_admm mtr_dlout,$(GATE_UNITS_$(1))),$(GATE_FULL_TESTS),$(GATE_UL_TESTS))

# NETLISTS
# A unit is synthesized again when its own folder, rtl/common, the files of rtl/include that
# these include or the flow settings are newer than its netlist. The flow itself would also redo a unit after a change in another
# unit's folder, so it is not asked otherwise. The copy in GATE_DIR has its modules renamed.
GATE_UNITS    = $(foreach group,$(GATE_GROUPS),$(GATE_UNITS_$(group)))
gate_syn      = $(abspath $(BUILD))/syn/$(1)_layout/results/asap7/$(1)_layout/base/1_2_yosys.v
gate_netlist  = $(GATE_DIR)/netlist/$(1).v
gate_unit_dir = rtl/$(patsubst mtr_%,%,$(1))
gate_unit_src = $(wildcard $(call gate_unit_dir,$(1))/*.v rtl/common/*.v rtl/common/*.vh \
	$(addprefix rtl/include/,$(shell sed -n 's/^ *`include "\([^"]*\)".*/\1/p' \
	$(call gate_unit_dir,$(1))/*.v rtl/common/*.v | sort -u)))

define gate_netlist_rule
$(call gate_syn,$(1)): $(call gate_unit_src,$(1)) syn/config.mk
	@$$(MAKE) --no-print-directory syn-netlist SYN_TOP=$(1) SYN_SIZE=layout
	@test -s $$@ || { echo "no netlist $$@"; exit 1; }
	@touch $$@

$(call gate_netlist,$(1)): $(call gate_syn,$(1)) dv/gate/netlist.awk
	@mkdir -p $$(@D)
	awk -v top=$(1) -v params="$(GATE_PARAMS)" -f dv/gate/netlist.awk $$< $$< > $$@.$$$$$$$$ && mv $$@.$$$$$$$$ $$@
endef
$(foreach unit,$(GATE_UNITS),$(eval $(call gate_netlist_rule,$(unit))))

.PHONY: gate-netlists gate-models
gate-netlists: $(foreach unit,$(GATE_UNITS),$(call gate_netlist,$(unit)))

gate-models:
	@for file in $(GATE_COMB) $(GATE_CELL_DIR)/dff.v $(GATE_CELL_DIR)/empty.v $(GATE_MACROS); do \
	  test -s $$file || { echo "missing model $$file"; exit 1; }; done
	@ls $(GATE_CELL_DIR)/*RVT*.v > /dev/null || { echo "missing models $(GATE_CELL_DIR)/*RVT*.v"; exit 1; }

# The RTL of a group: every file of the file list outside the folders of its units.
gate_rtl = $(filter-out $(foreach unit,$(GATE_UNITS_$(1)),$(call gate_unit_dir,$(unit))/%),$(GATE_RTL))
gate_group_netlists = $(foreach unit,$(GATE_UNITS_$(1)),$(call gate_netlist,$(unit)))

# VERILATOR
# The harness of dv/top is built without the bound checkers, which reach into the RTL
# hierarchy. Its probe binds to ports of mtr_sched only and is kept. The flip-flop cells come from the flow's dff.v and asap7_seq.v, because
# Verilator does not read the UDP tables of the platform's sequential cells. The RTL units use
# the behavioral RAM arrays (no MTR_SRAM_MACROS), the netlists the macro models.
GATE_VFLAGS := --cc --exe -O1 --x-assign unique --x-initial unique \
	--quiet -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN --timescale 1ns/1ps \
	+1364-2005ext+v -Irtl/include -Irtl/common \
	--output-split 10000 --output-split-cfuncs 500

GATE_BUILDS = $(addprefix gate-build-,$(GATE_GROUPS))
GATE_TESTS  = $(addprefix test-gate-,$(GATE_GROUPS))
GATE_X      = $(addprefix test-gate-x-,$(GATE_GROUPS))
GATE_HARNESS = $(TOP_SOURCES) $(wildcard dv/top/*.h dv/model/*.h) dv/top/tb_probe.sv
.PHONY: test-gate test-gate-x $(GATE_BUILDS) $(GATE_TESTS) $(GATE_X)

# A group's simulator is built again when a netlist, an RTL file, the harness or a model is
# newer. A failed build leaves none. Verilator exits before the C++ is compiled, so that its
# memory is free for the compiler. The C++ is compiled at -O0, because at -Os a netlist file
# takes about ten times longer and the compile, not the run, bounds a group.
define gate_build_rule
$(GATE_DIR)/$(1)/sim: $(call gate_group_netlists,$(1)) $(call gate_rtl,$(1)) $(wildcard rtl/include/*.vh) \
	  $(GATE_HARNESS) dv/gate/asap7_seq.v $(GATE_MACROS) | gate-models
	@mkdir -p $$(@D); rm -f $$@
	$$(VERILATOR) $$(GATE_VFLAGS) --top-module mtr_top $$(addprefix -G,$$(GATE_PARAMS)) \
	  -CFLAGS "-std=c++17 -I$$(abspath dv/top) -I$$(abspath dv/model)" \
	  $$(addprefix -CFLAGS -DPARAM_,$$(GATE_PARAMS)) --Mdir $$(@D)/obj -o ../sim \
	  $$(GATE_COMB) $$(GATE_CELL_DIR)/dff.v $$(GATE_CELL_DIR)/empty.v dv/gate/asap7_seq.v $$(GATE_MACROS) \
	  $(call gate_group_netlists,$(1)) $(call gate_rtl,$(1)) $$(abspath dv/top/tb_probe.sv $$(TOP_SOURCES)) \
	  > $$(@D)/build.log 2>&1 || { tail -n 30 $$(@D)/build.log; echo "build of $$@ failed"; exit 1; }
	$$(MAKE) --no-print-directory -j $$(GATE_JOBS) -C $$(@D)/obj -f Vmtr_top.mk \
	  OPT_FAST=$$(GATE_OPT) OPT_SLOW=$$(GATE_OPT) OPT_GLOBAL=$$(GATE_OPT) >> $$(@D)/build.log 2>&1 \
	  || { tail -n 30 $$(@D)/build.log; echo "build of $$@ failed"; exit 1; }

gate-build-$(1): $(GATE_DIR)/$(1)/sim
endef
$(foreach group,$(GATE_GROUPS),$(eval $(call gate_build_rule,$(group))))

# Each test of a group runs with its own seed of TOP_CASES and passes on a PASS line and no
# FAIL line. A known failure of the RTL harness is not excused here.
gate_log = $(GATE_DIR)/$(1)/run_gate_$(1)_$(2)_$(call top_seed,$(2)).log

define gate_run_rule
.PHONY: gate-run-$(1)-$(2)
gate-run-$(1)-$(2): TEST_TIMEOUT = $(GATE_TIMEOUT)
gate-run-$(1)-$(2):
	$$(call vl_run,gate/$(1)/$(2),$(GATE_DIR)/$(1),$(call top_seed,$(2)),+test=$(2))
endef
$(foreach group,$(GATE_GROUPS),$(foreach test,$(call gate_tests,$(group)),\
  $(eval $(call gate_run_rule,$(group),$(test)))))

$(GATE_TESTS): TEST_RESULTS = $(abspath $(GATE_DIR))/results.txt
$(GATE_TESTS): test-gate-%:
	@$(MAKE) --no-print-directory gate-build-$*
	@rm -f $(GATE_DIR)/$*/run_*.log
	@$(MAKE) --no-print-directory $(addprefix gate-run-$*-,$(call gate_tests,$*)) TEST_RESULTS=$(TEST_RESULTS)
	@status=0; for log in $(foreach test,$(call gate_tests,$*),$(call gate_log,$*,$(test))); do \
	  grep -q '^PASS' $$log 2>/dev/null && ! grep -q '^FAIL' $$log || status=1; done; \
	echo "gate level $*: $(GATE_UNITS_$*) as netlists, $(call gate_tests,$*):" \
	  "$$([ $$status -eq 0 ] && echo passed || echo failed)"; exit $$status

test-gate:
	@$(MAKE) --no-print-directory -k $(GATE_TESTS)

# ICARUS
# Every flip-flop, latch and memory of the netlists and of the RTL units starts unknown, and no
# model has an initial value. The platform's sequential cells are its UDP models here.
$(GATE_X): test-gate-x-%: gate-models
	@$(MAKE) --no-print-directory $(call gate_group_netlists,$*)
	@mkdir -p $(GATE_DIR)/$*; rm -f $(GATE_DIR)/$*/gate_x.vvp $(GATE_DIR)/$*/gate_x.log
	iverilog -g2005 -gno-specify -o $(GATE_DIR)/$*/gate_x.vvp -s tb_gate_x -I rtl/include -I rtl/common \
	  $(GATE_CELL_DIR)/*RVT*.v $(GATE_CELL_DIR)/empty.v $(GATE_MACROS) $(call gate_group_netlists,$*) \
	  $(call gate_rtl,$*) dv/gate/tb_gate_x.v > $(GATE_DIR)/$*/gate_x_build.log 2>&1 \
	  || { tail -n 30 $(GATE_DIR)/$*/gate_x_build.log; echo "build of $(GATE_DIR)/$*/gate_x.vvp failed"; exit 1; }
	timeout $(GATE_TIMEOUT) vvp -n $(GATE_DIR)/$*/gate_x.vvp > $(GATE_DIR)/$*/gate_x.log 2>&1; \
	  tail -n 20 $(GATE_DIR)/$*/gate_x.log
	@grep -q '^PASS' $(GATE_DIR)/$*/gate_x.log && ! grep -q '^FAIL' $(GATE_DIR)/$*/gate_x.log

test-gate-x:
	@$(MAKE) --no-print-directory -k $(GATE_X)
