UNIT_TESTS += test-mtr_cmem

MTR_CMEM_TB = dv/unit/mtr_cmem/tb_mtr_cmem.cpp $(MODEL_LIB)

# Each build is its own target, so that make -j builds them side by side.
.PHONY: test-mtr_cmem-full test-mtr_cmem-small
test-mtr_cmem: test-mtr_cmem-full test-mtr_cmem-small

test-mtr_cmem-full:
	$(call vl_test,mtr_cmem/full,mtr_cmem,ANT=64 LAY=16 TEN=4,$(MTR_CMEM_TB),51)

test-mtr_cmem-small:
	$(call vl_test,mtr_cmem/small,mtr_cmem,ANT=8 LAY=4 TEN=4,$(MTR_CMEM_TB),52)
