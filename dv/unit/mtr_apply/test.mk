UNIT_TESTS += test-mtr_apply

MTR_APPLY_TB = dv/unit/mtr_apply/tb_mtr_apply.cpp $(MODEL_LIB)
# Sources of the unit that the shipped file lists do not name yet
MTR_APPLY_RTL := $(filter-out $(shell cat $(RTL_F)),rtl/apply/mtr_apply_tile.v rtl/apply/mtr_apply_pf.v rtl/apply/mtr_apply_out.v rtl/apply/mtr_apply.v)
MTR_APPLY_CHK := $(filter-out $(shell cat $(CHK_F)),rtl/checkers/mtr_apply_chk.sv)
MTR_APPLY_FLAGS := $(MTR_APPLY_RTL) $(MTR_APPLY_CHK)

# Each build is its own target, so that make -j builds them side by side.
.PHONY: test-mtr_apply-full test-mtr_apply-small
test-mtr_apply: test-mtr_apply-full test-mtr_apply-small

test-mtr_apply-full:
	$(call vl_test,mtr_apply/full,mtr_apply,ANT=64 LAY=16 TEN=4,$(MTR_APPLY_TB),41,$(MTR_APPLY_FLAGS))

test-mtr_apply-small:
	$(call vl_test,mtr_apply/small,mtr_apply,ANT=8 LAY=4 TEN=4,$(MTR_APPLY_TB),42,$(MTR_APPLY_FLAGS))
