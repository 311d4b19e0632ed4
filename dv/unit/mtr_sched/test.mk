UNIT_TESTS += test-mtr_sched

MTR_SCHED_TB := dv/unit/mtr_sched/tb_mtr_sched.cpp

# Each build is its own target, so that make -j builds them side by side.
.PHONY: test-mtr_sched-full test-mtr_sched-small
test-mtr_sched: test-mtr_sched-full test-mtr_sched-small

test-mtr_sched-full:
	$(call vl_test,mtr_sched/full,mtr_sched,ANT=64 LAY=16 TEN=4,$(MTR_SCHED_TB),21)

test-mtr_sched-small:
	$(call vl_test,mtr_sched/small,mtr_sched,ANT=8 LAY=4 TEN=4,$(MTR_SCHED_TB),22)
	$(call vl_run,mtr_sched/turns_full,$(BUILD)/unit/mtr_sched/full,23,+case=turns)
	$(call vl_run,mtr_sched/turns_small,$(BUILD)/unit/mtr_sched/small,24,+case=turns)
