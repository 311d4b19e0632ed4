# SIZE AND TOP
# SYN_TOP is mtr_apply or mtr_top. SYN_SIZE is full (64 x 16) or layout (8 x 4).
SYN_TOP  ?= mtr_apply
SYN_SIZE ?= full
export SYN_HOME := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))

ifeq ($(SYN_SIZE),full)
  SYN_PARAMS = ANT 64 LAY 16 TEN 4
  export SYN_STA_MODELS = mtr_cmul
else ifeq ($(SYN_SIZE),layout)
  SYN_PARAMS = ANT 8 LAY 4 TEN 4
else
  $(error SYN_SIZE must be full or layout)
endif

export PLATFORM             = asap7
export DESIGN_NAME          = $(SYN_TOP)
export DESIGN_NICKNAME      = $(SYN_TOP)_$(SYN_SIZE)
# The make targets copy rtl/ into WORK_HOME, so the flow never reads the work tree.
export VERILOG_FILES        = $(addprefix $(WORK_HOME)/,$(filter %.v,$(shell cat $(WORK_HOME)/rtl/mtr.f)))
export VERILOG_INCLUDE_DIRS = $(WORK_HOME)/rtl/include $(WORK_HOME)/rtl/common
export VERILOG_TOP_PARAMS   = $(SYN_PARAMS)
export SDC_FILE             = $(SYN_HOME)/constraint.sdc

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =

# Instance caching makes identical instances share one module, so the 1,024 complex multipliers
# are mapped once. Without it read_slang writes a module per instance and ABC runs 1,024 times.
export SYNTH_SLANG_ARGS   = --disable-instance-caching=false
export SYNTH_HIERARCHICAL = 1

# Only 1RW fakeram and one 32 x 46 register file exist for asap7, and most wrapper bits are 1R1W.
# Arrays over SYNTH_MEMORY_MAX_BITS are therefore cut to one row, which keeps the port logic and
# the read register but not the array or its address decode.
export SYNTH_MOCK_LARGE_MEMORIES = 1

# CORNERS
export CORNER        = WC
export CORNERS       = WC BC
export WC_LIB_FILES  = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES  = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND LAYOUT
export CORE_UTILIZATION  = 40
export PLACE_DENSITY     = 0.60
export MACRO_PLACE_HALO  = 2 2
export GDS_ALLOW_EMPTY   = fake.*
