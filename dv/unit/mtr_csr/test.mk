UNIT_TESTS += test-mtr_csr

MTR_CSR_TB = dv/unit/mtr_csr/tb_mtr_csr.cpp $(MODEL_LIB)

# Each build is its own target, so that make -j builds them side by side.
.PHONY: test-mtr_csr-full test-mtr_csr-small
test-mtr_csr: test-mtr_csr-full test-mtr_csr-small

test-mtr_csr-full:
	$(call vl_test,mtr_csr/full,mtr_csr,ANT=64 LAY=16 TEN=4,$(MTR_CSR_TB),21)

test-mtr_csr-small:
	$(call vl_test,mtr_csr/small,mtr_csr,ANT=8 LAY=4 TEN=4,$(MTR_CSR_TB),22)
