UNIT_TESTS += test-mtr_sched

MTR_SCHED_TB = dv/unit/mtr_sched/tb_mtr_sched.cpp $(MODEL_LIB)

# Each build is its own target, so that make -j builds them side by side. The turn-credit cases
# run one per simulation.
.PHONY: test-mtr_sched-full test-mtr_sched-small
test-mtr_sched: test-mtr_sched-full test-mtr_sched-small

test-mtr_sched-full:
	$(call vl_test,mtr_sched/full,mtr_sched,ANT=64 LAY=16 TEN=4,$(MTR_SCHED_TB),21,+define+MTR_TURN_HOOK +define+MTR_CHOICE_HOOK +define+MTR_ISSUE_HOOK)
	$(call vl_run,mtr_sched/strobe_choice_full,$(BUILD)/unit/mtr_sched/full,23,+case=strobe_choice)
	$(call vl_run,mtr_sched/credit_debt_full,$(BUILD)/unit/mtr_sched/full,23,+case=credit_debt)
	$(call vl_run,mtr_sched/credit_rsv20_full,$(BUILD)/unit/mtr_sched/full,23,+case=credit_rsv20)
	$(call vl_run,mtr_sched/credit_q1_full,$(BUILD)/unit/mtr_sched/full,23,+case=credit_q1)
	$(call vl_run,mtr_sched/credit_late_auto_full,$(BUILD)/unit/mtr_sched/full,23,+case=credit_late_auto)
	$(call vl_run,mtr_sched/credit_dl_full,$(BUILD)/unit/mtr_sched/full,23,+case=credit_dl)
	$(call vl_run,mtr_sched/drain_same_job_full,$(BUILD)/unit/mtr_sched/full,23,+case=drain_same_job)
	$(call vl_run,mtr_sched/drain_room_full,$(BUILD)/unit/mtr_sched/full,23,+case=drain_room)
	$(call vl_run,mtr_sched/drain_two_slots_full,$(BUILD)/unit/mtr_sched/full,23,+case=drain_two_slots)
	$(call vl_run,mtr_sched/drain_reset_full,$(BUILD)/unit/mtr_sched/full,23,+case=drain_reset)
	$(call vl_run,mtr_sched/drain_hold_order_full,$(BUILD)/unit/mtr_sched/full,23,+case=drain_hold_order)
	$(call vl_run,mtr_sched/strobe_charge_full,$(BUILD)/unit/mtr_sched/full,23,+case=strobe_charge)
	$(call vl_run,mtr_sched/tile_wait_full,$(BUILD)/unit/mtr_sched/full,23,+case=tile_wait)

test-mtr_sched-small:
	$(call vl_test,mtr_sched/small,mtr_sched,ANT=8 LAY=4 TEN=4,$(MTR_SCHED_TB),22,+define+MTR_TURN_HOOK +define+MTR_CHOICE_HOOK +define+MTR_ISSUE_HOOK)
	$(call vl_run,mtr_sched/strobe_choice_small,$(BUILD)/unit/mtr_sched/small,24,+case=strobe_choice)
	$(call vl_run,mtr_sched/credit_debt_small,$(BUILD)/unit/mtr_sched/small,24,+case=credit_debt)
	$(call vl_run,mtr_sched/credit_rsv20_small,$(BUILD)/unit/mtr_sched/small,24,+case=credit_rsv20)
	$(call vl_run,mtr_sched/credit_q1_small,$(BUILD)/unit/mtr_sched/small,24,+case=credit_q1)
	$(call vl_run,mtr_sched/credit_late_auto_small,$(BUILD)/unit/mtr_sched/small,24,+case=credit_late_auto)
	$(call vl_run,mtr_sched/credit_dl_small,$(BUILD)/unit/mtr_sched/small,24,+case=credit_dl)
	$(call vl_run,mtr_sched/drain_same_job_small,$(BUILD)/unit/mtr_sched/small,24,+case=drain_same_job)
	$(call vl_run,mtr_sched/drain_room_small,$(BUILD)/unit/mtr_sched/small,24,+case=drain_room)
	$(call vl_run,mtr_sched/drain_two_slots_small,$(BUILD)/unit/mtr_sched/small,24,+case=drain_two_slots)
	$(call vl_run,mtr_sched/drain_reset_small,$(BUILD)/unit/mtr_sched/small,24,+case=drain_reset)
	$(call vl_run,mtr_sched/drain_hold_order_small,$(BUILD)/unit/mtr_sched/small,24,+case=drain_hold_order)
	$(call vl_run,mtr_sched/strobe_charge_small,$(BUILD)/unit/mtr_sched/small,24,+case=strobe_charge)
	$(call vl_run,mtr_sched/tile_wait_small,$(BUILD)/unit/mtr_sched/small,24,+case=tile_wait)
