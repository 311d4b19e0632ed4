UNIT_TESTS += test-mtr_filt

MTR_FILT_TB := dv/unit/mtr_filt/tb_mtr_filt.cpp dv/model/model_common.cpp dv/model/model_gram.cpp \
	dv/model/model_ldl.cpp dv/model/model_filt.cpp dv/model/model_apply.cpp
# Sources of the unit that the shipped file list does not name yet
MTR_FILT_RTL := $(filter-out $(shell cat $(RTL_F)),rtl/filt/mtr_filt_inv.v rtl/filt/mtr_filt_prod.v \
	rtl/filt/mtr_filt_out.v rtl/filt/mtr_filt.v)
MTR_FILT_CHK := $(filter-out $(shell cat $(CHK_F)),$(wildcard rtl/checkers/mtr_filt_chk.sv))
MTR_FILT_FLAGS := $(MTR_FILT_RTL) $(MTR_FILT_CHK)

test-mtr_filt:
	$(call vl_test,mtr_filt/full,mtr_filt,ANT=64 LAY=16 TEN=4,$(MTR_FILT_TB),41,$(MTR_FILT_FLAGS))
	$(call vl_test,mtr_filt/small,mtr_filt,ANT=8 LAY=4 TEN=4,$(MTR_FILT_TB),42,$(MTR_FILT_FLAGS))
