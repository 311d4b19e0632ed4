# LAYOUT
# Each run lays out one top at one size from syn/config.mk and syn/constraint.sdc, in its own
# folder below build/pnr. A run is named <top>_<size>, and the largest runs come first so that
# make -j2 pnr keeps both slots busy.
PNR_ROOT   = $(abspath $(BUILD))/pnr
PNR_CORES ?= 2

# mtr_top and most units are too large to lay out at the layout size on this machine, so a run
# is a whole unit, a unit at the small size, or a sub-block of a unit.
PNR_RUNS  ?= mtr_sched_small mtr_admm_small mtr_io_out_layout mtr_filt_out_layout \
             mtr_dlout_out_layout mtr_ldl_scale_layout mtr_apply_out_layout mtr_demap_param_layout \
             mtr_csr_host_layout mtr_gram_zf_layout mtr_dlout_lane_layout mtr_cmem_layout
PNR_TARGETS = $(addprefix pnr-,$(PNR_RUNS))

pnr_size = $(lastword $(subst _, ,$(1)))
pnr_top  = $(patsubst %_$(call pnr_size,$(1)),%,$(1))

.PHONY: pnr pnr-run pnr-report

pnr:
	@status=0; \
	$(MAKE) --no-print-directory -k $(PNR_TARGETS) || status=1; \
	$(MAKE) --no-print-directory pnr-report || status=1; \
	exit $$status

# Any <top>_<size> can be run alone as pnr-<top>_<size>.
pnr-%:
	@$(MAKE) --no-print-directory pnr-run SYN_ROOT=$(PNR_ROOT) SYN_CORES=$(PNR_CORES) \
	  SYN_TOP=$(call pnr_top,$*) SYN_SIZE=$(call pnr_size,$*)

# The SDC shifts the port budgets by the clock insertion delay in layout runs only.
pnr-run: export SYN_LAYOUT_RUN = 1
pnr-run: syn-copy
	$(SYN_FLOW) finish

pnr-report:
	@syn/pnr_report.sh $(PNR_ROOT) $(PNR_RUNS)

# The Yosys netlist alone, for the gate-level tests.
.PHONY: syn-netlist
syn-netlist: syn-copy
	$(SYN_FLOW) $(SYN_RESULTS)/1_2_yosys.v
