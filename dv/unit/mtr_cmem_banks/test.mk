UNIT_TESTS += test-mtr_cmem_banks

MTR_CMEM_BANKS_TB = dv/unit/mtr_cmem_banks/tb_mtr_cmem_banks.cpp $(MODEL_LIB)
MTR_CMEM_BANKS_VFLAGS = $(abspath dv/unit/mtr_cmem_banks/mtr_cmem_banks_tb.sv)

# Each build is its own target, so that make -j builds them side by side.
.PHONY: test-mtr_cmem_banks-full test-mtr_cmem_banks-small
test-mtr_cmem_banks: test-mtr_cmem_banks-full test-mtr_cmem_banks-small

test-mtr_cmem_banks-full:
	$(call vl_test,mtr_cmem_banks/full,mtr_cmem_banks_tb,ANT=64 LAY=16 TEN=4,$(MTR_CMEM_BANKS_TB),53,$(MTR_CMEM_BANKS_VFLAGS))

test-mtr_cmem_banks-small:
	$(call vl_test,mtr_cmem_banks/small,mtr_cmem_banks_tb,ANT=8 LAY=4 TEN=4,$(MTR_CMEM_BANKS_TB),54,$(MTR_CMEM_BANKS_VFLAGS))
