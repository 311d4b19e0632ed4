# MUTANTS
# Deliberate test bugs of dv/mutants/mutants.tsv, each applied to its own copy of rtl/ below
# $(BUILD)/mutants. A unit's rows join the list once its own unit tests pass.
MUTANT_UNITS ?= admm apply cmem csr demap dlout filt gram io ldl sched
MUTANT_JOBS ?= $(NUM)
MUTANT_WORK := $(abspath $(BUILD))/mutants

# make ci passes MUTANT_BASE=. with the build and results of its make test, so the unmutated
# design is neither built nor run again.
MUTANT_BASE ?=
MUTANT_BASE_BUILD ?=
MUTANT_BASELINE ?=

.PHONY: mutants
mutants:
	@mkdir -p $(BUILD); touch $(TEST_RESULTS)
	@MUTANT_JOBS=$(MUTANT_JOBS) MUTANT_UNITS="$(MUTANT_UNITS)" MUTANT_WORK=$(MUTANT_WORK) \
	  MUTANT_BASE=$(MUTANT_BASE) MUTANT_BASE_BUILD=$(MUTANT_BASE_BUILD) MUTANT_BASELINE=$(MUTANT_BASELINE) \
	  VERILATOR="$(VERILATOR)" dv/mutants/run.sh > $(MUTANT_WORK).log
	@sort $(MUTANT_WORK)/results.txt | awk '/^M[0-9]+ / { \
	  id = $$1; verdict = $$2; $$1 = ""; $$2 = ""; detail = substr($$0, 3); \
	  if (verdict == "killed") print "PASS mutant " id; \
	  else if (verdict == "equivalent" || verdict == "waived") next; \
	  else print "FAIL mutant " id " " verdict " (" detail ")" }' | tee $(MUTANT_WORK)/lines.txt >> $(TEST_RESULTS)
	@cat $(MUTANT_WORK)/lines.txt; ! grep -q '^FAIL' $(MUTANT_WORK)/lines.txt
