UNIT_TESTS += test-mtr_csr

MTR_CSR_TB := dv/unit/mtr_csr/tb_mtr_csr.cpp

test-mtr_csr:
	$(call vl_test,mtr_csr/full,mtr_csr,ANT=64 LAY=16 TEN=4,$(MTR_CSR_TB),21)
	$(call vl_test,mtr_csr/small,mtr_csr,ANT=8 LAY=4 TEN=4,$(MTR_CSR_TB),22)
