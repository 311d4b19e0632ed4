# GATE LEVEL
# Not part of CI. Both targets simulate the layout-size netlist of mtr_top from syn-netlist, with
# the platform's cell models and the macro models of rtl/common/asap7.
GATE_DIR     := $(BUILD)/gate
GATE_NETLIST  = $(abspath $(BUILD))/syn/mtr_top_layout/results/asap7/mtr_top_layout/base/1_2_yosys.v
GATE_PARAMS  := ANT=8 LAY=4 TEN=4
GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_COMB     = $(addprefix $(GATE_CELL_DIR)/asap7sc7p5t_,$(addsuffix _RVT_TT_201020.v,AO OA INVBUF SIMPLE))
GATE_MACROS  := $(shell cat rtl/common/asap7/models.f)
GATE_TEST    ?= mmse_layers
GATE_JOBS    ?= 3

# The netlist is rebuilt when any file of the RTL or the flow settings is newer.
$(GATE_NETLIST): $(shell find rtl -name '*.v' -o -name '*.vh') syn/config.mk
	@$(MAKE) --no-print-directory syn-netlist SYN_TOP=mtr_top SYN_SIZE=layout
	@test -s $@ || { echo "no netlist $@"; exit 1; }

.PHONY: test-gate test-gate-x gate-build

# VERILATOR
# The harness is built without the bound checkers, which reach into the RTL hierarchy. The
# flip-flop cells come from the flow's dff.v and asap7_seq.v, because Verilator does not read
# the UDP tables of the platform's sequential cells.
GATE_VFLAGS := --cc --exe --build -j $(GATE_JOBS) -O1 --x-assign unique --x-initial unique \
	--quiet -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN --timescale 1ns/1ps \
	--output-split 10000 --output-split-cfuncs 500

gate-build: $(GATE_NETLIST)
	@for file in $(GATE_COMB) $(GATE_CELL_DIR)/dff.v $(GATE_CELL_DIR)/empty.v $(GATE_MACROS); do \
	  test -s $$file || { echo "missing model $$file"; exit 1; }; done
	@mkdir -p $(GATE_DIR); rm -f $(GATE_DIR)/sim
	$(VERILATOR) $(GATE_VFLAGS) --top-module mtr_top \
	  -CFLAGS "-std=c++17 -I$(abspath dv/top) -I$(abspath dv/model)" \
	  $(addprefix -CFLAGS -DPARAM_,$(GATE_PARAMS)) --Mdir $(GATE_DIR)/obj -o ../sim \
	  $(GATE_COMB) $(GATE_CELL_DIR)/dff.v $(GATE_CELL_DIR)/empty.v dv/gate/asap7_seq.v \
	  $(GATE_MACROS) $(GATE_NETLIST) $(abspath $(TOP_SOURCES)) > $(GATE_DIR)/build.log 2>&1 \
	  || { tail -n 30 $(GATE_DIR)/build.log; echo "build of $(GATE_DIR) failed"; exit 1; }

test-gate: TEST_TIMEOUT = 7200
GATE_LOG = $(GATE_DIR)/run_gate_$(GATE_TEST)_$(call top_seed,$(GATE_TEST)).log

test-gate: gate-build
	@rm -f $(GATE_LOG)
	$(call vl_run,gate/$(GATE_TEST),$(GATE_DIR),$(call top_seed,$(GATE_TEST)),+test=$(GATE_TEST))
	@grep -q '^PASS' $(GATE_LOG) && ! grep -q '^FAIL' $(GATE_LOG)

# ICARUS
# Every flip-flop and memory starts unknown, and no model has an initial value.
test-gate-x: $(GATE_NETLIST)
	@mkdir -p $(GATE_DIR)
	iverilog -g2005 -gno-specify -o $(GATE_DIR)/gate_x.vvp -s tb_gate_x -I rtl/include \
	  $(GATE_CELL_DIR)/*RVT*.v $(GATE_CELL_DIR)/empty.v $(GATE_MACROS) $(GATE_NETLIST) \
	  dv/gate/tb_gate_x.v > $(GATE_DIR)/gate_x_build.log 2>&1 \
	  || { tail -n 30 $(GATE_DIR)/gate_x_build.log; exit 1; }
	timeout 3600 vvp -n $(GATE_DIR)/gate_x.vvp > $(GATE_DIR)/gate_x.log 2>&1; tail -n 20 $(GATE_DIR)/gate_x.log
	@grep -q '^PASS' $(GATE_DIR)/gate_x.log && ! grep -q '^FAIL' $(GATE_DIR)/gate_x.log
