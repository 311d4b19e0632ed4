UNIT_TESTS += test-mtr_demap

MTR_DEMAP_TB = dv/unit/mtr_demap/tb_mtr_demap.cpp $(MODEL_LIB)
# Sources of the unit that the shipped file lists do not name yet
MTR_DEMAP_RTL := $(filter-out $(shell cat $(RTL_F)),rtl/common/mtr_recip.v rtl/demap/mtr_demap_layer.v \
	rtl/demap/mtr_demap_param.v rtl/demap/mtr_demap.v)
MTR_DEMAP_CHK := $(filter-out $(shell cat $(CHK_F)),rtl/checkers/mtr_demap_chk.sv)
MTR_DEMAP_FLAGS := $(MTR_DEMAP_RTL) $(MTR_DEMAP_CHK)

# Each build is its own target, so that make -j builds them side by side.
.PHONY: test-mtr_demap-full test-mtr_demap-small
test-mtr_demap: test-mtr_demap-full test-mtr_demap-small

test-mtr_demap-full:
	$(call vl_test,mtr_demap/full,mtr_demap,ANT=64 LAY=16 TEN=4,$(MTR_DEMAP_TB),51,$(MTR_DEMAP_FLAGS))

test-mtr_demap-small:
	$(call vl_test,mtr_demap/small,mtr_demap,ANT=8 LAY=4 TEN=4,$(MTR_DEMAP_TB),52,$(MTR_DEMAP_FLAGS))
