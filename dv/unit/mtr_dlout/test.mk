UNIT_TESTS += test-mtr_dlout

MTR_DLOUT_TB = dv/unit/mtr_dlout/tb_mtr_dlout.cpp $(MODEL_LIB)

# Each build is its own target, so that make -j builds them side by side.
.PHONY: test-mtr_dlout-full test-mtr_dlout-small
test-mtr_dlout: test-mtr_dlout-full test-mtr_dlout-small

test-mtr_dlout-full:
	$(call vl_test,mtr_dlout/full,mtr_dlout,ANT=64 LAY=16 TEN=4,$(MTR_DLOUT_TB),71)

test-mtr_dlout-small:
	$(call vl_test,mtr_dlout/small,mtr_dlout,ANT=8 LAY=4 TEN=4,$(MTR_DLOUT_TB),72)
