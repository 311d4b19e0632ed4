UNIT_TESTS += test-mtr_admm

MTR_ADMM_TB = dv/unit/mtr_admm/tb_mtr_admm.cpp $(MODEL_LIB)
# Sources of the unit that the shipped file lists do not name yet
MTR_ADMM_RTL := $(filter-out $(shell cat $(RTL_F)),rtl/admm/mtr_admm_box.v rtl/admm/mtr_admm_queue.v \
	rtl/admm/mtr_admm_issue.v rtl/admm/mtr_admm_wb.v rtl/admm/mtr_admm.v)
MTR_ADMM_CHK := $(filter-out $(shell cat $(CHK_F)),rtl/checkers/mtr_admm_chk.sv)
MTR_ADMM_FLAGS := $(MTR_ADMM_RTL) $(MTR_ADMM_CHK)

# Each build is its own target, so that make -j builds them side by side.
.PHONY: test-mtr_admm-full test-mtr_admm-small
test-mtr_admm: test-mtr_admm-full test-mtr_admm-small

test-mtr_admm-full:
	$(call vl_test,mtr_admm/full,mtr_admm,ANT=64 LAY=16 TEN=4,$(MTR_ADMM_TB),61,$(MTR_ADMM_FLAGS))

test-mtr_admm-small:
	$(call vl_test,mtr_admm/small,mtr_admm,ANT=8 LAY=4 TEN=4,$(MTR_ADMM_TB),62,$(MTR_ADMM_FLAGS))
