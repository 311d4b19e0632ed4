# SIZE AND TOP
# SYN_TOP is a unit or mtr_top. SYN_SIZE is full (64 x 16) or layout (8 x 4), or a reduced size
# below.
SYN_TOP  ?= mtr_apply
SYN_SIZE ?= full
export SYN_HOME := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))

ifeq ($(SYN_SIZE),full)
  SYN_PARAMS = ANT 64 LAY 16 TEN 4
  export SYN_STA_MODELS = mtr_cmul
  # At full size mtr_top is timed with the units as abstracts, which the units' own runs write
  # to SYN_ABSTRACT_DIR.
  ifeq ($(SYN_TOP),mtr_top)
    export SYNTH_BLACKBOXES = $(SYN_UNITS)
    export SYN_ABSTRACTS    = $(SYN_UNITS)
  endif
else ifeq ($(SYN_SIZE),layout)
  SYN_PARAMS = ANT 8 LAY 4 TEN 4
# A reduced size for the layout of units that are too large at the layout size. The units
# elaborate at 4 x 4, and mtr_top does not.
else ifeq ($(SYN_SIZE),small)
  SYN_PARAMS = ANT 4 LAY 4 TEN 4
  # The scheduler also takes its descriptor and completion queues at the depth of its proofs.
  ifeq ($(SYN_TOP),mtr_sched)
    SYN_PARAMS += QUEUE_DEPTH 4 CQ_DEPTH 4
  endif
else
  $(error SYN_SIZE must be full, layout or small)
endif

export PLATFORM             = asap7
export DESIGN_NAME          = $(SYN_TOP)
export DESIGN_NICKNAME      = $(SYN_TOP)_$(SYN_SIZE)
# The make targets copy rtl/ and syn/ into WORK_HOME, so the flow never reads the work tree.
export VERILOG_FILES        = $(addprefix $(WORK_HOME)/,$(filter %.v,$(shell cat $(WORK_HOME)/rtl/mtr.f)))
export VERILOG_INCLUDE_DIRS = $(WORK_HOME)/rtl/include $(WORK_HOME)/rtl/common
export VERILOG_TOP_PARAMS   = $(SYN_PARAMS)
export SDC_FILE             = $(SYN_HOME)/constraint.sdc

# MACROS
# MTR_SRAM_MACROS makes the RAM wrappers build their arrays from these macros.
SYN_MACROS = fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46 \
             fakeram7_256x256 fakeram7_64x256 fakeram7_128x64
export VERILOG_DEFINES  = -DMTR_SRAM_MACROS
export ADDITIONAL_LEFS  = $(foreach macro,$(SYN_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(SYN_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =

# Instance caching makes identical instances share one module, so the 1,024 complex multipliers
# are mapped once. Without it read_slang writes a module per instance and ABC runs 1,024 times.
export SYNTH_SLANG_ARGS   = --disable-instance-caching=false
export SYNTH_HIERARCHICAL = 1

# The hierarchy pass needs a size for every black box and has none for the unit abstracts. The
# full-size mtr_top holds only the units and the reset synchronizer, so it is flattened instead.
ifeq ($(SYN_TOP)_$(SYN_SIZE),mtr_top_full)
  export SYNTH_HIERARCHICAL = 0
endif

# Every wrapper array over 4,096 bits is a macro, and the flip-flop arrays left in the units are
# synthesized as they are. Mocking would cut those arrays to one row (and trips a Yosys assertion
# on the multi-port accumulators of mtr_gram and mtr_ldl). The bit limit stops a run in which a
# RAM wrapper failed to map, because every wrapper array is far larger.
export SYNTH_MOCK_LARGE_MEMORIES = 0
export SYNTH_MEMORY_MAX_BITS     = 65536

# CORNERS
export CORNER        = WC
export CORNERS       = WC BC
export WC_LIB_FILES  = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES  = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND LAYOUT
export CORE_UTILIZATION  = 40
# The 96 register files of the egress banks take about 77,000 um2 with their halos, the whole core
# at 40%, and macro placement finds no room for the cells. That run is floorplanned at 25%.
ifeq ($(SYN_TOP),mtr_io_out)
  export CORE_UTILIZATION = 25
endif
export PLACE_DENSITY     = 0.60
export GDS_ALLOW_EMPTY   = fake.*

# A halo of 2 um left channels between macros that had no rows after the row halo of the
# platform, and detailed placement failed on the cells that global placement put there.
export MACRO_PLACE_HALO  = 5 5

export HOLD_SLACK_MARGIN     = 5
export PRE_CTS_TCL           = $(SYN_HOME)/hold.tcl
export PRE_GLOBAL_ROUTE_TCL  = $(SYN_HOME)/hold.tcl
export POST_FINAL_REPORT_TCL = $(SYN_HOME)/signoff.tcl
