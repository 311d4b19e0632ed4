UNIT_TESTS += test-mtr_filt

MTR_FILT_TB = dv/unit/mtr_filt/tb_mtr_filt.cpp $(MODEL_LIB)

test-mtr_filt:
	$(call vl_test,mtr_filt/full,mtr_filt,ANT=64 LAY=16 TEN=4,$(MTR_FILT_TB),41)
	$(call vl_test,mtr_filt/small,mtr_filt,ANT=8 LAY=4 TEN=4,$(MTR_FILT_TB),42)
	$(call vl_run,mtr_filt/auto,$(BUILD)/unit/mtr_filt/full,43,+auto)
