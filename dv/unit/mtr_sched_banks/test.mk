UNIT_TESTS += test-mtr_sched_banks

MTR_SCHED_BANKS_TB = dv/unit/mtr_sched_banks/tb_mtr_sched_banks.cpp $(MODEL_LIB)

# Each build is its own target, so that make -j builds them side by side.
.PHONY: test-mtr_sched_banks-full test-mtr_sched_banks-small
test-mtr_sched_banks: test-mtr_sched_banks-full test-mtr_sched_banks-small

test-mtr_sched_banks-full:
	$(call vl_test,mtr_sched_banks/full,mtr_sched_banks,ANT=64 LAY=16 TEN=4,$(MTR_SCHED_BANKS_TB),53)

test-mtr_sched_banks-small:
	$(call vl_test,mtr_sched_banks/small,mtr_sched_banks,ANT=8 LAY=4 TEN=4,$(MTR_SCHED_BANKS_TB),54)
