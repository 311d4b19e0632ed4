UNIT_TESTS += test-mtr_cmul

MTR_CMUL_TB := dv/unit/mtr_cmul/tb_mtr_cmul.cpp

# Each build is its own target, so that make -j builds them side by side.
.PHONY: test-mtr_cmul-a16b16 test-mtr_cmul-a16b12
test-mtr_cmul: test-mtr_cmul-a16b16 test-mtr_cmul-a16b12

test-mtr_cmul-a16b16:
	$(call vl_test,mtr_cmul/a16b16,mtr_cmul,AW=16 BW=16,$(MTR_CMUL_TB),21)

test-mtr_cmul-a16b12:
	$(call vl_test,mtr_cmul/a16b12,mtr_cmul,AW=16 BW=12,$(MTR_CMUL_TB),22)
