UNIT_TESTS += test-mtr_cmul

MTR_CMUL_TB := dv/unit/mtr_cmul/tb_mtr_cmul.cpp

test-mtr_cmul:
	$(call vl_test,mtr_cmul/a16b16,mtr_cmul,AW=16 BW=16,$(MTR_CMUL_TB),21)
	$(call vl_test,mtr_cmul/a16b12,mtr_cmul,AW=16 BW=12,$(MTR_CMUL_TB),22)
